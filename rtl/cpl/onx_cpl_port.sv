`include "onx_assert.svh"

module onx_cpl_port
  import onx_pkg::*;
  import onx_dma_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned SLOTS = 32,
    parameter int unsigned MAX_PAYLOAD_BYTES = 512,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            test_mode_i,
    input  logic                            burst_valid_i,
    input  dma_rd_burst_t                   burst_i,
    input  logic                            beat_valid_i,
    input  logic          [     SLOT_W-1:0] beat_slot_i,
    input  logic          [HOST_DATA_W-1:0] beat_data_i,
    input  logic          [            1:0] beat_resp_i,
    input  logic                            beat_last_i,
    output logic                            free_valid_o,
    output logic          [     SLOT_W-1:0] free_slot_o,
    input  logic                            ur_req_valid_i,
    output logic                            ur_req_ready_o,
    input  ib_rd_t                          ur_req_i,
    input  size_code_e                      mps_i,
    input  logic          [           15:0] completer_id_i,
    input  logic                            ido_enable_i,
    input  logic                            flush_i,
    output logic                            ob_cpl_hdr_valid_o,
    input  logic                            ob_cpl_hdr_ready_i,
    output tlp_desc_t                       ob_cpl_hdr_o,
    output logic                            ob_cpl_data_valid_o,
    input  logic                            ob_cpl_data_ready_i,
    output host_beat_t                      ob_cpl_data_o,
    // clock gating
    output logic                            idle_o
);

  localparam int unsigned WORDS = SLOTS * SLOT_WORDS;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned DATA_DEPTH = 4;
  localparam int unsigned HDR_DEPTH = 4;
  localparam int unsigned DATA_COUNT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned HDR_COUNT_W = $clog2(HDR_DEPTH + 1);

  // slot state, written by r beats
  logic [SLOTS-1:0] done_q, err_q;
  logic [SLOTS-1:0][2:0] wptr_q;
  logic [SLOT_W-1:0] burst_slot;

  assign burst_slot = burst_i.id[SLOT_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      err_q  <= '0;
      wptr_q <= '0;
    end else begin
      if (burst_valid_i) begin
        done_q[burst_slot] <= 1'b0;
        err_q[burst_slot]  <= 1'b0;
        wptr_q[burst_slot] <= burst_i.addr[5:3];
      end
      if (beat_valid_i) begin
        wptr_q[beat_slot_i] <= wptr_q[beat_slot_i] + 3'd1;
        if (beat_last_i) begin
          done_q[beat_slot_i] <= 1'b1;
        end
        if (beat_resp_i != AXI_OKAY) begin
          err_q[beat_slot_i] <= 1'b1;
        end
      end
    end
  end

  // bursts in issue order
  logic order_ready, head_valid, head_pop;
  dma_rd_burst_t head;
  logic [$clog2(SLOTS+1)-1:0] order_count;

  onx_fifo #(
      .WIDTH($bits(dma_rd_burst_t)),
      .DEPTH(SLOTS),
      .RAM  (1'b1)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .in_valid_i (burst_valid_i),
      .in_ready_o (order_ready),
      .in_data_i  (burst_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (order_count)
  );

  // unsupported-request and zero-length-read completions
  logic ur_valid, ur_pop;
  ib_rd_t ur;
  logic [1:0] ur_count_unused;

  onx_fifo #(
      .WIDTH($bits(ib_rd_t)),
      .DEPTH(2)
  ) u_ur (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .in_valid_i (ur_req_valid_i),
      .in_ready_o (ur_req_ready_o),
      .in_data_i  (ur_req_i),
      .out_valid_o(ur_valid),
      .out_ready_i(ur_pop),
      .out_data_o (ur),
      .count_o    (ur_count_unused)
  );

  // bursts held, and how many of them were issued before a flush ended
  localparam int unsigned COUNT_W = $clog2(SLOTS + 2);
  logic [COUNT_W-1:0] held_q, held_d, stale_q, stale_d;
  logic retire_any;

  // Completions planned before a flush are dropped whole at the output, and none is started after
  // it until they are all gone, so a completion of an earlier read never follows a later one out.
  logic purge_q, purge, planned_none;

  assign purge = flush_i || purge_q;

  // planner state
  logic cur_valid_q, cur_valid_d, fresh_q, fresh_d;
  dma_rd_burst_t cur_q, cur_d;
  logic [PAGE_DW_W-1:0] ptr_q, ptr_d;
  logic [BURST_DW_W-1:0] rem_q, rem_d;
  logic open_q, open_d, tail_q, tail_d, sop_q, sop_d, abort_q, abort_d, ur_turn_q, ur_turn_d;
  logic [2:0] shift_q, shift_d;
  dma_cpl_hdr_t hdr_q, hdr_d;
  logic [PAGE_DW_W-1:0] mask_q;

  logic cmd_valid_d, cmd_valid_q, cmd2_valid_q;
  dma_cpl_cmd_t cmd_d, cmd_q, cmd2_q;
  logic free_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= PAGE_DW_W'(31);
    end else begin
      mask_q <= mps_mask(mps_i, MAX_PAYLOAD_BYTES);
    end
  end

  // room downstream for everything in flight
  logic [DATA_COUNT_W-1:0] data_count;
  logic [HDR_COUNT_W-1:0] hdr_count;
  logic credit;

  assign credit = (32'(data_count) + 32'(cmd_valid_q && cmd_q.emit) +
                   32'(cmd2_valid_q && cmd2_q.emit) < DATA_DEPTH) &&
                  (32'(hdr_count) + 32'(cmd_valid_q && cmd_q.hdr_valid) +
                   32'(cmd2_valid_q && cmd2_q.hdr_valid) < HDR_DEPTH);

  // geometry of the next word of the current burst
  logic [SLOT_W-1:0] cur_slot, head_slot;
  logic cur_done, cur_err, head_done, head_err, cur_ready, ur_work, drop_cur;
  logic [3:0] room, take, last_dws;
  logic burst_end, full_word, mps_edge, next_ok, cpl_end, start, req_start;
  logic [PAGE_DW_W-1:0] word_end;
  logic [2:0] shift;
  logic [LEN_W-1:0] len_new;
  logic need_tail, emit;
  logic [BYTE_COUNT_W-1:0] count_start;
  logic [6:0] lower_start;
  dma_cpl_hdr_t hdr_data, hdr_abort, hdr_ur;

  assign cur_slot = cur_q.id[SLOT_W-1:0];
  assign head_slot = head.id[SLOT_W-1:0];
  assign cur_done = done_q[cur_slot];
  assign cur_err = err_q[cur_slot];
  assign head_done = done_q[head_slot];
  assign head_err = err_q[head_slot];
  assign cur_ready = cur_valid_q && cur_done;
  assign ur_work = ur_valid && !open_q && !tail_q;
  assign drop_cur = flush_i || (stale_q != '0) || (abort_q && !cur_q.first);

  assign room = 4'd8 - 4'(ptr_q[2:0]);
  assign burst_end = rem_q <= BURST_DW_W'(room);
  assign take = burst_end ? 4'(rem_q) : room;
  assign full_word = take == room;
  assign word_end = ptr_q + PAGE_DW_W'(take);
  assign mps_edge = full_word && ((word_end & mask_q) == '0);
  assign next_ok = head_valid && !head.first && head_done && !head_err && !flush_i &&
                   (stale_q <= COUNT_W'(1));
  assign cpl_end = burst_end ? (cur_q.last || !full_word || mps_edge || !next_ok) : mps_edge;

  assign start = !open_q;
  assign req_start = cur_q.first && fresh_q;
  assign shift = start ? ptr_q[2:0] : shift_q;
  assign len_new = (start ? '0 : hdr_q.len_dw) + LEN_W'(take);
  assign last_dws = (len_new[2:0] == '0) ? 4'd8 : {1'b0, len_new[2:0]};
  assign need_tail = cpl_end && (shift != '0) && (last_dws + 4'(shift) <= 4'd8);
  assign emit = (shift == '0) || !start;
  assign count_start = req_start ? cur_q.byte_count : cur_q.end_addr - {1'b0, ptr_q, 2'b00};
  assign lower_start = {ptr_q[4:0], req_start ? cur_q.be_offset : 2'b00};

  always_comb begin
    hdr_data = '{
        status: CPL_SC,
        len_dw: len_new,
        byte_count: start ? count_start : hdr_q.byte_count,
        lower_addr: start ? lower_start : hdr_q.lower_addr,
        requester_id: cur_q.requester_id,
        tag: cur_q.tag,
        tc: cur_q.tc,
        ro: cur_q.ro,
        ns: cur_q.ns,
        ido: cur_q.ido
    };
    hdr_abort = hdr_data;
    hdr_abort.status = CPL_CA;
    hdr_abort.len_dw = '0;
    hdr_abort.byte_count = count_start;
    hdr_abort.lower_addr = lower_start;
    hdr_ur = '{
        status: (ur.kind == IB_FLUSH) ? CPL_SC : CPL_UR,
        len_dw: (ur.kind == IB_FLUSH) ? LEN_W'(1) : '0,
        byte_count:
        (
        ur.kind == IB_FLUSH
        ) ?
        BYTE_COUNT_W'(1)
        :
        be_byte_count
        (
          ur.len_dw, ur.first_be, ur.last_be
        ),
        lower_addr: {ur.addr[6:2], (ur.kind == IB_FLUSH) ? 2'b00 : be_lead(ur.first_be)},
        requester_id: ur.requester_id,
        tag: ur.tag,
        tc: ur.tc,
        ro: ur.ro,
        ns: ur.ns,
        ido: ur.ido
    };
  end

  // one step a cycle: a tail beat, a dropped burst, an abort, a data word, or a request without data
  always_comb begin
    logic retire;
    cur_valid_d = cur_valid_q;
    cur_d = cur_q;
    ptr_d = ptr_q;
    rem_d = rem_q;
    fresh_d = fresh_q;
    open_d = open_q;
    tail_d = tail_q;
    sop_d = sop_q;
    shift_d = shift_q;
    hdr_d = hdr_q;
    abort_d = abort_q;
    ur_turn_d = ur_turn_q;
    cmd_valid_d = 1'b0;
    cmd_d = '0;
    ur_pop = 1'b0;
    free_d = 1'b0;
    retire = 1'b0;

    if (tail_q) begin
      if (credit) begin
        cmd_valid_d = 1'b1;
        cmd_d.emit = 1'b1;
        cmd_d.sop = sop_q;
        cmd_d.eop = 1'b1;
        cmd_d.shift = shift_q;
        cmd_d.dws = (hdr_q.len_dw[2:0] == '0) ? 4'd8 : {1'b0, hdr_q.len_dw[2:0]};
        cmd_d.hdr_valid = 1'b1;
        cmd_d.hdr = hdr_q;
        tail_d = 1'b0;
      end
    end else if (cur_ready && !open_q && drop_cur) begin
      retire = 1'b1;
      if (cur_q.last) begin
        abort_d = 1'b0;
      end
    end else if (cur_ready && !open_q && cur_err && !purge_q && !(ur_work && ur_turn_q)) begin
      if (credit) begin
        cmd_valid_d = 1'b1;
        cmd_d.hdr_valid = 1'b1;
        cmd_d.hdr = hdr_abort;
        retire = 1'b1;
        abort_d = !cur_q.last;
        ur_turn_d = 1'b1;
      end
    end else if (cur_ready && (open_q || (!purge_q && !(ur_work && ur_turn_q)))) begin
      if (credit) begin
        cmd_valid_d = 1'b1;
        cmd_d.read = 1'b1;
        cmd_d.emit = emit;
        cmd_d.sop = (start || sop_q) && emit;
        cmd_d.eop = cpl_end && !need_tail;
        cmd_d.shift = shift;
        cmd_d.dws = cmd_d.eop ? last_dws : 4'd8;
        cmd_d.addr = BANK_ADDR_W'({cur_slot, ptr_q[5:3]});
        cmd_d.hdr_valid = cmd_d.eop;
        cmd_d.hdr = hdr_data;
        ptr_d = ptr_q + PAGE_DW_W'(take);
        rem_d = rem_q - BURST_DW_W'(take);
        fresh_d = 1'b0;
        open_d = !cpl_end;
        tail_d = need_tail;
        sop_d = (start || sop_q) && !emit;
        shift_d = shift;
        hdr_d = hdr_data;
        abort_d = 1'b0;
        retire = burst_end;
        if (start) begin
          ur_turn_d = 1'b1;
        end
      end
    end else if (ur_work && (flush_i || !purge_q)) begin
      if (flush_i) begin
        ur_pop = 1'b1;
      end else if (credit) begin
        ur_pop = 1'b1;
        cmd_valid_d = 1'b1;
        cmd_d.emit = ur.kind == IB_FLUSH;
        cmd_d.sop = 1'b1;
        cmd_d.eop = 1'b1;
        cmd_d.dws = 4'd1;
        cmd_d.hdr_valid = 1'b1;
        cmd_d.hdr = hdr_ur;
        ur_turn_d = 1'b0;
      end
    end

    // the next burst moves up as soon as the current one is finished
    free_d = retire;
    retire_any = retire;
    head_pop = head_valid && (!cur_valid_q || retire);
    if (retire) begin
      cur_valid_d = 1'b0;
    end
    if (head_pop) begin
      cur_valid_d = 1'b1;
      cur_d = head;
      ptr_d = head.addr;
      rem_d = head.dws;
      fresh_d = 1'b1;
    end
  end

  assign held_d  = held_q + COUNT_W'(burst_valid_i) - COUNT_W'(retire_any);
  assign stale_d = flush_i ? held_d : stale_q - COUNT_W'(retire_any && stale_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q  <= '0;
      stale_q <= '0;
    end else begin
      held_q  <= held_d;
      stale_q <= stale_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      open_q       <= 1'b0;
      tail_q       <= 1'b0;
      sop_q        <= 1'b0;
      abort_q      <= 1'b0;
      ur_turn_q    <= 1'b0;
      cmd_valid_q  <= 1'b0;
      cmd2_valid_q <= 1'b0;
      free_valid_o <= 1'b0;
    end else begin
      cur_valid_q  <= cur_valid_d;
      open_q       <= open_d;
      tail_q       <= tail_d;
      sop_q        <= sop_d;
      abort_q      <= abort_d;
      ur_turn_q    <= ur_turn_d;
      cmd_valid_q  <= cmd_valid_d;
      cmd2_valid_q <= cmd_valid_q;
      free_valid_o <= free_d;
    end
  end

  always_ff @(posedge clk_i) begin
    cur_q   <= cur_d;
    ptr_q   <= ptr_d;
    rem_q   <= rem_d;
    fresh_q <= fresh_d;
    shift_q <= shift_d;
    hdr_q   <= hdr_d;
    if (cmd_valid_d) begin
      cmd_q <= cmd_d;
    end
    if (cmd_valid_q) begin
      cmd2_q <= cmd_q;
    end
    if (free_d) begin
      free_slot_o <= cur_slot;
    end
  end

  assign planned_none = !open_q && !tail_q && !cmd_valid_q && !cmd2_valid_q && data_count == '0 &&
                        hdr_count == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      purge_q <= 1'b0;
    end else begin
      purge_q <= flush_i || (purge_q && !planned_none);
    end
  end

  // completion buffer of this port
  logic [HOST_DATA_W-1:0] rdata;

  onx_ram_1r1w #(
      .WIDTH(HOST_DATA_W),
      .DEPTH(WORDS)
  ) u_buffer (
      .clk_i  (clk_i),
      .test_mode_i(test_mode_i),
      .rst_ni (rst_ni),
      .we_i   (beat_valid_i),
      .waddr_i(WORD_W'({beat_slot_i, wptr_q[beat_slot_i]})),
      .wdata_i(beat_data_i),
      .re_i   (cmd_valid_q && cmd_q.read),
      .raddr_i(WORD_W'(cmd_q.addr)),
      .rdata_o(rdata)
  );

  onx_cpl_out #(
      .PORT      (PORT),
      .DATA_DEPTH(DATA_DEPTH),
      .HDR_DEPTH (HDR_DEPTH)
  ) u_out (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .test_mode_i        (test_mode_i),
      .cmd_valid_i        (cmd2_valid_q),
      .cmd_i              (cmd2_q),
      .rdata_i            (rdata),
      .completer_id_i     (completer_id_i),
      .ido_enable_i       (ido_enable_i),
      .drop_i             (purge),
      .data_count_o       (data_count),
      .hdr_count_o        (hdr_count),
      .ob_cpl_hdr_valid_o (ob_cpl_hdr_valid_o),
      .ob_cpl_hdr_ready_i (ob_cpl_hdr_ready_i),
      .ob_cpl_hdr_o       (ob_cpl_hdr_o),
      .ob_cpl_data_valid_o(ob_cpl_data_valid_o),
      .ob_cpl_data_ready_i(ob_cpl_data_ready_i),
      .ob_cpl_data_o      (ob_cpl_data_o)
  );

  // nothing held, planned, buffered or freed
  assign idle_o = held_q == '0 && !ur_valid && !tail_q && !cmd_valid_q && !cmd2_valid_q &&
                  !free_valid_o && data_count == '0 && hdr_count == '0;

  // assertions
  `ONX_ASSERT(OrderFits, clk_i, rst_ni, burst_valid_i |-> order_ready)
  `ONX_ASSERT(BeatOwned, clk_i, rst_ni, beat_valid_i |-> !done_q[beat_slot_i])
  `ONX_ASSERT(NoBeatAndBurst, clk_i, rst_ni,
              (beat_valid_i && burst_valid_i) |-> beat_slot_i != burst_slot)
  `ONX_ASSERT(UrKind, clk_i, rst_ni, ur_req_valid_i |-> ur_req_i.kind != IB_READ)
  `ONX_ASSERT(OpenMeansDone, clk_i, rst_ni, open_q |-> (cur_valid_q && cur_done && !cur_err))
  `ONX_ASSERT(ShiftOnlyAtStart, clk_i, rst_ni,
              (cur_ready && !open_q && !(cur_q.first && fresh_q)) |-> ptr_q[2:0] == '0)
  `ONX_ASSERT(RemInBurst, clk_i, rst_ni, cur_valid_q |-> rem_q != '0)
  `ONX_ASSERT(NoStartWhilePurged, clk_i, rst_ni,
              (purge_q && cmd_valid_d && cmd_d.hdr_valid) |-> (open_q || tail_q || flush_i))
  `ONX_ASSERT(HeldBounded, clk_i, rst_ni, 32'(held_q) <= SLOTS && stale_q <= held_q)
  `ONX_ASSERT(HeldMatches, clk_i, rst_ni, 32'(held_q) == 32'(order_count) + 32'(cur_valid_q))
  `ONX_ASSERT_KNOWN(HdrValidKnown, clk_i, rst_ni, ob_cpl_hdr_valid_o)
  `ONX_ASSERT_KNOWN(DataValidKnown, clk_i, rst_ni, ob_cpl_data_valid_o)

endmodule
