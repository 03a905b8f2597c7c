module onx_formal_tag
  import onx_pkg::*;
  import onx_tag_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 32,
    localparam int unsigned SLOT_W = $clog2(NUM_TAGS),
    localparam int unsigned GEN_W = TAG_W - SLOT_W
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [255:0] stim_i
);

  typedef logic [SLOT_W-1:0] slot_t;

  // stimulus: rare width changes and containment, slots picked at random for each event
  logic flip_ten, flip_ext, flip_contain;
  logic want_alloc, want_match, want_close, want_answer, want_retire, want_timeout, want_free;
  slot_t match_pick, answer_pick, retire_pick, scan_pick;
  result_e answer_result;

  assign flip_ten       = &stim_i[7:0];
  assign flip_ext       = &stim_i[15:8];
  assign flip_contain   = &stim_i[23:16];
  assign want_alloc     = stim_i[24];
  assign want_match     = stim_i[25];
  assign want_close     = stim_i[26];
  assign want_answer   = stim_i[27];
  assign want_retire    = stim_i[28] || stim_i[29];
  assign want_timeout   = stim_i[30] && stim_i[31] && stim_i[32];
  assign want_free      = stim_i[33];
  assign answer_result = result_e'(stim_i[35:34]);
  assign match_pick     = stim_i[40+:SLOT_W];
  assign answer_pick   = stim_i[48+:SLOT_W];
  assign retire_pick    = stim_i[56+:SLOT_W];
  assign scan_pick      = stim_i[64+:SLOT_W];

  logic ten_q, ext_q, contain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ten_q     <= 1'b0;
      ext_q     <= 1'b0;
      contain_q <= 1'b0;
    end else begin
      ten_q     <= ten_q ^ flip_ten;
      ext_q     <= ext_q ^ flip_ext;
      contain_q <= contain_q ^ flip_contain;
    end
  end

  logic free_valid;
  slot_t free_slot;
  logic [NUM_TAGS-1:0] live;
  phase_e phase[NUM_TAGS];
  result_e result[NUM_TAGS];
  logic ten, width_pending;

  // requests keep the table's rules, as the allocator and the completion side do: the head of the
  // free list is taken, a completion closes a live slot, its result follows once the slot is
  // closed, the response side retires a closed busy slot, and the scanner times out a live slot
  // or frees a held one
  logic alloc, match, close, answer, retire, timeout, scan_free;

  // The table applies a retire a cycle late and the slot reads busy until then. The response
  // side retires a slot once and has its result settled by then, so neither side touches the
  // slot again in between.
  logic retire_pend_q;
  slot_t retire_pend_slot_q;
  logic retiring_answer, pending_answer, pending_retire;

  assign retiring_answer = retire && (answer_pick == retire_pick);
  assign pending_answer  = retire_pend_q && (answer_pick == retire_pend_slot_q);
  assign pending_retire  = retire_pend_q && (retire_pick == retire_pend_slot_q);

  assign alloc     = want_alloc && free_valid && !contain_q;
  assign match     = want_match && live[match_pick];
  assign close     = match && want_close;
  assign answer    = want_answer && (phase[answer_pick] == PHASE_BUSY) && !contain_q &&
                     ((answer_result == RESULT_NONE) || !live[answer_pick]) &&
                     !pending_answer && !(retiring_answer && (answer_result != RESULT_NONE));
  assign retire    = want_retire && (phase[retire_pick] == PHASE_BUSY) && !pending_retire &&
                     ((result[retire_pick] != RESULT_NONE) || contain_q);
  assign timeout   = want_timeout && live[scan_pick] && !(close && (match_pick == scan_pick));
  assign scan_free = !timeout && want_free && (phase[scan_pick] == PHASE_HELD);

  onx_tag_table #(
      .NUM_TAGS(NUM_TAGS)
  ) u_table (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ten_bit_tag_i   (ten_q),
      .ext_tag_i       (ext_q),
      .contain_i       (contain_q),
      .now_i           ('0),
      .ten_o           (ten),
      .width_pending_o (width_pending),
      .free_valid_o    (free_valid),
      .free_slot_o     (free_slot),
      .free_pop_i      (alloc),
      .alloc_valid_i   (alloc),
      .alloc_slot_i    (free_slot),
      .alloc_start_i   ('0),
      .reissue_valid_i (1'b0),
      .reissue_slot_i  ('0),
      .match_valid_i   (match),
      .match_slot_i    (match_pick),
      .match_received_i('0),
      .match_close_i   (close),
      .match_retry_i   (1'b0),
      .rel_valid_i     (answer),
      .rel_slot_i      (answer_pick),
      .rel_data_i      (1'b0),
      .rel_i           ('0),
      .rel_result_i    (answer_result),
      .retire_valid_i  (retire),
      .retire_slot_i   (retire_pick),
      .scan_timeout_i  (timeout),
      .scan_stamp_i    (1'b0),
      .scan_free_i     (scan_free),
      .scan_fold_i     (1'b0),
      .scan_slot_i     (scan_pick),
      .live_o          (live),
      .gen_o           (),
      .phase_o         (phase),
      .result_o        (result),
      .received_o      (),
      .release_o       (),
      .retries_o       (),
      .time_o          (),
      .unstamped_o     ()
  );

  // Reference ownership: a slot is owned from the cycle it is handed out until it is put back
  // in the free list, either by the response side or by the scanner after a hold. Whether a
  // retire puts the slot back is decided in the retire cycle, and the slot goes back a cycle later.
  logic retire_returns, returned_by_retire, returned_by_scan;
  logic retire_returns_q;
  logic [NUM_TAGS-1:0] owned_q;
  logic contain_seen_q;

  assign retire_returns = retire && !(contain_q && !contain_seen_q) &&
                          (result[retire_pick] inside {RESULT_OK, RESULT_SOFT, RESULT_VENDOR});
  assign returned_by_retire = retire_pend_q && retire_returns_q;
  assign returned_by_scan = scan_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_pend_q      <= 1'b0;
      retire_pend_slot_q <= '0;
      retire_returns_q   <= 1'b0;
    end else begin
      retire_pend_q      <= retire;
      retire_pend_slot_q <= retire_pick;
      retire_returns_q   <= retire_returns;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      contain_seen_q <= 1'b0;
      owned_q        <= '0;
    end else begin
      contain_seen_q <= contain_q;
      for (int unsigned s = 0; s < NUM_TAGS; s++) begin
        if (alloc && (free_slot == slot_t'(s))) begin
          owned_q[s] <= 1'b1;
        end else if ((returned_by_retire && (retire_pend_slot_q == slot_t'(s))) ||
                     (returned_by_scan && (scan_pick == slot_t'(s)))) begin
          owned_q[s] <= 1'b0;
        end
      end
    end
  end

  // the width in use and its slot count
  logic [SLOT_W:0] capacity;
  assign capacity = (u_table.width_q == TAG_WIDTH_5) ? (SLOT_W + 1)'(SHORT_TAGS) :
                    (SLOT_W + 1)'(NUM_TAGS);

  // How often a slot can be handed out from now on: once per copy in the free list, once more
  // if it is the registered head. Exactly the slots not owned must count one. List entries are
  // taken where they are stored, between the read pointer and the count.
  slot_t listed[NUM_TAGS + 1];
  logic [NUM_TAGS:0] listed_valid;
  always_comb begin
    listed[NUM_TAGS] = u_table.free_head_q;
    listed_valid[NUM_TAGS] = u_table.free_head_valid_q;
    for (int unsigned i = 0; i < NUM_TAGS; i++) begin
      listed[i] = u_table.free_list_q[i];
      listed_valid[i] = 32'(slot_t'(slot_t'(i) - u_table.free_read_q)) < 32'(u_table.free_count_q);
    end
  end

  function automatic logic listed_right(input slot_t slot);
    int unsigned copies;
    copies = 0;
    for (int unsigned i = 0; i <= NUM_TAGS; i++) begin
      copies += 32'(listed_valid[i] && (listed[i] == slot));
    end
    if (32'(slot) < 32'(capacity)) begin
      return copies == 32'(!owned_q[slot]);
    end
    return copies == 0;
  endfunction

  logic handout_ok, head_ok, return_ok, switch_ok;
  assign handout_ok   = !alloc || !owned_q[free_slot];
  assign head_ok      = !free_valid || !owned_q[free_slot];
  assign return_ok    = (!returned_by_retire || owned_q[retire_pend_slot_q]) &&
                        (!returned_by_scan || owned_q[scan_pick]);
  assign switch_ok    = !u_table.width_switch || (owned_q == '0);

  // Invariants meant to make the ownership properties inductive: the list and the head hold
  // distinct slots, each free and in circulation, as many as there are free slots in circulation,
  // and the slot state and a pending retire agree with the reference. The solvers did not close
  // the induction step with them, so the list invariants are checked in simulation only.
  int unsigned free_slots;
  logic listed_free, listed_distinct, outside_free, count_right;
  always_comb begin
    free_slots = 0;
    outside_free = 1'b1;
    for (int unsigned s = 0; s < NUM_TAGS; s++) begin
      if (s < 32'(capacity)) begin
        free_slots += 32'(!owned_q[s]);
      end else begin
        outside_free &= !owned_q[s];
      end
    end
    count_right = 32'(u_table.free_count_q) + 32'(u_table.free_head_valid_q) == free_slots;
    listed_free = 1'b1;
    listed_distinct = 1'b1;
    for (int unsigned i = 0; i <= NUM_TAGS; i++) begin
      if (listed_valid[i]) begin
        listed_free &= (32'(listed[i]) < 32'(capacity)) && !owned_q[listed[i]];
        for (int unsigned j = i + 1; j <= NUM_TAGS; j++) begin
          listed_distinct &= !(listed_valid[j] && (listed[j] == listed[i]));
        end
      end
    end
  end

  logic slots_agree;
  always_comb begin
    slots_agree = 1'b1;
    for (int unsigned s = 0; s < NUM_TAGS; s++) begin
      if ((owned_q[s] != (u_table.phase_q[s] != PHASE_FREE)) || (u_table.phase_q[s] == 2'd3) ||
          (u_table.result_q[s] > RESULT_KILL) || (u_table.contain_q && u_table.live_q[s]) ||
          (u_table.live_q[s] && ((u_table.phase_q[s] != PHASE_BUSY) ||
                                 (u_table.result_q[s] != RESULT_NONE)))) begin
        slots_agree = 1'b0;
      end
    end
  end

  logic pending_right;
  assign pending_right = (retire_pend_q == u_table.retire_q) &&
      (!retire_pend_q ||
       ((retire_pend_slot_q == u_table.retire_slot_q) && owned_q[retire_pend_slot_q] &&
        (u_table.phase_q[retire_pend_slot_q] == PHASE_BUSY) &&
        !u_table.live_q[retire_pend_slot_q] &&
        (retire_returns_q == (!u_table.retire_kill_q &&
                              (u_table.result_q[retire_pend_slot_q] inside {RESULT_OK, RESULT_SOFT,
                                                                            RESULT_VENDOR})))));

  logic pointers_agree, count_in_range, width_known, contain_tracked;
  assign pointers_agree = u_table.free_write_q ==
                          u_table.free_read_q + slot_t'(u_table.free_count_q);
  assign count_in_range = 32'(u_table.free_count_q) <= NUM_TAGS;
  assign width_known = (u_table.width_q != 2'd3) && (u_table.width_want_q != 2'd3);
  assign contain_tracked = contain_seen_q == u_table.contain_q;

`ifdef FORMAL
  // reset in the first cycle
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // The list count is checked for one slot, chosen freely at the start and then held, which
  // covers every slot and keeps the solver to one slot's worth of comparisons.
  slot_t watch, watch_q;
  logic watch_right;
  assign watch = stim_i[72+:SLOT_W];
  always_ff @(posedge clk_i) begin
    watch_q <= watch;
  end
  always_comb begin
    if (!first_q) begin
      assume (watch == watch_q);
    end
    watch_right = listed_right(watch);
  end

  logic watch_handout_ok, watch_head_ok, watch_return_ok, watch_switch_ok;
  assign watch_handout_ok = !(alloc && (free_slot == watch)) || !owned_q[watch];
  assign watch_head_ok = !(free_valid && (free_slot == watch)) || !owned_q[watch];
  assign watch_return_ok = !((returned_by_retire && (retire_pend_slot_q == watch)) ||
                             (returned_by_scan && (scan_pick == watch))) || owned_q[watch];
  assign watch_switch_ok = !u_table.width_switch || !owned_q[watch];

  always_comb begin
    if (rst_ni && !first_q) begin
      // a slot is never handed out while it is in use
      exclusive_handout: assert (watch_handout_ok);
      exclusive_head: assert (watch_head_ok);
      // only a slot in use goes back, and every free slot is listed exactly once
      return_owned: assert (watch_return_ok);
      nothing_lost_or_doubled: assert (watch_right);
      width_change_idle: assert (watch_switch_ok);
      // slot state and a pending retire
      owned_is_busy_or_held: assert (slots_agree);
      pending_retire_agrees: assert (pending_right);
      pointers_agree_a: assert (pointers_agree);
      count_in_range_a: assert (count_in_range);
      width_known_a: assert (width_known);
      contain_tracked_a: assert (contain_tracked);
    end
  end
`else
  ExclusiveHandout: assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc |-> !owned_q[free_slot]);
  ExclusiveHead: assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_valid |-> !owned_q[free_slot]);
  ReturnOwned: assert property (@(posedge clk_i) disable iff (!rst_ni) return_ok);
  logic nothing_lost;
  always_comb begin
    nothing_lost = 1'b1;
    for (int unsigned s = 0; s < NUM_TAGS; s++) begin
      nothing_lost &= listed_right(slot_t'(s));
    end
  end
  NothingLostOrDoubled: assert property (@(posedge clk_i) disable iff (!rst_ni) nothing_lost);
  WidthChangeIdle: assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_table.width_switch |-> (owned_q == '0));
  OwnedIsBusyOrHeld: assert property (@(posedge clk_i) disable iff (!rst_ni) slots_agree);
  ListedSlotsFree: assert property (@(posedge clk_i) disable iff (!rst_ni) listed_free);
  ListedOnce: assert property (@(posedge clk_i) disable iff (!rst_ni) listed_distinct);
  ListCountsFreeSlots: assert property (@(posedge clk_i) disable iff (!rst_ni) count_right);
  OutsideSlotsFree: assert property (@(posedge clk_i) disable iff (!rst_ni) outside_free);
  PendingRetireAgrees: assert property (@(posedge clk_i) disable iff (!rst_ni) pending_right);
  PointersAgree: assert property (@(posedge clk_i) disable iff (!rst_ni) pointers_agree);
  CountInRange: assert property (@(posedge clk_i) disable iff (!rst_ni) count_in_range);
  WidthKnown: assert property (@(posedge clk_i) disable iff (!rst_ni) width_known);
  ContainTracked: assert property (@(posedge clk_i) disable iff (!rst_ni) contain_tracked);

  // slots put back in the free list, for the testbench to report
  int unsigned hits_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hits_q <= 0;
    end else if (returned_by_retire || returned_by_scan) begin
      hits_q <= hits_q + 1;
    end
  end
`endif

endmodule
