`include "onx_assert.svh"

module onx_ord_ib_queue
  import onx_pkg::*;
  import onx_ord_pkg::*;
#(
    parameter int unsigned P_HDRS = IB_P_HDRS,
    parameter int unsigned P_WORDS = IB_P_WORDS,
    parameter int unsigned NP_HDRS = IB_NP_HDRS,
    parameter int unsigned CPL_HDRS = IB_CPL_HDRS,
    parameter int unsigned CPL_WORDS = IB_CPL_WORDS,
    parameter int unsigned CNT_W = 12,
    parameter int unsigned NP_PASS = 64,
    localparam int unsigned CPL_HDRS_W = $clog2(CPL_HDRS + 1),
    localparam int unsigned CPL_WORDS_W = $clog2(CPL_WORDS + 1)
) (
    // link side
    input  logic                         link_clk_i,
    input  logic                         link_rst_ni,
    input  logic                         test_mode_i,
    output logic                         l_restart_o,
    output logic                         l_p_ready_o,
    output logic                         l_np_ready_o,
    output logic       [ CPL_HDRS_W-1:0] l_cpl_hdrs_free_o,
    output logic       [CPL_WORDS_W-1:0] l_cpl_words_free_o,
    input  logic                         l_p_word_valid_i,
    input  logic       [HOST_DATA_W-1:0] l_p_word_i,
    input  logic                         l_p_commit_i,
    input  tlp_hdr_t                     l_p_hdr_i,
    input  logic                         l_p_abort_i,
    input  logic                         l_np_commit_i,
    input  tlp_hdr_t                     l_np_hdr_i,
    input  logic                         l_np_ur_i,
    input  logic                         l_cpl_word_valid_i,
    input  logic       [HOST_DATA_W-1:0] l_cpl_word_i,
    input  logic                         l_cpl_last_i,
    input  logic                         l_cpl_commit_i,
    input  tlp_hdr_t                     l_cpl_hdr_i,
    input  logic       [      LEN_W-1:0] l_cpl_len_i,
    input  logic                         l_cpl_abort_i,
    output logic                         ret_p_hdr_o,
    output logic       [  FC_DATA_W-1:0] ret_p_data_o,
    output logic                         ret_np_hdr_o,
    input  logic                         l_contain_i,
    input  logic                         l_dl_up_i,
    // host side
    input  logic                         aclk_i,
    input  logic                         aresetn_i,
    output logic                         h_restart_o,
    input  logic                         h_contain_i,
    output logic                         h_discard_o,
    output logic                         ib_p_valid_o,
    input  logic                         ib_p_ready_i,
    output tlp_hdr_t                     ib_p_hdr_o,
    output host_beat_t                   ib_p_beat_o,
    output logic                         ib_p_abort_o,
    input  logic                         ib_p_retire_i,
    output logic                         ib_np_valid_o,
    input  logic                         ib_np_ready_i,
    output tlp_hdr_t                     ib_np_hdr_o,
    output logic                         ib_np_ur_o,
    output logic                         ib_np_clear_o,
    output logic                         ib_np_seen_o,
    output logic                         h_cpl_valid_o,
    input  logic                         h_cpl_ready_i,
    output ib_cpl_t                      h_cpl_o,
    output logic                         h_cpl_data_valid_o,
    input  logic                         h_cpl_data_ready_i,
    output logic       [HOST_DATA_W-1:0] h_cpl_data_o,
    output logic       [            3:0] h_cpl_clear_inc_o,
    output logic                         h_idle_o
);

  localparam int unsigned P_ADDR_W = $clog2(P_WORDS);
  localparam int unsigned EVENT_DEPTH = 8;
  localparam int unsigned CLEAR_DEPTH = 8;

  logic p_hdr_wpeer, np_wpeer, cpl_hdr_wpeer, cpl_data_wpeer, clear_wpeer, event_rpeer;
  logic p_hdr_rpeer, np_rpeer, cpl_hdr_rpeer, cpl_data_rpeer, clear_rpeer, event_wpeer;
  logic link_clear;

  assign l_restart_o = p_hdr_wpeer || np_wpeer || cpl_hdr_wpeer || cpl_data_wpeer || clear_wpeer ||
                       event_rpeer;
  assign h_restart_o = p_hdr_rpeer || np_rpeer || cpl_hdr_rpeer || cpl_data_rpeer || clear_rpeer ||
                       event_wpeer;
  assign link_clear = l_restart_o;

  // link-side bookkeeping
  logic clear_at_enq;
  logic l_drained;
  logic [CNT_W-1:0] p_count;
  logic [FC_DATA_W-1:0] p_credits;
  tlp_dw0_t p_dw0;
  logic unused_fields;
  logic event_valid, event_ready, event_p_pop, event_p_retire, event_np_pop;
  logic clear_valid, clear_ready;
  logic [3:0] clear_np, clear_cpl;
  logic h_event_valid, h_event_ready, h_event_p_pop, h_event_p_retire, h_event_np_pop;
  logic h_clear_valid, h_clear_ready;
  logic [3:0] h_clear_np, h_clear_cpl;

  assign p_dw0 = tlp_dw0_t'(l_p_hdr_i[0]);
  assign p_credits = data_credits(payload_dws(p_dw0.fmt[1], p_dw0.length));
  assign unused_fields = ^p_dw0;

  onx_ord_ib_link #(
      .P_HDRS(P_HDRS),
      .CNT_W (CNT_W)
  ) u_link (
      .clk_i           (link_clk_i),
      .rst_ni          (link_rst_ni),
      .restart_i       (link_clear),
      .p_commit_i      (l_p_commit_i),
      .p_credits_i     (p_credits),
      .np_commit_i     (l_np_commit_i),
      .cpl_commit_i    (l_cpl_commit_i),
      .clear_o         (clear_at_enq),
      .p_count_o       (p_count),
      .event_valid_i   (event_valid),
      .event_ready_o   (event_ready),
      .event_p_pop_i   (event_p_pop),
      .event_p_retire_i(event_p_retire),
      .event_np_pop_i  (event_np_pop),
      .clear_valid_o   (clear_valid),
      .clear_ready_i   (clear_ready),
      .clear_np_o      (clear_np),
      .clear_cpl_o     (clear_cpl),
      .ret_p_hdr_o     (ret_p_hdr_o),
      .ret_p_data_o    (ret_p_data_o),
      .ret_np_hdr_o    (ret_np_hdr_o),
      .drained_o       (l_drained)
  );

  // posted payload ram; space is guaranteed by the posted data and header credits
  logic [P_ADDR_W-1:0] wptr_q, start_q, wptr_next;
  logic p_ram_re;
  logic [P_ADDR_W-1:0] p_ram_raddr;
  logic [HOST_DATA_W-1:0] p_ram_rdata;

  assign wptr_next = (wptr_q == P_ADDR_W'(P_WORDS - 1)) ? '0 : wptr_q + P_ADDR_W'(1);

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      wptr_q  <= '0;
      start_q <= '0;
    end else if (link_clear) begin
      wptr_q  <= '0;
      start_q <= '0;
    end else if (l_p_abort_i) begin
      wptr_q <= start_q;
    end else begin
      if (l_p_word_valid_i) begin
        wptr_q <= wptr_next;
      end
      if (l_p_commit_i) begin
        start_q <= l_p_word_valid_i ? wptr_next : wptr_q;
      end
    end
  end

  onx_ram_2c #(
      .WIDTH(HOST_DATA_W),
      .DEPTH(P_WORDS)
  ) u_p_ram (
      .wclk_i (link_clk_i),
      .test_mode_i(test_mode_i),
      .rrst_ni(aresetn_i),
      .we_i   (l_p_word_valid_i && !link_clear),
      .waddr_i(wptr_q),
      .wdata_i(l_p_word_i),
      .rclk_i (aclk_i),
      .re_i   (p_ram_re),
      .raddr_i(p_ram_raddr),
      .rdata_o(p_ram_rdata)
  );

  // header crossings
  logic [5:0] last_unused;
  logic p_hdr_w_ready, np_w_ready, cpl_hdr_w_ready, cpl_data_w_ready;
  logic [ $clog2(P_HDRS+1)-1:0] p_hdr_free_unused;
  logic [$clog2(NP_HDRS+1)-1:0] np_free_unused;
  logic h_p_hdr_valid, h_p_hdr_ready;
  tlp_hdr_t h_p_hdr;
  logic h_np_valid, h_np_ready;
  ib_np_t h_np, l_np_entry;
  logic [CNT_W-1:0] h_np_stamp;
  ib_cpl_t l_cpl_entry;

  assign l_p_ready_o  = p_hdr_w_ready && !link_clear;
  assign l_np_ready_o = np_w_ready && !link_clear;
  assign l_np_entry   = '{hdr: l_np_hdr_i, ur: l_np_ur_i, clear: clear_at_enq};
  assign l_cpl_entry  = '{hdr: l_cpl_hdr_i, len: l_cpl_len_i, clear: clear_at_enq};

  onx_async_fifo #(
      .WIDTH($bits(tlp_hdr_t)),
      .DEPTH(P_HDRS)
  ) u_p_hdr (
      .wclk_i      (link_clk_i),
      .wrst_ni     (link_rst_ni),
      .test_mode_i (test_mode_i),
      .w_valid_i   (l_p_commit_i),
      .w_ready_o   (p_hdr_w_ready),
      .w_data_i    (l_p_hdr_i),
      .w_last_i    (1'b1),
      .w_abort_i   (1'b0),
      .w_free_o    (p_hdr_free_unused),
      .w_peer_rst_o(p_hdr_wpeer),
      .rclk_i      (aclk_i),
      .rrst_ni     (aresetn_i),
      .r_valid_o   (h_p_hdr_valid),
      .r_ready_i   (h_p_hdr_ready),
      .r_data_o    (h_p_hdr),
      .r_last_o    (last_unused[0]),
      .r_peer_rst_o(p_hdr_rpeer)
  );

  // each non-posted entry carries the posted enqueue count at its enqueue
  onx_async_fifo #(
      .WIDTH($bits(ib_np_t) + CNT_W),
      .DEPTH(NP_HDRS)
  ) u_np (
      .wclk_i      (link_clk_i),
      .wrst_ni     (link_rst_ni),
      .test_mode_i (test_mode_i),
      .w_valid_i   (l_np_commit_i),
      .w_ready_o   (np_w_ready),
      .w_data_i    ({l_np_entry, p_count}),
      .w_last_i    (1'b1),
      .w_abort_i   (1'b0),
      .w_free_o    (np_free_unused),
      .w_peer_rst_o(np_wpeer),
      .rclk_i      (aclk_i),
      .rrst_ni     (aresetn_i),
      .r_valid_o   (h_np_valid),
      .r_ready_i   (h_np_ready),
      .r_data_o    ({h_np, h_np_stamp}),
      .r_last_o    (last_unused[1]),
      .r_peer_rst_o(np_rpeer)
  );

  onx_async_fifo #(
      .WIDTH($bits(ib_cpl_t)),
      .DEPTH(CPL_HDRS)
  ) u_cpl_hdr (
      .wclk_i      (link_clk_i),
      .wrst_ni     (link_rst_ni),
      .test_mode_i (test_mode_i),
      .w_valid_i   (l_cpl_commit_i),
      .w_ready_o   (cpl_hdr_w_ready),
      .w_data_i    (l_cpl_entry),
      .w_last_i    (1'b1),
      .w_abort_i   (1'b0),
      .w_free_o    (l_cpl_hdrs_free_o),
      .w_peer_rst_o(cpl_hdr_wpeer),
      .rclk_i      (aclk_i),
      .rrst_ni     (aresetn_i),
      .r_valid_o   (h_cpl_valid_o),
      .r_ready_i   (h_cpl_ready_i),
      .r_data_o    (h_cpl_o),
      .r_last_o    (last_unused[2]),
      .r_peer_rst_o(cpl_hdr_rpeer)
  );

  onx_async_fifo #(
      .WIDTH(HOST_DATA_W),
      .DEPTH(CPL_WORDS)
  ) u_cpl_data (
      .wclk_i      (link_clk_i),
      .wrst_ni     (link_rst_ni),
      .test_mode_i (test_mode_i),
      .w_valid_i   (l_cpl_word_valid_i),
      .w_ready_o   (cpl_data_w_ready),
      .w_data_i    (l_cpl_word_i),
      .w_last_i    (l_cpl_last_i),
      .w_abort_i   (l_cpl_abort_i),
      .w_free_o    (l_cpl_words_free_o),
      .w_peer_rst_o(cpl_data_wpeer),
      .rclk_i      (aclk_i),
      .rrst_ni     (aresetn_i),
      .r_valid_o   (h_cpl_data_valid_o),
      .r_ready_i   (h_cpl_data_ready_i),
      .r_data_o    (h_cpl_data_o),
      .r_last_o    (last_unused[3]),
      .r_peer_rst_o(cpl_data_rpeer)
  );

  // event records, host to link
  logic [$clog2(EVENT_DEPTH+1)-1:0] event_free_unused;
  logic [$clog2(CLEAR_DEPTH+1)-1:0] clear_free_unused;

  onx_async_fifo #(
      .WIDTH(3),
      .DEPTH(EVENT_DEPTH)
  ) u_event (
      .wclk_i      (aclk_i),
      .wrst_ni     (aresetn_i),
      .test_mode_i (test_mode_i),
      .w_valid_i   (h_event_valid),
      .w_ready_o   (h_event_ready),
      .w_data_i    ({h_event_p_pop, h_event_p_retire, h_event_np_pop}),
      .w_last_i    (1'b1),
      .w_abort_i   (1'b0),
      .w_free_o    (event_free_unused),
      .w_peer_rst_o(event_wpeer),
      .rclk_i      (link_clk_i),
      .rrst_ni     (link_rst_ni),
      .r_valid_o   (event_valid),
      .r_ready_i   (event_ready),
      .r_data_o    ({event_p_pop, event_p_retire, event_np_pop}),
      .r_last_o    (last_unused[4]),
      .r_peer_rst_o(event_rpeer)
  );

  // clear increments, link to host
  onx_async_fifo #(
      .WIDTH(8),
      .DEPTH(CLEAR_DEPTH)
  ) u_clear (
      .wclk_i      (link_clk_i),
      .wrst_ni     (link_rst_ni),
      .test_mode_i (test_mode_i),
      .w_valid_i   (clear_valid),
      .w_ready_o   (clear_ready),
      .w_data_i    ({clear_np, clear_cpl}),
      .w_last_i    (1'b1),
      .w_abort_i   (1'b0),
      .w_free_o    (clear_free_unused),
      .w_peer_rst_o(clear_wpeer),
      .rclk_i      (aclk_i),
      .rrst_ni     (aresetn_i),
      .r_valid_o   (h_clear_valid),
      .r_ready_i   (h_clear_ready),
      .r_data_o    ({h_clear_np, h_clear_cpl}),
      .r_last_o    (last_unused[5]),
      .r_peer_rst_o(clear_rpeer)
  );

  // host-side read ports
  logic h_host_idle;

  onx_ord_ib_host #(
      .P_WORDS(P_WORDS),
      .CNT_W  (CNT_W),
      .NP_PASS(NP_PASS)
  ) u_host (
      .clk_i           (aclk_i),
      .rst_ni          (aresetn_i),
      .restart_i       (h_restart_o),
      .p_hdr_valid_i   (h_p_hdr_valid),
      .p_hdr_ready_o   (h_p_hdr_ready),
      .p_hdr_i         (h_p_hdr),
      .p_ram_re_o      (p_ram_re),
      .p_ram_addr_o    (p_ram_raddr),
      .p_ram_data_i    (p_ram_rdata),
      .ib_p_valid_o    (ib_p_valid_o),
      .ib_p_ready_i    (ib_p_ready_i),
      .ib_p_hdr_o      (ib_p_hdr_o),
      .ib_p_beat_o     (ib_p_beat_o),
      .ib_p_abort_o    (ib_p_abort_o),
      .ib_p_retire_i   (ib_p_retire_i),
      .np_valid_i      (h_np_valid),
      .np_ready_o      (h_np_ready),
      .np_i            (h_np),
      .np_stamp_i      (h_np_stamp),
      .ib_np_valid_o   (ib_np_valid_o),
      .ib_np_ready_i   (ib_np_ready_i),
      .ib_np_hdr_o     (ib_np_hdr_o),
      .ib_np_ur_o      (ib_np_ur_o),
      .ib_np_clear_o   (ib_np_clear_o),
      .ib_np_seen_o    (ib_np_seen_o),
      .clear_valid_i   (h_clear_valid),
      .clear_ready_o   (h_clear_ready),
      .clear_np_i      (h_clear_np),
      .clear_cpl_i     (h_clear_cpl),
      .cpl_clear_inc_o (h_cpl_clear_inc_o),
      .event_valid_o   (h_event_valid),
      .event_ready_i   (h_event_ready),
      .event_p_pop_o   (h_event_p_pop),
      .event_p_retire_o(h_event_p_retire),
      .event_np_pop_o  (h_event_np_pop),
      .idle_o          (h_host_idle)
  );

  // discard of what was taken before a containment
  logic h_discard_idle;

  onx_ord_ib_discard u_discard (
      .aclk_i     (aclk_i),
      .aresetn_i  (aresetn_i),
      .h_contain_i(h_contain_i),
      .h_discard_o(h_discard_o),
      .h_idle_o   (h_discard_idle),
      .link_clk_i (link_clk_i),
      .link_rst_ni(link_rst_ni),
      .l_contain_i(l_contain_i),
      .l_dl_up_i  (l_dl_up_i),
      .l_drained_i(l_drained)
  );

  // host side idle for the clock gate
  assign h_idle_o = !h_p_hdr_valid && !h_np_valid && !h_clear_valid && h_host_idle && h_discard_idle;

  // assertions
  `ONX_ASSERT(CplWordRoom, link_clk_i, link_rst_ni,
              (l_cpl_word_valid_i && !link_clear) |-> cpl_data_w_ready)
  `ONX_ASSERT(CplHdrRoom, link_clk_i, link_rst_ni,
              (l_cpl_commit_i && !link_clear) |-> cpl_hdr_w_ready)
  `ONX_ASSERT(CplLastWithCommit, link_clk_i, link_rst_ni,
              (l_cpl_word_valid_i && l_cpl_last_i) |-> l_cpl_commit_i)
  `ONX_ASSERT(AbortAlone, link_clk_i, link_rst_ni,
              l_cpl_abort_i |-> !(l_cpl_word_valid_i && l_cpl_last_i))

endmodule
