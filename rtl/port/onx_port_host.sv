`include "onx_assert.svh"

module onx_port_host
  import onx_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 256
) (
    input logic aclk_i,
    input logic aresetn_i,
    input logic tag_clk_i,
    input logic port_clk_i,
    input logic link_clk_i,
    input logic link_clk_misc_i,
    input logic link_rst_ni,
    input logic test_mode_i,

    // configuration, status and containment
    input host_cfg_t host_cfg_i,
    input port_host_cfg_t port_host_cfg_i,
    input port_link_cfg_t port_link_cfg_i,
    output port_link_cfg_t link_cfg_o,
    input logic contained_i,
    input logic contain_busy_i,
    input logic retrain_i,
    input port_status_t link_status_i,
    input logic ob_discard_i,
    output logic port_ready_o,
    output logic refuse_o,
    output port_status_t port_status_o,

    // outbound posted queue
    input logic ob_p_data_valid_i,
    output logic ob_p_data_ready_o,
    input ob_word_t ob_p_data_i,
    input logic ob_p_hdr_valid_i,
    output logic ob_p_hdr_ready_o,
    input ob_burst_t ob_p_hdr_i,
    output logic [7:0] ob_p_words_free_o,
    output logic [5:0] ob_p_hdrs_free_o,
    output logic ob_restart_o,

    // non-posted requests and responses
    input logic tag_req_valid_i,
    output logic tag_req_ready_o,
    input tag_req_t tag_req_i,
    output logic tag_r_valid_o,
    input logic tag_r_ready_i,
    output axi_r_t tag_r_o,
    output logic tag_b_valid_o,
    input logic tag_b_ready_i,
    output axi_b_t tag_b_o,

    // built completions
    input logic ob_cpl_hdr_valid_i,
    output logic ob_cpl_hdr_ready_o,
    input tlp_desc_t ob_cpl_hdr_i,
    input logic ob_cpl_data_valid_i,
    output logic ob_cpl_data_ready_o,
    input host_beat_t ob_cpl_data_i,
    input logic cpl_hold_i,

    // outbound queue, link side
    output logic l_restart_o,
    output logic [6:0] l_p_count_o,
    output logic l_burst_valid_o,
    input logic l_burst_ready_i,
    output ob_burst_t l_burst_o,
    output logic [6:0] l_burst_np_stamp_o,
    output logic [6:0] l_burst_cpl_stamp_o,
    output logic l_strb_valid_o,
    input logic l_strb_ready_i,
    output logic [HOST_STRB_W-1:0] l_strb_o,
    output logic l_strb_last_o,
    output logic l_data_valid_o,
    input logic l_data_ready_i,
    output logic [HOST_DATA_W-1:0] l_data_o,
    output logic l_np_valid_o,
    input logic l_np_ready_i,
    output ob_np_t l_np_o,
    output logic [6:0] l_np_stamp_o,
    output logic l_cpl_valid_o,
    input logic l_cpl_ready_i,
    output tlp_desc_t l_cpl_o,
    output logic [6:0] l_cpl_stamp_o,
    output logic l_cpl_data_valid_o,
    input logic l_cpl_data_ready_i,
    output logic [HOST_DATA_W-1:0] l_cpl_data_o,

    // inbound queue, host side
    input logic h_restart_i,
    input logic ib_discard_i,
    input logic ib_p_valid_i,
    output logic ib_p_ready_o,
    input tlp_hdr_t ib_p_hdr_i,
    input host_beat_t ib_p_beat_i,
    input logic ib_p_abort_i,
    output logic ib_p_retire_o,
    input logic ib_np_valid_i,
    output logic ib_np_ready_o,
    input tlp_hdr_t ib_np_hdr_i,
    input logic ib_np_ur_i,
    input logic ib_np_clear_i,
    input logic ib_np_seen_i,
    input logic h_cpl_valid_i,
    output logic h_cpl_ready_o,
    input onx_ord_pkg::ib_cpl_t h_cpl_i,
    input logic h_cpl_data_valid_i,
    output logic h_cpl_data_ready_o,
    input logic [HOST_DATA_W-1:0] h_cpl_data_i,
    input logic [3:0] h_cpl_clear_inc_i,

    // inbound writes and reads to the axi master
    output logic wr_req_valid_o,
    input logic wr_req_ready_i,
    output ib_wr_t wr_req_o,
    output logic wr_data_valid_o,
    input logic wr_data_ready_i,
    output host_beat_t wr_data_o,
    output logic wr_abort_o,
    input logic wr_done_i,
    input logic wr_err_i,
    output logic rd_req_valid_o,
    input logic rd_req_ready_i,
    output ib_rd_t rd_req_o,
    output logic ur_req_valid_o,
    input logic ur_req_ready_i,
    output ib_rd_t ur_req_o,

    // msi writes, virtual wires and pme messages
    output logic msi_valid_o,
    input logic msi_ready_i,
    output ib_msi_t msi_o,
    input logic msi_done_i,
    input logic msi_err_i,
    output logic intx_valid_o,
    output logic intx_assert_o,
    output logic [1:0] intx_pin_o,
    output logic intx_clear_o,
    output logic pme_valid_o,
    output logic [15:0] pme_requester_id_o,
    output logic pme_to_ack_o,

    // power management and errors
    output logic host_active_o,
    output logic tag_idle_o,
    output logic tag_wake_o,
    output logic port_idle_o,
    output logic port_wake_o,
    output logic tag_err_valid_o,
    output err_record_t tag_err_o,
    output logic dispatch_err_valid_o,
    output err_record_t dispatch_err_o
);

  // link status with the host's own containment state
  always_comb begin
    port_status_o = link_status_i;
    port_status_o.contained = contained_i;
  end

  // The link side discards the outbound queues while the port is contained or its data link is
  // down, and after either ends it goes on until the queues are empty. Requests after a release
  // are held at the queue inputs until that discard has ended, because anything queued beside the
  // old entries would be discarded with them. A discard with no containment behind it refuses new
  // requests as before. The hold lasts until the link side has answered the containment and
  // ROUND_TRIP cycles more, so a discard that has not yet shown the containment cannot end it.
  // A containment always takes the data link down, but the host sees that a few cycles late, and
  // the AXI slave routes a request a few cycles after taking it. So after a release the port refuses
  // as a contained port does until the host has seen the link go down and come back: the slave drops
  // posted bursts with an error response and the tracker answers non-posted requests with one. A
  // link that never trains again then holds nothing, and no held write stops the slave's posted
  // stage. A link that is never seen down stops the refusal when the hold ends.
  localparam int unsigned ROUND_TRIP = 8;
  localparam int unsigned AGE_W = $clog2(ROUND_TRIP + 1);

  logic hold_q, aged, down_seen_q, refuse, held;
  logic [AGE_W-1:0] age_q;

  assign refuse = contained_i || (hold_q && (!port_status_o.dl_active || !down_seen_q));
  assign refuse_o = refuse;
  assign port_ready_o = !refuse && port_status_o.dl_active && (hold_q || !ob_discard_i);
  assign aged = age_q == AGE_W'(ROUND_TRIP);

  // while refusing the queues take entries as before, so a dropped burst can still cancel its words
  assign held = hold_q && !refuse;

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      hold_q <= 1'b1;
      age_q <= '0;
      down_seen_q <= 1'b1;
    end else begin
      hold_q <= contain_busy_i || (hold_q && (ob_discard_i || !aged));
      down_seen_q <= (down_seen_q && !contain_busy_i) || !port_status_o.dl_active;
      if (contain_busy_i) begin
        age_q <= '0;
      end else if (hold_q && !aged) begin
        age_q <= age_q + AGE_W'(1);
      end
    end
  end

  logic queue_p_data_valid, queue_p_data_ready, queue_p_hdr_valid, queue_p_hdr_ready;
  logic queue_np_valid;

  assign queue_p_data_valid = ob_p_data_valid_i && !held;
  assign queue_p_hdr_valid = ob_p_hdr_valid_i && !held;
  assign ob_p_data_ready_o = queue_p_data_ready && !held;
  assign ob_p_hdr_ready_o = queue_p_hdr_ready && !held;

  // link configuration into the link domain
  logic [$bits(port_link_cfg_t)-1:0] link_cfg_word;
  logic link_cfg_update_unused;

  onx_cfg_sync #(
      .WIDTH($bits(port_link_cfg_t)),
      .RESET_VALUE('0)
  ) u_link_cfg_sync (
      .src_clk_i(aclk_i),
      .src_rst_ni(aresetn_i),
      .test_mode_i(test_mode_i),
      .src_data_i(port_link_cfg_i),
      .dst_clk_i(link_clk_misc_i),
      .dst_rst_ni(link_rst_ni),
      .dst_data_o(link_cfg_word),
      .dst_update_o(link_cfg_update_unused)
  );

  assign link_cfg_o = port_link_cfg_t'(link_cfg_word);

  // tracker
  logic ob_np_valid;
  logic ob_np_ready;
  logic tag_np_ready;
  ob_np_t ob_np;
  logic ib_cpl_valid;
  logic ib_cpl_ready;
  host_beat_t ib_cpl;
  tlp_hdr_t ib_cpl_hdr;
  logic ib_cpl_clear;
  logic ib_cpl_clear_valid;
  logic [TAG_W-1:0] ib_cpl_clear_tag;
  logic ib_cpl_abort;
  logic ib_cpl_drop;
  logic tag_evt_timeout;
  logic tag_evt_unexpected;
  logic tag_evt_retry;
  logic tag_evt_err_lost;

  onx_tag #(
      .NUM_TAGS(NUM_TAGS)
  ) u_tag (
      .aclk_i(tag_clk_i),
      .aresetn_i(aresetn_i),
      .test_mode_i(test_mode_i),
      .port_cfg_i(port_host_cfg_i),
      .host_cfg_i(host_cfg_i),
      .root_port_id_i(port_link_cfg_i.root_port_id),
      .tag_req_valid_i(tag_req_valid_i),
      .tag_req_ready_o(tag_req_ready_o),
      .tag_req_i(tag_req_i),
      .ob_np_valid_o(ob_np_valid),
      .ob_np_ready_i(tag_np_ready),
      .ob_np_o(ob_np),
      .ib_cpl_valid_i(ib_cpl_valid),
      .ib_cpl_ready_o(ib_cpl_ready),
      .ib_cpl_i(ib_cpl),
      .ib_cpl_hdr_i(ib_cpl_hdr),
      .ib_cpl_clear_i(ib_cpl_clear),
      .ib_cpl_clear_valid_i(ib_cpl_clear_valid),
      .ib_cpl_clear_tag_i(ib_cpl_clear_tag),
      .ib_cpl_abort_i(ib_cpl_abort),
      .ib_cpl_drop_i(ib_cpl_drop),
      .tag_r_valid_o(tag_r_valid_o),
      .tag_r_ready_i(tag_r_ready_i),
      .tag_r_o(tag_r_o),
      .tag_b_valid_o(tag_b_valid_o),
      .tag_b_ready_i(tag_b_ready_i),
      .tag_b_o(tag_b_o),
      .contain_i(refuse),
      .tag_idle_o(tag_idle_o),
      .err_valid_o(tag_err_valid_o),
      .err_o(tag_err_o),
      .evt_timeout_o(tag_evt_timeout),
      .evt_unexpected_o(tag_evt_unexpected),
      .evt_retry_o(tag_evt_retry),
      .evt_err_lost_o(tag_evt_err_lost)
  );

  // outbound queues, read on the link side
  assign queue_np_valid = ob_np_valid && !held;
  assign tag_np_ready = ob_np_ready && !held;

  onx_ord_ob_queue u_ob_queue (
      .aclk_i(port_clk_i),
      .aresetn_i(aresetn_i),
      .test_mode_i(test_mode_i),
      .ob_p_data_valid_i(queue_p_data_valid),
      .ob_p_data_ready_o(queue_p_data_ready),
      .ob_p_data_i(ob_p_data_i),
      .ob_p_hdr_valid_i(queue_p_hdr_valid),
      .ob_p_hdr_ready_o(queue_p_hdr_ready),
      .ob_p_hdr_i(ob_p_hdr_i),
      .ob_p_words_free_o(ob_p_words_free_o),
      .ob_p_hdrs_free_o(ob_p_hdrs_free_o),
      .ob_np_valid_i(queue_np_valid),
      .ob_np_ready_o(ob_np_ready),
      .ob_np_i(ob_np),
      .ob_cpl_hdr_valid_i(ob_cpl_hdr_valid_i),
      .ob_cpl_hdr_ready_o(ob_cpl_hdr_ready_o),
      .ob_cpl_hdr_i(ob_cpl_hdr_i),
      .ob_cpl_data_valid_i(ob_cpl_data_valid_i),
      .ob_cpl_data_ready_o(ob_cpl_data_ready_o),
      .ob_cpl_data_i(ob_cpl_data_i),
      .ob_cpl_flush_i(contained_i || ib_discard_i),
      .ob_cpl_hold_i(cpl_hold_i),
      .ob_restart_o(ob_restart_o),
      .link_clk_i(link_clk_i),
      .link_rst_ni(link_rst_ni),
      .l_restart_o(l_restart_o),
      .l_p_count_o(l_p_count_o),
      .l_burst_valid_o(l_burst_valid_o),
      .l_burst_ready_i(l_burst_ready_i),
      .l_burst_o(l_burst_o),
      .l_burst_np_stamp_o(l_burst_np_stamp_o),
      .l_burst_cpl_stamp_o(l_burst_cpl_stamp_o),
      .l_strb_valid_o(l_strb_valid_o),
      .l_strb_ready_i(l_strb_ready_i),
      .l_strb_o(l_strb_o),
      .l_strb_last_o(l_strb_last_o),
      .l_data_valid_o(l_data_valid_o),
      .l_data_ready_i(l_data_ready_i),
      .l_data_o(l_data_o),
      .l_np_valid_o(l_np_valid_o),
      .l_np_ready_i(l_np_ready_i),
      .l_np_o(l_np_o),
      .l_np_stamp_o(l_np_stamp_o),
      .l_cpl_valid_o(l_cpl_valid_o),
      .l_cpl_ready_i(l_cpl_ready_i),
      .l_cpl_o(l_cpl_o),
      .l_cpl_stamp_o(l_cpl_stamp_o),
      .l_cpl_data_valid_o(l_cpl_data_valid_o),
      .l_cpl_data_ready_i(l_cpl_data_ready_i),
      .l_cpl_data_o(l_cpl_data_o)
  );

  // completions to the tracker
  logic deliver_idle;

  onx_ord_cpl_deliver u_cpl_deliver (
      .aclk_i(port_clk_i),
      .aresetn_i(aresetn_i),
      .test_mode_i(test_mode_i),
      .restart_i(h_restart_i),
      .contain_i(refuse),
      .h_cpl_valid_i(h_cpl_valid_i),
      .h_cpl_ready_o(h_cpl_ready_o),
      .h_cpl_i(h_cpl_i),
      .h_cpl_data_valid_i(h_cpl_data_valid_i),
      .h_cpl_data_ready_o(h_cpl_data_ready_o),
      .h_cpl_data_i(h_cpl_data_i),
      .clear_inc_i(h_cpl_clear_inc_i),
      .ib_cpl_valid_o(ib_cpl_valid),
      .ib_cpl_ready_i(ib_cpl_ready),
      .ib_cpl_o(ib_cpl),
      .ib_cpl_hdr_o(ib_cpl_hdr),
      .ib_cpl_clear_o(ib_cpl_clear),
      .ib_cpl_clear_valid_o(ib_cpl_clear_valid),
      .ib_cpl_clear_tag_o(ib_cpl_clear_tag),
      .ib_cpl_abort_o(ib_cpl_abort),
      .ib_cpl_drop_o(ib_cpl_drop),
      .idle_o(deliver_idle)
  );

  // inbound dispatcher
  logic dispatch_idle;

  onx_ord_ib_dispatch #(
      .P_HDRS(IB_P_HDRS)
  ) u_ib_dispatch (
      .aclk_i(port_clk_i),
      .aresetn_i(aresetn_i),
      .test_mode_i(test_mode_i),
      .bus_master_i(port_host_cfg_i.bus_master),
      .msi_enable_i(host_cfg_i.msi_enable),
      .msi_base_i(host_cfg_i.msi_base),
      .msi_limit_i(host_cfg_i.msi_limit),
      .contain_i(contained_i || ib_discard_i),
      .h_restart_i(h_restart_i),
      .ib_p_valid_i(ib_p_valid_i),
      .ib_p_ready_o(ib_p_ready_o),
      .ib_p_hdr_i(ib_p_hdr_i),
      .ib_p_beat_i(ib_p_beat_i),
      .ib_p_abort_i(ib_p_abort_i),
      .ib_p_retire_o(ib_p_retire_o),
      .ib_np_valid_i(ib_np_valid_i),
      .ib_np_ready_o(ib_np_ready_o),
      .ib_np_hdr_i(ib_np_hdr_i),
      .ib_np_ur_i(ib_np_ur_i),
      .ib_np_clear_i(ib_np_clear_i),
      .ib_np_seen_i(ib_np_seen_i),
      .wr_req_valid_o(wr_req_valid_o),
      .wr_req_ready_i(wr_req_ready_i),
      .wr_req_o(wr_req_o),
      .wr_data_valid_o(wr_data_valid_o),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o(wr_data_o),
      .wr_abort_o(wr_abort_o),
      .wr_done_i(wr_done_i),
      .wr_err_i(wr_err_i),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o(rd_req_o),
      .ur_req_valid_o(ur_req_valid_o),
      .ur_req_ready_i(ur_req_ready_i),
      .ur_req_o(ur_req_o),
      .msi_valid_o(msi_valid_o),
      .msi_ready_i(msi_ready_i),
      .msi_o(msi_o),
      .msi_done_i(msi_done_i),
      .msi_err_i(msi_err_i),
      .intx_valid_o(intx_valid_o),
      .intx_assert_o(intx_assert_o),
      .intx_pin_o(intx_pin_o),
      .pme_valid_o(pme_valid_o),
      .pme_requester_id_o(pme_requester_id_o),
      .pme_to_ack_o(pme_to_ack_o),
      .err_valid_o(dispatch_err_valid_o),
      .err_o(dispatch_err_o),
      .idle_o(dispatch_idle)
  );

  // virtual wires drop while the link is down or the port contained
  assign intx_clear_o = contained_i || !port_status_o.dl_active;

  // activity that keeps the link out of low power and the tracker clock running
  assign host_active_o = ob_p_hdr_valid_i || ob_p_data_valid_i || tag_req_valid_i || ob_np_valid ||
      ob_cpl_hdr_valid_i || ob_cpl_data_valid_i || retrain_i;
  assign tag_wake_o = tag_req_valid_i || ib_cpl_valid || ib_cpl_clear_valid || ib_cpl_abort ||
      contained_i;

  // port clock: a valid into any of its units, a restart or containment opens it at once
  assign port_wake_o = ob_p_data_valid_i || ob_p_hdr_valid_i || ob_np_valid || ob_cpl_hdr_valid_i ||
      ob_cpl_data_valid_i || ib_p_valid_i || ib_np_valid_i || h_cpl_valid_i || h_cpl_data_valid_i ||
      h_restart_i || ob_restart_o || contained_i;
  assign port_idle_o = deliver_idle && dispatch_idle;

  // outputs without a use
  logic unused_events;

  assign unused_events = ^{tag_evt_timeout, tag_evt_unexpected, tag_evt_retry, tag_evt_err_lost};

  `ONX_ASSERT(refused_offers_dropped_a, aclk_i, aresetn_i, refuse |-> !ob_p_data_valid_i && !ob_np_valid)

endmodule
