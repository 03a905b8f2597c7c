`include "onx_assert.svh"

module onx_ord_ib_link
  import onx_pkg::*;
  import onx_ord_pkg::*;
#(
    parameter int unsigned P_HDRS = IB_P_HDRS,
    parameter int unsigned CNT_W  = 12
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 restart_i,
    // enqueues from the receive filter
    input  logic                 p_commit_i,
    input  logic [FC_DATA_W-1:0] p_credits_i,
    input  logic                 np_commit_i,
    input  logic                 cpl_commit_i,
    output logic                 clear_o,
    output logic [    CNT_W-1:0] p_count_o,
    // host events
    input  logic                 event_valid_i,
    output logic                 event_ready_o,
    input  logic                 event_p_pop_i,
    input  logic                 event_p_retire_i,
    input  logic                 event_np_pop_i,
    // clearance increments to the host
    output logic                 clear_valid_o,
    input  logic                 clear_ready_i,
    output logic [          3:0] clear_np_o,
    output logic [          3:0] clear_cpl_o,
    // credit returns to onx_fc
    output logic                 ret_p_hdr_o,
    output logic [FC_DATA_W-1:0] ret_p_data_o,
    output logic                 ret_np_hdr_o,
    // every posted and non-posted tlp enqueued so far has left the queue
    output logic                 drained_o
);

  localparam int unsigned INDEX_W = $clog2(P_HDRS);

  if ((2 ** INDEX_W) != P_HDRS) begin : gen_depth_check
    $error("onx_ord_ib_link: P_HDRS must be a power of two");
  end

  logic [CNT_W-1:0] p_enq_q, np_enq_q, cpl_enq_q;
  logic [CNT_W-1:0] popped_q, retired_q, np_popped_q;
  logic [CNT_W-1:0] np_pub_q, cpl_pub_q;
  logic [CNT_W-1:0] np_clear_q, cpl_clear_q;
  logic [P_HDRS-1:0][CNT_W-1:0] ring_np_q, ring_cpl_q;
  logic [P_HDRS-1:0][FC_DATA_W-1:0] ring_credits_q;
  logic [CNT_W-1:0] np_gap, cpl_gap;
  logic [3:0] np_step, cpl_step;
  logic p_pop, p_retire, np_pop, send;
  logic pending_none;

  // Every posted tlp not yet retired by the host has a ring entry, indexed by its posted enqueue
  // count, with the non-posted and completion enqueue counts at its enqueue and the data credits
  // it took. The header credits it holds bound the ring to the posted header credits.

  // enqueue counts; the filter commits at most one tlp a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_enq_q   <= '0;
      np_enq_q  <= '0;
      cpl_enq_q <= '0;
    end else if (restart_i) begin
      p_enq_q   <= '0;
      np_enq_q  <= '0;
      cpl_enq_q <= '0;
    end else begin
      p_enq_q   <= p_enq_q + CNT_W'(p_commit_i);
      np_enq_q  <= np_enq_q + CNT_W'(np_commit_i);
      cpl_enq_q <= cpl_enq_q + CNT_W'(cpl_commit_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (p_commit_i) begin
      ring_np_q[p_enq_q[INDEX_W-1:0]]      <= np_enq_q;
      ring_cpl_q[p_enq_q[INDEX_W-1:0]]     <= cpl_enq_q;
      ring_credits_q[p_enq_q[INDEX_W-1:0]] <= p_credits_i;
    end
  end

  // an entry enqueued now is clear when no posted tlp is waiting for retirement
  assign pending_none = retired_q == p_enq_q;
  assign clear_o = pending_none;
  assign drained_o = pending_none && (np_popped_q == np_enq_q);
  assign p_count_o = p_enq_q;

  // host events, one record a cycle
  assign event_ready_o = !restart_i;
  assign p_pop = event_valid_i && event_ready_o && event_p_pop_i;
  assign p_retire = event_valid_i && event_ready_o && event_p_retire_i;
  assign np_pop = event_valid_i && event_ready_o && event_np_pop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_q     <= '0;
      retired_q    <= '0;
      np_popped_q  <= '0;
      ret_p_hdr_o  <= 1'b0;
      ret_p_data_o <= '0;
      ret_np_hdr_o <= 1'b0;
    end else if (restart_i) begin
      popped_q     <= '0;
      retired_q    <= '0;
      np_popped_q  <= '0;
      ret_p_hdr_o  <= 1'b0;
      ret_p_data_o <= '0;
      ret_np_hdr_o <= 1'b0;
    end else begin
      popped_q     <= popped_q + CNT_W'(p_pop);
      retired_q    <= retired_q + CNT_W'(p_retire);
      np_popped_q  <= np_popped_q + CNT_W'(np_pop);
      // header credits come back at retirement, data credits once the payload is read
      ret_p_hdr_o  <= p_retire;
      ret_p_data_o <= p_pop ? ring_credits_q[popped_q[INDEX_W-1:0]] : '0;
      ret_np_hdr_o <= np_pop;
    end
  end

  // An entry is clear once every posted tlp enqueued before it has retired, so the number of clear
  // entries of a class is the stamp of the oldest unretired posted tlp, or the enqueue count when
  // none is left. The host side learns it as increments.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_clear_q  <= '0;
      cpl_clear_q <= '0;
    end else if (restart_i) begin
      np_clear_q  <= '0;
      cpl_clear_q <= '0;
    end else if (pending_none) begin
      np_clear_q  <= np_enq_q;
      cpl_clear_q <= cpl_enq_q;
    end else begin
      np_clear_q  <= ring_np_q[retired_q[INDEX_W-1:0]];
      cpl_clear_q <= ring_cpl_q[retired_q[INDEX_W-1:0]];
    end
  end

  // Increments sent to the host, at most 15 of each a record. The step is registered, so the
  // subtract and the saturation do not run on into the published count. After a send the step
  // reads zero for a cycle, while it is worked out again from the new published count, which
  // limits the records to one every two cycles.
  logic [3:0] np_step_q, cpl_step_q;

  assign np_gap = np_clear_q - np_pub_q;
  assign cpl_gap = cpl_clear_q - cpl_pub_q;
  assign np_step = (np_gap > CNT_W'(15)) ? 4'd15 : 4'(np_gap);
  assign cpl_step = (cpl_gap > CNT_W'(15)) ? 4'd15 : 4'(cpl_gap);
  assign clear_valid_o = !restart_i && (np_step_q != '0 || cpl_step_q != '0);
  assign clear_np_o = np_step_q;
  assign clear_cpl_o = cpl_step_q;
  assign send = clear_valid_o && clear_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      np_pub_q   <= '0;
      cpl_pub_q  <= '0;
      np_step_q  <= '0;
      cpl_step_q <= '0;
    end else if (restart_i) begin
      np_pub_q   <= '0;
      cpl_pub_q  <= '0;
      np_step_q  <= '0;
      cpl_step_q <= '0;
    end else begin
      if (send) begin
        np_pub_q  <= np_pub_q + CNT_W'(np_step_q);
        cpl_pub_q <= cpl_pub_q + CNT_W'(cpl_step_q);
      end
      np_step_q  <= send ? '0 : np_step;
      cpl_step_q <= send ? '0 : cpl_step;
    end
  end

  // assertions
  `ONX_ASSERT(OneCommit, clk_i, rst_ni, $onehot0({p_commit_i, np_commit_i, cpl_commit_i}))
  `ONX_ASSERT(RingNotOverwritten, clk_i, rst_ni,
              p_commit_i |-> ((p_enq_q - retired_q) < CNT_W'(P_HDRS)))
  `ONX_ASSERT(RetireAfterPop, clk_i, rst_ni, p_retire |-> ((popped_q != retired_q) || p_pop))
  `ONX_ASSERT(PopEnqueued, clk_i, rst_ni, p_pop |-> (popped_q != p_enq_q))
  `ONX_ASSERT(NpPopEnqueued, clk_i, rst_ni, np_pop |-> (np_popped_q != np_enq_q))
  `ONX_ASSERT(ClearNotAhead, clk_i, rst_ni, !np_gap[CNT_W-1] && !cpl_gap[CNT_W-1])
  `ONX_ASSERT(StepWithinGap, clk_i, rst_ni,
              (CNT_W'(np_step_q) <= np_gap) && (CNT_W'(cpl_step_q) <= cpl_gap))

endmodule
