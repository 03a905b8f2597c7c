`include "onx_assert.svh"

module onx_tag_table
  import onx_pkg::*;
  import onx_tag_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 256,
    localparam int unsigned SLOT_W = $clog2(NUM_TAGS),
    localparam int unsigned GEN_W = TAG_W - SLOT_W
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              ten_bit_tag_i,
    input logic              ext_tag_i,
    input logic              contain_i,
    input logic [TIME_W-1:0] now_i,

    // tag width in use, and a change waiting for every slot to be free
    output logic ten_o,
    output logic width_pending_o,

    // free slots, in the order they were freed
    output logic              free_valid_o,
    output logic [SLOT_W-1:0] free_slot_o,
    input  logic              free_pop_i,

    // issue
    input logic                alloc_valid_i,
    input logic [  SLOT_W-1:0] alloc_slot_i,
    input logic [OFFSET_W-1:0] alloc_start_i,
    input logic                reissue_valid_i,
    input logic [  SLOT_W-1:0] reissue_slot_i,

    // completion match stage
    input logic                    match_valid_i,
    input logic [      SLOT_W-1:0] match_slot_i,
    input logic [BYTE_COUNT_W-1:0] match_received_i,
    input logic                    match_close_i,
    input logic                    match_retry_i,

    // completion release stage
    input logic                  rel_valid_i,
    input logic     [SLOT_W-1:0] rel_slot_i,
    input logic                  rel_data_i,
    input release_t              rel_i,
    input result_e               rel_result_i,

    // response side is done with a slot
    input logic              retire_valid_i,
    input logic [SLOT_W-1:0] retire_slot_i,

    // timeout scanner
    input logic              scan_timeout_i,
    input logic              scan_stamp_i,
    input logic              scan_free_i,
    input logic              scan_fold_i,
    input logic [SLOT_W-1:0] scan_slot_i,

    // state, one entry per slot
    output logic     [    NUM_TAGS-1:0] live_o,
    output logic     [       GEN_W-1:0] gen_o      [NUM_TAGS],
    output phase_e                      phase_o    [NUM_TAGS],
    output result_e                     result_o   [NUM_TAGS],
    output logic     [BYTE_COUNT_W-1:0] received_o [NUM_TAGS],
    output release_t                    release_o  [NUM_TAGS],
    output logic     [       CRS_W-1:0] retries_o  [NUM_TAGS],
    output logic     [      TIME_W-1:0] time_o     [NUM_TAGS],
    output logic     [    NUM_TAGS-1:0] unstamped_o
);

  // slots in circulation at a tag width
  function automatic logic [SLOT_W:0] capacity_of(input tag_width_e width);
    return (width == TAG_WIDTH_5) ? (SLOT_W + 1)'(SHORT_TAGS) : (SLOT_W + 1)'(NUM_TAGS);
  endfunction

  logic contain_q;
  logic kill;
  logic retire_hold;

  // containment edge closes every open slot at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      contain_q <= 1'b0;
    end else begin
      contain_q <= contain_i;
    end
  end

  assign kill = contain_i && !contain_q;

  // tag width. A change waits until no slot is busy or held, then reloads the free list and
  // every generation as at reset. With 5-bit tags only slots 0 to 31 are put in the list.
  tag_width_e width_want_q;
  tag_width_e width_q;
  logic [SLOT_W:0] capacity;
  logic all_free;
  logic width_switch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_want_q <= TAG_WIDTH_5;
      width_q <= TAG_WIDTH_5;
    end else begin
      if (ten_bit_tag_i) begin
        width_want_q <= TAG_WIDTH_10;
      end else if (ext_tag_i) begin
        width_want_q <= TAG_WIDTH_8;
      end else begin
        width_want_q <= TAG_WIDTH_5;
      end
      if (width_switch) begin
        width_q <= width_want_q;
      end
    end
  end

  assign capacity = capacity_of(width_q);
  assign width_pending_o = width_want_q != width_q;
  assign width_switch = width_pending_o && all_free;
  assign ten_o = width_q == TAG_WIDTH_10;

  // A retire is applied a cycle after the response side gives it, so the beat checks there do not
  // reach the free list in one cycle. The slot still reads busy in between, so the slot rules
  // below also keep a second retire and any result off it, and the containment edge of the
  // retire cycle is kept with it.
  logic retire_q;
  logic [SLOT_W-1:0] retire_slot_q;
  logic retire_kill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q <= 1'b0;
      retire_slot_q <= '0;
      retire_kill_q <= 1'b0;
    end else begin
      retire_q <= retire_valid_i;
      retire_slot_q <= retire_slot_i;
      retire_kill_q <= kill;
    end
  end

  // a slot leaves for the held state when it was never answered by its device
  assign retire_hold = retire_kill_q || (result_o[retire_slot_q] inside {RESULT_NONE,
                                                                         RESULT_TIMEOUT,
                                                                         RESULT_KILL});

  // per-slot state, in banks
  for (genvar b = 0; b < NUM_TAGS / BANK_SLOTS; b++) begin : gen_bank
    logic [BANK_SLOTS-1:0] bank_live;
    logic [GEN_W-1:0] bank_gen[BANK_SLOTS];
    phase_e bank_phase[BANK_SLOTS];
    result_e bank_result[BANK_SLOTS];
    logic [BYTE_COUNT_W-1:0] bank_received[BANK_SLOTS];
    release_t bank_release[BANK_SLOTS];
    logic [CRS_W-1:0] bank_retries[BANK_SLOTS];
    logic [TIME_W-1:0] bank_time[BANK_SLOTS];
    logic [BANK_SLOTS-1:0] bank_unstamped;

    onx_tag_bank #(
        .NUM_TAGS(NUM_TAGS),
        .BANK    (b)
    ) u_bank (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .kill_i          (kill),
        .width_switch_i  (width_switch),
        .now_i           (now_i),
        .alloc_valid_i   (alloc_valid_i),
        .alloc_slot_i    (alloc_slot_i),
        .alloc_start_i   (alloc_start_i),
        .reissue_valid_i (reissue_valid_i),
        .reissue_slot_i  (reissue_slot_i),
        .match_valid_i   (match_valid_i),
        .match_slot_i    (match_slot_i),
        .match_received_i(match_received_i),
        .match_close_i   (match_close_i),
        .match_retry_i   (match_retry_i),
        .rel_valid_i     (rel_valid_i),
        .rel_slot_i      (rel_slot_i),
        .rel_data_i      (rel_data_i),
        .rel_i           (rel_i),
        .rel_result_i    (rel_result_i),
        .retire_valid_i  (retire_q),
        .retire_slot_i   (retire_slot_q),
        .retire_hold_i   (retire_hold),
        .retire_kill_i   (retire_kill_q),
        .scan_timeout_i  (scan_timeout_i),
        .scan_stamp_i    (scan_stamp_i),
        .scan_free_i     (scan_free_i),
        .scan_fold_i     (scan_fold_i),
        .scan_slot_i     (scan_slot_i),
        .live_o          (bank_live),
        .gen_o           (bank_gen),
        .phase_o         (bank_phase),
        .result_o        (bank_result),
        .received_o      (bank_received),
        .release_o       (bank_release),
        .retries_o       (bank_retries),
        .time_o          (bank_time),
        .unstamped_o     (bank_unstamped)
    );

    assign live_o[b*BANK_SLOTS+:BANK_SLOTS] = bank_live;
    assign unstamped_o[b*BANK_SLOTS+:BANK_SLOTS] = bank_unstamped;

    for (genvar s = 0; s < BANK_SLOTS; s++) begin : gen_slot
      assign gen_o[b*BANK_SLOTS+s] = bank_gen[s];
      assign phase_o[b*BANK_SLOTS+s] = bank_phase[s];
      assign result_o[b*BANK_SLOTS+s] = bank_result[s];
      assign received_o[b*BANK_SLOTS+s] = bank_received[s];
      assign release_o[b*BANK_SLOTS+s] = bank_release[s];
      assign retries_o[b*BANK_SLOTS+s] = bank_retries[s];
      assign time_o[b*BANK_SLOTS+s] = bank_time[s];
    end
  end

  // slot rules
  `ONX_ASSERT(AllocFreeSlot, clk_i, rst_ni, alloc_valid_i |-> (phase_o[alloc_slot_i] == PHASE_FREE))
  `ONX_ASSERT(CloseLiveSlot, clk_i, rst_ni, match_valid_i && match_close_i |-> live_o[match_slot_i])
  `ONX_ASSERT(TimeoutLiveSlot, clk_i, rst_ni, scan_timeout_i |-> live_o[scan_slot_i])
  `ONX_ASSERT(OneOutcome, clk_i, rst_ni,
              !(match_valid_i && match_close_i && scan_timeout_i && (match_slot_i == scan_slot_i)))
  `ONX_ASSERT(RetireBusySlot, clk_i, rst_ni,
              retire_valid_i |-> (phase_o[retire_slot_i] == PHASE_BUSY))
  `ONX_ASSERT(RetireClosedSlot, clk_i, rst_ni,
              retire_valid_i |-> (result_o[retire_slot_i] != RESULT_NONE) || contain_i)
  `ONX_ASSERT(RetireOnce, clk_i, rst_ni,
              retire_q |-> !(retire_valid_i && (retire_slot_i == retire_slot_q)))
  `ONX_ASSERT(RetiredUntouched, clk_i, rst_ni,
              retire_q |-> !(rel_valid_i && (rel_slot_i == retire_slot_q)))
  `ONX_ASSERT(ResultSettledAtRetire, clk_i, rst_ni,
              retire_valid_i && rel_valid_i && (rel_slot_i == retire_slot_i) |->
              (rel_result_i == RESULT_NONE))
  `ONX_ASSERT(FreeHeldSlot, clk_i, rst_ni, scan_free_i |-> (phase_o[scan_slot_i] == PHASE_HELD))
  `ONX_ASSERT(MatchLiveSlot, clk_i, rst_ni, match_valid_i |-> live_o[match_slot_i])
  `ONX_ASSERT(ReleaseBusySlot, clk_i, rst_ni,
              rel_valid_i |-> (phase_o[rel_slot_i] == PHASE_BUSY) && !contain_i)

  // free-slot list: two pushes a cycle (response side, scanner) and a registered head
  logic [SLOT_W-1:0] free_list_q[NUM_TAGS];
  logic [SLOT_W-1:0] free_read_q;
  logic [SLOT_W-1:0] free_write_q;
  logic [SLOT_W:0] free_count_q;
  logic free_head_valid_q;
  logic [SLOT_W-1:0] free_head_q;
  logic push_retire;
  logic push_scan;
  logic head_load;
  logic [SLOT_W:0] push_count;
  logic [SLOT_W:0] free_total;
  logic all_free_q;

  assign push_retire = retire_q && !retire_hold;
  assign push_scan   = scan_free_i;
  assign push_count  = (SLOT_W + 1)'(push_retire) + (SLOT_W + 1)'(push_scan);
  assign head_load   = (!free_head_valid_q || free_pop_i) && (free_count_q != '0);
  assign free_total  = free_count_q + (SLOT_W + 1)'(free_head_valid_q) + push_count;

  // The all-free flag is registered from next cycle's count, so the width change does not wait on
  // the count adder and the allocator's pop only picks between two compares.
  assign all_free = all_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NUM_TAGS; i++) begin
        free_list_q[i] <= SLOT_W'(i);
      end
      free_read_q <= '0;
      free_write_q <= SLOT_W'(capacity_of(TAG_WIDTH_5));
      free_count_q <= capacity_of(TAG_WIDTH_5);
      free_head_valid_q <= 1'b0;
      free_head_q <= '0;
      all_free_q <= 1'b1;
    end else if (width_switch) begin
      for (int unsigned i = 0; i < NUM_TAGS; i++) begin
        free_list_q[i] <= SLOT_W'(i);
      end
      free_read_q <= '0;
      free_write_q <= SLOT_W'(capacity_of(width_want_q));
      free_count_q <= capacity_of(width_want_q);
      free_head_valid_q <= 1'b0;
      all_free_q <= 1'b1;
    end else begin
      if (push_retire) begin
        free_list_q[free_write_q] <= retire_slot_q;
      end
      if (push_scan) begin
        free_list_q[free_write_q+SLOT_W'(push_retire)] <= scan_slot_i;
      end
      free_write_q <= free_write_q + SLOT_W'(push_count);
      free_count_q <= free_count_q + push_count - (SLOT_W + 1)'(head_load);
      all_free_q <= free_pop_i ? (free_total == capacity + (SLOT_W + 1)'(1)) :
          (free_total == capacity);
      if (head_load) begin
        free_read_q <= free_read_q + SLOT_W'(1);
        free_head_q <= free_list_q[free_read_q];
        free_head_valid_q <= 1'b1;
      end else if (free_pop_i) begin
        free_head_valid_q <= 1'b0;
      end
    end
  end

  // the head is withheld in the cycle the width changes
  assign free_valid_o = free_head_valid_q && !width_switch;
  assign free_slot_o  = free_head_q;

  // assertions
  `ONX_ASSERT(PopOnlyValid, clk_i, rst_ni, free_pop_i |-> free_head_valid_q)
  `ONX_ASSERT(AllocTakesHead, clk_i, rst_ni,
              alloc_valid_i |-> free_pop_i && (alloc_slot_i == free_head_q))
  `ONX_ASSERT(PopIsAlloc, clk_i, rst_ni, free_pop_i |-> alloc_valid_i)
  `ONX_ASSERT(AllFreeTracksCount, clk_i, rst_ni,
              all_free_q == ((free_count_q + (SLOT_W + 1)'(free_head_valid_q)) == capacity))
  `ONX_ASSERT(FreeListBound, clk_i, rst_ni,
              32'(free_count_q) + 32'(free_head_valid_q) <= 32'(capacity))
  `ONX_ASSERT(HeadIsFree, clk_i, rst_ni, free_head_valid_q |-> (phase_o[free_head_q] == PHASE_FREE))
  `ONX_ASSERT(PushNotFree, clk_i, rst_ni, push_retire |-> (phase_o[retire_slot_q] != PHASE_FREE))
  `ONX_ASSERT(ScanPushNotFree, clk_i, rst_ni, push_scan |-> (phase_o[scan_slot_i] != PHASE_FREE))
  `ONX_ASSERT(TwoPushesDistinct, clk_i, rst_ni,
              push_retire && push_scan |-> (retire_slot_q != scan_slot_i))
  `ONX_ASSERT(NoAllocWhileContained, clk_i, rst_ni, alloc_valid_i |-> !contain_i)
  `ONX_ASSERT(ShortTagSlot, clk_i, rst_ni,
              alloc_valid_i && (width_q == TAG_WIDTH_5) |-> 32'(alloc_slot_i) < SHORT_TAGS)
  `ONX_ASSERT(SwitchWhenFree, clk_i, rst_ni,
              width_switch |-> !alloc_valid_i && !push_retire && !push_scan)
  `ONX_ASSERT(WidthKnown, clk_i, rst_ni, width_q inside {TAG_WIDTH_5, TAG_WIDTH_8, TAG_WIDTH_10})
  `ONX_ASSERT_KNOWN(FreeValidKnown, clk_i, rst_ni, free_valid_o)

  // every free slot in circulation sits in the list exactly once, and the others stay free
`ifndef ONX_NO_ASSERT
  int unsigned free_phase_count;
  logic outside_used;
  always_comb begin
    free_phase_count = 0;
    outside_used = 1'b0;
    for (int unsigned i = 0; i < NUM_TAGS; i++) begin
      if (i < 32'(capacity)) begin
        free_phase_count += 32'(phase_o[i] == PHASE_FREE);
      end else begin
        outside_used |= phase_o[i] != PHASE_FREE;
      end
    end
  end
  `ONX_ASSERT(FreeListMatchesPhase, clk_i, rst_ni,
              free_phase_count == 32'(free_count_q) + 32'(free_head_valid_q))
  `ONX_ASSERT(OutsideSlotsFree, clk_i, rst_ni, !outside_used)
`endif

endmodule
