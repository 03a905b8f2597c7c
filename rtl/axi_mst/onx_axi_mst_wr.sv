`include "onx_assert.svh"

module onx_axi_mst_wr
  import onx_pkg::*;
  import onx_dma_pkg::*;
#(
    parameter int unsigned AHEAD = 8,
    parameter int unsigned RETIRE_DEPTH = MAX_WR_BURSTS
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         test_mode_i,
    input  logic                         wr_req_valid_i,
    output logic                         wr_req_ready_o,
    input  ib_wr_t                       wr_req_i,
    input  logic                         wr_data_valid_i,
    output logic                         wr_data_ready_o,
    input  host_beat_t                   wr_data_i,
    input  logic                         wr_abort_i,
    input  logic                         flush_i,
    input  logic                         strict_i,
    output logic                         aw_valid_o,
    input  logic                         aw_grant_i,
    output logic       [ AXI_ADDR_W-1:0] aw_addr_o,
    output logic       [            2:0] aw_len_o,
    output logic                         aw_ns_o,
    output logic                         w_valid_o,
    input  logic                         w_ready_i,
    output logic       [HOST_DATA_W-1:0] w_data_o,
    output logic       [HOST_STRB_W-1:0] w_strb_o,
    output logic                         w_last_o,
    input  logic                         b_valid_i,
    output logic                         b_ready_o,
    input  logic       [            1:0] b_resp_i,
    output logic                         wr_done_o,
    output logic                         wr_err_o,
    // clock gating
    output logic                         idle_o
);

  localparam int unsigned OUT_W = $clog2(RETIRE_DEPTH + 1);

  typedef struct packed {
    logic last;
    logic dropped;
  } retire_t;

  // write being split
  logic act_valid_q;
  ib_wr_t act_q;
  logic [PAGE_DW_W-1:0] act_ptr_q;
  logic [LEN_W-1:0] act_rem_q;
  logic act_first_q;

  logic req_take, step, act_done, act_single;
  logic [BURST_DW_W-1:0] room, burst_dws;
  logic [5:0] burst_top;
  logic [3:0] first_be, last_be;

  // burst waiting for aw
  logic cand_valid_q;
  dma_wr_burst_t cand_q;
  logic cand_dropping, cand_take, strict_hold;

  // queues behind aw
  logic burst_ready, burst_valid, burst_pop;
  dma_wr_fill_t burst_in, burst_head;
  logic retire_ready, retire_valid, retire_pop;
  retire_t retire_in, retire_head;
  logic [$clog2(AHEAD+1)-1:0] burst_count;
  logic [$clog2(RETIRE_DEPTH+1)-1:0] retire_count;

  // bursts whose payload is consumed and that have not retired
  logic payload_taken_q;
  logic [OUT_W-1:0] consumed_q;
  logic consumed;

  logic [OUT_W-1:0] outstanding_q;
  logic err_q, b_fire, done_d, err_d;
  logic done_q, err_out_q;

  // write intake
  assign wr_req_ready_o = !act_valid_q || act_done;
  assign req_take = wr_req_valid_i && wr_req_ready_o;

  // split at 256-byte boundaries
  assign room = BURST_DW_W'(64) - BURST_DW_W'(act_ptr_q[5:0]);
  assign burst_dws = (act_rem_q <= LEN_W'(room)) ? BURST_DW_W'(act_rem_q) : room;
  assign burst_top = act_ptr_q[5:0] + 6'(burst_dws - BURST_DW_W'(1));
  assign step = act_valid_q && (!cand_valid_q || cand_take);
  assign act_done = step && (act_rem_q <= LEN_W'(room));
  assign act_single = act_q.len_dw == LEN_W'(1);

  // byte enables of the first and last dword, when this burst holds them
  assign first_be = act_first_q ? act_q.first_be : 4'hf;
  assign last_be = (act_done && !act_single) ? act_q.last_be : 4'hf;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_valid_q <= 1'b0;
    end else if (req_take) begin
      act_valid_q <= 1'b1;
    end else if (act_done) begin
      act_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      act_q       <= wr_req_i;
      act_ptr_q   <= wr_req_i.addr[11:2];
      act_rem_q   <= wr_req_i.len_dw;
      act_first_q <= 1'b1;
    end else if (step) begin
      act_ptr_q   <= act_ptr_q + PAGE_DW_W'(burst_dws);
      act_rem_q   <= act_rem_q - LEN_W'(burst_dws);
      act_first_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
    end else if (step) begin
      cand_valid_q <= 1'b1;
    end else if (cand_take) begin
      cand_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      cand_q.addr <= {act_q.addr[AXI_ADDR_W-1:12], act_ptr_q[9:3], 5'b0};
      cand_q.len <= burst_top[5:3] - act_ptr_q[5:3];
      cand_q.first_strb <= lanes_from(
          act_ptr_q[2:0]
      ) & ~({28'b0, ~first_be} << {act_ptr_q[2:0], 2'b00});
      cand_q.last_strb <= lanes_to(
          burst_top[2:0]
      ) & ~({28'b0, ~last_be} << {burst_top[2:0], 2'b00});
      cand_q.shift <= act_q.addr[4:2];
      cand_q.in_beats <= 8'((32'(act_q.len_dw) + 32'd7) >> 3);
      cand_q.first <= act_first_q;
      cand_q.last <= act_rem_q <= LEN_W'(room);
      cand_q.ns <= act_q.ns;
      cand_q.drop <= flush_i;
    end else if (cand_valid_q && flush_i) begin
      cand_q.drop <= 1'b1;
    end
  end

  // a burst goes to aw, or is dropped during containment; either way its payload is consumed
  assign strict_hold = strict_i && cand_q.first && (outstanding_q != '0);
  assign cand_dropping = cand_valid_q && (cand_q.drop || flush_i);
  assign aw_valid_o = cand_valid_q && !cand_dropping && burst_ready && retire_ready && !strict_hold;
  assign aw_addr_o = cand_q.addr;
  assign aw_len_o = cand_q.len;
  assign aw_ns_o = cand_q.ns;
  assign cand_take = aw_grant_i || (cand_dropping && burst_ready && retire_ready);

  assign burst_in = '{
          len: cand_q.len,
          first_strb: cand_q.first_strb,
          last_strb: cand_q.last_strb,
          shift: cand_q.shift,
          in_beats: cand_q.in_beats,
          first: cand_q.first,
          drop: !aw_grant_i
      };

  assign retire_in = '{last: cand_q.last, dropped: !aw_grant_i};

  onx_fifo #(
      .WIDTH($bits(dma_wr_fill_t)),
      .DEPTH(AHEAD)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .in_valid_i (cand_take),
      .in_ready_o (burst_ready),
      .in_data_i  (burst_in),
      .out_valid_o(burst_valid),
      .out_ready_i(burst_pop),
      .out_data_o (burst_head),
      .count_o    (burst_count)
  );

  onx_axi_mst_wdata u_wdata (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .burst_valid_i  (burst_valid),
      .burst_pop_o    (burst_pop),
      .burst_i        (burst_head),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_ready_o(wr_data_ready_o),
      .wr_data_i      (wr_data_i),
      .wr_abort_i     (wr_abort_i),
      .w_valid_o      (w_valid_o),
      .w_ready_i      (w_ready_i),
      .w_data_o       (w_data_o),
      .w_strb_o       (w_strb_o),
      .w_last_o       (w_last_o)
  );

  // retirement in request order
  onx_fifo #(
      .WIDTH($bits(retire_t)),
      .DEPTH(RETIRE_DEPTH)
  ) u_retire (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .in_valid_i (cand_take),
      .in_ready_o (retire_ready),
      .in_data_i  (retire_in),
      .out_valid_o(retire_valid),
      .out_ready_i(retire_pop),
      .out_data_o (retire_head),
      .count_o    (retire_count)
  );

  // A burst retires only after the data aligner has consumed its payload, dropped or not. The done
  // pulse retires the tlp in the dispatcher, and a retire ahead of the queue's read of the payload
  // returns its header credit early. B follows wlast, so a legal slave's B is never held here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_taken_q <= 1'b0;
      consumed_q      <= '0;
    end else begin
      payload_taken_q <= burst_pop;
      consumed_q      <= consumed_q + OUT_W'(payload_taken_q) - OUT_W'(retire_pop);
    end
  end

  assign consumed = consumed_q != '0;

  // a dropped head retires on its own, so b waits for it
  assign b_ready_o = retire_valid && !retire_head.dropped && consumed;
  assign b_fire = b_valid_i && b_ready_o;
  assign retire_pop = retire_valid && consumed && (retire_head.dropped || b_fire);
  assign done_d = retire_pop && retire_head.last;
  assign err_d = err_q || (b_fire && b_resp_i != AXI_OKAY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      err_q         <= 1'b0;
      done_q        <= 1'b0;
      err_out_q     <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + OUT_W'(aw_grant_i) - OUT_W'(b_fire);
      err_q         <= done_d ? 1'b0 : err_d;
      done_q        <= done_d;
      err_out_q     <= done_d && err_d;
    end
  end

  assign wr_done_o = done_q;
  assign wr_err_o  = err_out_q;

  // no write being split, no burst awaiting data or a response, no done pulse to clear
  assign idle_o = !act_valid_q && !cand_valid_q && !burst_valid && !retire_valid && !w_valid_o &&
                  !done_q && !err_out_q;

  // assertions
  `ONX_ASSERT_KNOWN(ReqValidKnown, clk_i, rst_ni, wr_req_valid_i)
  `ONX_ASSERT_STABLE(ReqHeld, clk_i, rst_ni, wr_req_valid_i, wr_req_ready_o, wr_req_i)
  `ONX_ASSERT(ReqHasLength, clk_i, rst_ni,
              wr_req_valid_i |-> (wr_req_i.len_dw != '0 && 32'(wr_req_i.len_dw) <= 1024))
  `ONX_ASSERT(ReqInPage, clk_i, rst_ni,
              wr_req_valid_i |-> (32'(wr_req_i.addr[11:2]) + 32'(wr_req_i.len_dw) <= 1024))
  `ONX_ASSERT(GrantOnlyWhenValid, clk_i, rst_ni, aw_grant_i |-> aw_valid_o)
  `ONX_ASSERT(BOnlyWhenOwed, clk_i, rst_ni, b_valid_i |-> outstanding_q != '0)
  `ONX_ASSERT(OutstandingBounded, clk_i, rst_ni, 32'(outstanding_q) <= RETIRE_DEPTH)
  `ONX_ASSERT(StrictAfterB, clk_i, rst_ni,
              (aw_grant_i && strict_i && cand_q.first) |-> outstanding_q == '0)
  `ONX_ASSERT(RetireAfterPayload, clk_i, rst_ni,
              retire_pop |-> (32'(retire_count) > 32'(burst_count)))
  `ONX_ASSERT(ConsumedMatchesQueues, clk_i, rst_ni,
              32'(consumed_q) + 32'(payload_taken_q) + 32'(burst_count) == 32'(retire_count))
  `ONX_ASSERT(BAfterPayload, clk_i, rst_ni, (b_valid_i && retire_valid) |-> consumed)

endmodule
