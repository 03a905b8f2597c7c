`include "onx_assert.svh"

module onx_port_link
  import onx_pkg::*;
#(
    parameter int unsigned REPLAY_BYTES = 8192
) (
    // free-running and gated link clocks, host clocks for the crossings into the host domain
    input logic link_clk_i,
    input logic link_rst_ni,
    input logic link_clk_dll_tx_i,
    input logic link_clk_dll_rx_i,
    input logic link_clk_fc_i,
    input logic link_clk_ob_arb_i,
    input logic link_clk_rx_filter_i,
    input logic link_clk_ib_queue_i,
    input logic link_clk_misc_i,
    input logic aclk_i,
    input logic aclk_port_i,
    input logic aresetn_i,
    input logic test_mode_i,

    // configuration and containment, link domain
    input port_link_cfg_t link_cfg_i,
    input logic contain_i,

    // outbound queue, link side
    input logic l_restart_i,
    input logic [6:0] l_p_count_i,
    input logic l_burst_valid_i,
    output logic l_burst_ready_o,
    input ob_burst_t l_burst_i,
    input logic [6:0] l_burst_np_stamp_i,
    input logic [6:0] l_burst_cpl_stamp_i,
    input logic l_strb_valid_i,
    output logic l_strb_ready_o,
    input logic [HOST_STRB_W-1:0] l_strb_i,
    input logic l_strb_last_i,
    input logic l_data_valid_i,
    output logic l_data_ready_o,
    input logic [HOST_DATA_W-1:0] l_data_i,
    input logic l_np_valid_i,
    output logic l_np_ready_o,
    input ob_np_t l_np_i,
    input logic [6:0] l_np_stamp_i,
    input logic l_cpl_valid_i,
    output logic l_cpl_ready_o,
    input tlp_desc_t l_cpl_i,
    input logic [6:0] l_cpl_stamp_i,
    input logic l_cpl_data_valid_i,
    output logic l_cpl_data_ready_o,
    input logic [HOST_DATA_W-1:0] l_cpl_data_i,

    // inbound queue, host side
    output logic h_restart_o,
    input logic h_contain_i,
    output logic h_discard_o,
    output logic ib_p_valid_o,
    input logic ib_p_ready_i,
    output tlp_hdr_t ib_p_hdr_o,
    output host_beat_t ib_p_beat_o,
    output logic ib_p_abort_o,
    input logic ib_p_retire_i,
    output logic ib_np_valid_o,
    input logic ib_np_ready_i,
    output tlp_hdr_t ib_np_hdr_o,
    output logic ib_np_ur_o,
    output logic ib_np_clear_o,
    output logic ib_np_seen_o,
    output logic h_cpl_valid_o,
    input logic h_cpl_ready_i,
    output onx_ord_pkg::ib_cpl_t h_cpl_o,
    output logic h_cpl_data_valid_o,
    input logic h_cpl_data_ready_i,
    output logic [HOST_DATA_W-1:0] h_cpl_data_o,
    output logic [3:0] h_cpl_clear_inc_o,
    output logic ib_idle_o,

    // link status and outbound discard, host domain
    output port_status_t host_status_o,
    output logic host_discard_o,
    output logic host_cpl_hold_o,

    // power management
    input logic pm_tx_block_i,
    input logic pm_dll_block_i,
    input logic pm_ack_drop_i,
    input logic pm_fc_flush_i,
    input logic pm_tx_req_valid_i,
    output logic pm_tx_req_ready_o,
    input dllp_t pm_tx_req_i,
    input logic pm_nak_req_i,
    input logic pm_turn_off_req_i,
    input logic pm_turn_off_mark_i,
    output logic pm_msg_start_o,
    output msg_code_e pm_msg_code_o,
    output logic pm_msg_done_o,
    input logic pm_in_l0s_i,
    input logic pm_in_l1_i,
    input l1_substate_e pm_substate_i,
    output logic pm_rx_dllp_valid_o,
    output dllp_t pm_rx_dllp_o,
    output logic ltr_valid_o,
    output logic rx_p_commit_o,
    output tlp_hdr_t rx_p_hdr_o,
    output dl_state_e dl_state_o,
    output logic tx_pending_o,
    output logic tl_tx_busy_o,
    output logic tx_acked_o,
    output logic tx_empty_o,
    output logic ack_owed_o,
    output logic update_owed_o,

    // errors and events
    output logic filter_err_valid_o,
    output err_record_t filter_err_o,
    output logic fc_err_valid_o,
    output err_record_t fc_err_o,
    output logic dll_protocol_o,
    output logic bad_tlp_o,
    output logic bad_dllp_o,
    output logic replay_timeout_o,
    output logic replay_rollover_o,
    output logic stall_o,
    output logic msg_valid_o,
    output tlp_hdr_t msg_hdr_o,

    // packet interface
    output logic phy_tx_valid_o,
    input logic phy_tx_ready_i,
    output logic [LINK_DATA_W-1:0] phy_tx_data_o,
    output logic phy_tx_sop_o,
    output logic phy_tx_eop_o,
    output logic phy_tx_dllp_o,
    output logic [LINK_DWS_W-1:0] phy_tx_last_dws_o,
    output logic phy_tx_nullify_o,
    input logic phy_rx_valid_i,
    input logic [LINK_DATA_W-1:0] phy_rx_data_i,
    input logic phy_rx_sop_i,
    input logic phy_rx_eop_i,
    input logic phy_rx_dllp_i,
    input logic [LINK_DWS_W-1:0] phy_rx_last_dws_i,
    input logic phy_rx_error_i,
    input logic phy_rx_nullify_i,
    input logic phy_link_up_i,
    input logic [3:0] phy_link_state_i,
    input logic [2:0] phy_link_speed_i,
    input logic [2:0] phy_link_width_i,
    output logic phy_link_disable_o,
    output logic phy_retrain_o,
    input logic phy_retrain_ack_i
);

  localparam int unsigned STATUS_W = $bits(port_status_t);

  // data link layer
  dl_state_e dl_state;
  logic fc_init_done;
  logic tl_tx_valid;
  logic tl_tx_ready;
  link_beat_t tl_tx_beat;
  logic [LEN_W:0] tl_tx_dws;
  logic tl_tx_abort;
  logic dll_tx_idle;
  logic fc_tx_req_valid;
  logic fc_tx_req_ready;
  dllp_t fc_tx_req;
  logic rx_acknak_valid;
  logic rx_acknak_nak;
  logic [SEQ_W-1:0] rx_acknak_seq;
  logic acknak_req;
  logic acknak_nak;
  logic [SEQ_W-1:0] acknak_seq;
  logic acknak_taken;
  logic dll_flush;
  logic dll_retrain;
  logic tx_nullify_valid;
  tlp_dw0_t tx_nullify_hdr;
  logic ev_replay_start_unused;
  logic dl_rx_valid;
  link_beat_t dl_rx_beat;
  logic dl_rx_drop;
  logic rx_fc_dllp_valid;
  fc_dllp_t rx_fc_dllp;
  logic ev_rx_error_unused;

  // The data link layer restarts only with the physical link, because the partner keeps its
  // sequence numbers and credits until the link goes down. A containment or link reset that ends
  // with the link still up keeps the link disabled and the layer flushed until the PHY drops it.
  logic down_wait_q;

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      down_wait_q <= 1'b1;
    end else begin
      down_wait_q <= (down_wait_q || contain_i) && phy_link_up_i;
    end
  end

  assign dll_flush = contain_i || down_wait_q || !phy_link_up_i;
  assign dl_state_o = dl_state;

  onx_dll_tx #(
      .REPLAY_BYTES(REPLAY_BYTES)
  ) u_dll_tx (
      .clk_i(link_clk_dll_tx_i),
      .rst_ni(link_rst_ni),
      .test_mode_i(test_mode_i),
      .tl_tx_valid_i(tl_tx_valid),
      .tl_tx_ready_o(tl_tx_ready),
      .tl_tx_beat_i(tl_tx_beat),
      .tl_tx_dws_i(tl_tx_dws),
      .tl_tx_abort_i(tl_tx_abort),
      .tx_block_i(pm_dll_block_i),
      .dllp_hold_i(pm_dll_block_i),
      .pm_ack_drop_i(pm_ack_drop_i),
      .dll_tx_idle_o(dll_tx_idle),
      .tx_acked_o(tx_acked_o),
      .tx_empty_o(tx_empty_o),
      .fc_tx_req_valid_i(fc_tx_req_valid),
      .fc_tx_req_ready_o(fc_tx_req_ready),
      .fc_tx_req_i(fc_tx_req),
      .pm_tx_req_valid_i(pm_tx_req_valid_i),
      .pm_tx_req_ready_o(pm_tx_req_ready_o),
      .pm_tx_req_i(pm_tx_req_i),
      .dl_state_i(dl_state),
      .rx_acknak_valid_i(rx_acknak_valid),
      .rx_acknak_nak_i(rx_acknak_nak),
      .rx_acknak_seq_i(rx_acknak_seq),
      .acknak_req_i(acknak_req),
      .acknak_nak_i(acknak_nak),
      .acknak_seq_i(acknak_seq),
      .ack_owed_i(ack_owed_o),
      .acknak_taken_o(acknak_taken),
      .replay_timeout_i(link_cfg_i.replay_timeout),
      .flush_i(dll_flush),
      .phy_link_up_i(phy_link_up_i),
      .phy_tx_valid_o(phy_tx_valid_o),
      .phy_tx_ready_i(phy_tx_ready_i),
      .phy_tx_data_o(phy_tx_data_o),
      .phy_tx_sop_o(phy_tx_sop_o),
      .phy_tx_eop_o(phy_tx_eop_o),
      .phy_tx_dllp_o(phy_tx_dllp_o),
      .phy_tx_last_dws_o(phy_tx_last_dws_o),
      .phy_tx_nullify_o(phy_tx_nullify_o),
      .phy_retrain_o(dll_retrain),
      .phy_retrain_ack_i(phy_retrain_ack_i),
      .tx_nullify_valid_o(tx_nullify_valid),
      .tx_nullify_hdr_o(tx_nullify_hdr),
      .ev_replay_start_o(ev_replay_start_unused),
      .ev_replay_timeout_o(replay_timeout_o),
      .ev_replay_rollover_o(replay_rollover_o),
      .ev_protocol_error_o(dll_protocol_o)
  );

  onx_dll_rx u_dll_rx (
      .clk_i(link_clk_dll_rx_i),
      .rst_ni(link_rst_ni),
      .phy_rx_valid_i(phy_rx_valid_i),
      .phy_rx_data_i(phy_rx_data_i),
      .phy_rx_sop_i(phy_rx_sop_i),
      .phy_rx_eop_i(phy_rx_eop_i),
      .phy_rx_dllp_i(phy_rx_dllp_i),
      .phy_rx_last_dws_i(phy_rx_last_dws_i),
      .phy_rx_error_i(phy_rx_error_i),
      .phy_rx_nullify_i(phy_rx_nullify_i),
      .phy_link_up_i(phy_link_up_i),
      .flush_i(dll_flush),
      .fc_init_done_i(fc_init_done),
      .ack_latency_i(link_cfg_i.ack_latency),
      .dl_rx_valid_o(dl_rx_valid),
      .dl_rx_beat_o(dl_rx_beat),
      .dl_rx_drop_o(dl_rx_drop),
      .dl_state_o(dl_state),
      .fc_dllp_valid_o(rx_fc_dllp_valid),
      .fc_dllp_o(rx_fc_dllp),
      .pm_rx_dllp_valid_o(pm_rx_dllp_valid_o),
      .pm_rx_dllp_o(pm_rx_dllp_o),
      .rx_acknak_valid_o(rx_acknak_valid),
      .rx_acknak_nak_o(rx_acknak_nak),
      .rx_acknak_seq_o(rx_acknak_seq),
      .acknak_req_o(acknak_req),
      .acknak_nak_o(acknak_nak),
      .acknak_seq_o(acknak_seq),
      .ack_owed_o(ack_owed_o),
      .acknak_taken_i(acknak_taken),
      .ev_bad_tlp_o(bad_tlp_o),
      .ev_bad_dllp_o(bad_dllp_o),
      .ev_rx_error_o(ev_rx_error_unused)
  );

  // flow control
  logic rx_consume_valid;
  credit_class_e rx_consume_cls;
  logic [FC_DATA_W-1:0] rx_consume_data;
  logic rx_refund_valid;
  credit_class_e rx_refund_cls;
  logic [FC_DATA_W-1:0] rx_refund_data;
  logic rx_free_valid;
  credit_class_e rx_free_cls;
  logic [FC_DATA_W-1:0] rx_free_data;
  logic [FC_HDR_W-1:0] rx_p_hdr_avail;
  logic [FC_DATA_W-1:0] rx_p_data_avail;
  logic [FC_HDR_W-1:0] rx_np_hdr_avail;
  logic [2:0][FC_HDR_W-1:0] tx_hdr_avail;
  logic [2:0][FC_DATA_W-1:0] tx_data_avail;
  logic tx_commit_valid;
  credit_class_e tx_commit_cls;
  logic [FC_DATA_W-1:0] tx_commit_data;
  logic ib_restart_link;
  logic ret_p_hdr;
  logic [FC_DATA_W-1:0] ret_p_data;
  logic ret_np_hdr;

  onx_fc u_fc (
      .link_clk_i(link_clk_fc_i),
      .link_rst_ni(link_rst_ni),
      .dl_state_i(dl_state),
      .fc_init_done_o(fc_init_done),
      .pm_flush_i(pm_fc_flush_i),
      .update_owed_o(update_owed_o),
      .fc_dllp_valid_i(rx_fc_dllp_valid),
      .fc_dllp_i(rx_fc_dllp),
      .rx_tlp_i(dl_rx_valid && dl_rx_beat.sop),
      .fc_tx_req_valid_o(fc_tx_req_valid),
      .fc_tx_req_ready_i(fc_tx_req_ready),
      .fc_tx_req_o(fc_tx_req),
      .rx_consume_valid_i(rx_consume_valid),
      .rx_consume_cls_i(rx_consume_cls),
      .rx_consume_data_i(rx_consume_data),
      .rx_refund_valid_i(rx_refund_valid),
      .rx_refund_cls_i(rx_refund_cls),
      .rx_refund_data_i(rx_refund_data),
      .rx_free_valid_i(rx_free_valid),
      .rx_free_cls_i(rx_free_cls),
      .rx_free_data_i(rx_free_data),
      .ret_p_hdr_i(ret_p_hdr),
      .ret_p_data_i(ret_p_data),
      .ret_np_hdr_i(ret_np_hdr),
      .rx_flush_i(ib_restart_link),
      .rx_p_hdr_avail_o(rx_p_hdr_avail),
      .rx_p_data_avail_o(rx_p_data_avail),
      .rx_np_hdr_avail_o(rx_np_hdr_avail),
      .tx_hdr_avail_o(tx_hdr_avail),
      .tx_data_avail_o(tx_data_avail),
      .tx_commit_valid_i(tx_commit_valid),
      .tx_commit_cls_i(tx_commit_cls),
      .tx_commit_data_i(tx_commit_data),
      .tx_nullify_valid_i(tx_nullify_valid),
      .tx_nullify_hdr_i(tx_nullify_hdr),
      .err_valid_o(fc_err_valid_o),
      .err_o(fc_err_o)
  );

  // outbound arbiter
  logic arb_tx_valid;
  logic arb_tx_ready;
  link_beat_t arb_tx_beat;
  logic [LEN_W:0] arb_tx_dws;
  logic arb_tx_abort;
  logic arb_tx_commit_valid;
  credit_class_e arb_tx_commit_cls;
  logic [FC_DATA_W-1:0] arb_tx_commit_data;
  logic msg_arb_block;
  logic msg_p_hold;
  logic p_retire;
  logic [6:0] p_retired;
  logic ob_flush;
  logic discard;

  // the outbound queues are discarded whenever the data link is down, not only under containment,
  // because what they hold was meant for an endpoint that is being reset or disabled. A non-posted
  // request dropped here stays open in onx_tag and gets the completion timeout response.
  assign ob_flush = contain_i || (dl_state != DL_ACTIVE);

  onx_ord_ob_arb u_ob_arb (
      .link_clk_i(link_clk_ob_arb_i),
      .link_rst_ni(link_rst_ni),
      .test_mode_i(test_mode_i),
      .mps_i(link_cfg_i.mps),
      .root_port_id_i(link_cfg_i.root_port_id),
      .stall_limit_i(link_cfg_i.stall_limit),
      .dl_state_i(dl_state),
      .tx_block_i(pm_tx_block_i || msg_arb_block),
      .p_hold_i(msg_p_hold),
      .contain_i(ob_flush),
      .restart_i(l_restart_i),
      .burst_valid_i(l_burst_valid_i),
      .burst_ready_o(l_burst_ready_o),
      .burst_i(l_burst_i),
      .burst_np_stamp_i(l_burst_np_stamp_i),
      .burst_cpl_stamp_i(l_burst_cpl_stamp_i),
      .strb_valid_i(l_strb_valid_i),
      .strb_ready_o(l_strb_ready_o),
      .strb_i(l_strb_i),
      .strb_last_i(l_strb_last_i),
      .data_valid_i(l_data_valid_i),
      .data_ready_o(l_data_ready_o),
      .data_i(l_data_i),
      .np_valid_i(l_np_valid_i),
      .np_ready_o(l_np_ready_o),
      .np_i(l_np_i),
      .np_stamp_i(l_np_stamp_i),
      .cpl_valid_i(l_cpl_valid_i),
      .cpl_ready_o(l_cpl_ready_o),
      .cpl_i(l_cpl_i),
      .cpl_stamp_i(l_cpl_stamp_i),
      .cpl_data_valid_i(l_cpl_data_valid_i),
      .cpl_data_ready_o(l_cpl_data_ready_o),
      .cpl_data_i(l_cpl_data_i),
      .tx_hdr_avail_i(tx_hdr_avail),
      .tx_data_avail_i(tx_data_avail),
      .tx_commit_valid_o(arb_tx_commit_valid),
      .tx_commit_cls_o(arb_tx_commit_cls),
      .tx_commit_data_o(arb_tx_commit_data),
      .tl_tx_valid_o(arb_tx_valid),
      .tl_tx_ready_i(arb_tx_ready),
      .tl_tx_beat_o(arb_tx_beat),
      .tl_tx_dws_o(arb_tx_dws),
      .tl_tx_abort_o(arb_tx_abort),
      .tx_pending_o(tx_pending_o),
      .p_retire_o(p_retire),
      .p_retired_o(p_retired),
      .discard_o(discard),
      .stall_o(stall_o)
  );

  assign tl_tx_busy_o = arb_tx_valid;

  // power management messages join the arbiter's stream between tlps
  onx_pm_msg u_pm_msg (
      .clk_i(link_clk_ob_arb_i),
      .rst_ni(link_rst_ni),
      .root_port_id_i(link_cfg_i.root_port_id),
      .dl_state_i(dl_state),
      .nak_req_i(pm_nak_req_i),
      .turn_off_req_i(pm_turn_off_req_i),
      .turn_off_mark_i(pm_turn_off_mark_i),
      .msg_start_o(pm_msg_start_o),
      .msg_code_o(pm_msg_code_o),
      .msg_done_o(pm_msg_done_o),
      .restart_i(l_restart_i),
      .p_count_i(l_p_count_i),
      .p_retired_i(p_retired),
      .p_retire_i(p_retire),
      .p_hold_o(msg_p_hold),
      .arb_block_o(msg_arb_block),
      .arb_valid_i(arb_tx_valid),
      .arb_ready_o(arb_tx_ready),
      .arb_beat_i(arb_tx_beat),
      .arb_dws_i(arb_tx_dws),
      .arb_abort_i(arb_tx_abort),
      .arb_commit_valid_i(arb_tx_commit_valid),
      .arb_commit_cls_i(arb_tx_commit_cls),
      .arb_commit_data_i(arb_tx_commit_data),
      .p_hdr_avail_i(tx_hdr_avail[CLASS_P]),
      .tl_tx_valid_o(tl_tx_valid),
      .tl_tx_ready_i(tl_tx_ready),
      .tl_tx_beat_o(tl_tx_beat),
      .tl_tx_dws_o(tl_tx_dws),
      .tl_tx_abort_o(tl_tx_abort),
      .commit_valid_o(tx_commit_valid),
      .commit_cls_o(tx_commit_cls),
      .commit_data_o(tx_commit_data)
  );

  // receive filter
  logic q_p_ready;
  logic q_np_ready;
  logic [$clog2(IB_CPL_HDRS+1)-1:0] q_cpl_hdrs_free;
  logic [$clog2(IB_CPL_WORDS+1)-1:0] q_cpl_words_free;
  logic q_p_word_valid;
  logic [HOST_DATA_W-1:0] q_p_word;
  logic q_p_commit;
  tlp_hdr_t q_p_hdr;
  logic q_p_abort;
  logic q_np_commit;
  tlp_hdr_t q_np_hdr;
  logic q_np_ur;
  logic q_cpl_word_valid;
  logic [HOST_DATA_W-1:0] q_cpl_word;
  logic q_cpl_last;
  logic q_cpl_commit;
  tlp_hdr_t q_cpl_hdr;
  logic [LEN_W-1:0] q_cpl_len;
  logic q_cpl_abort;

  onx_ord_rx_filter u_rx_filter (
      .link_clk_i(link_clk_rx_filter_i),
      .link_rst_ni(link_rst_ni),
      .mps_i(link_cfg_i.mps),
      .contain_i(contain_i),
      .dl_rx_valid_i(dl_rx_valid),
      .dl_rx_beat_i(dl_rx_beat),
      .dl_rx_drop_i(dl_rx_drop),
      .rx_p_hdr_avail_i(rx_p_hdr_avail),
      .rx_p_data_avail_i(rx_p_data_avail),
      .rx_np_hdr_avail_i(rx_np_hdr_avail),
      .rx_consume_valid_o(rx_consume_valid),
      .rx_consume_cls_o(rx_consume_cls),
      .rx_consume_data_o(rx_consume_data),
      .rx_refund_valid_o(rx_refund_valid),
      .rx_refund_cls_o(rx_refund_cls),
      .rx_refund_data_o(rx_refund_data),
      .rx_free_valid_o(rx_free_valid),
      .rx_free_cls_o(rx_free_cls),
      .rx_free_data_o(rx_free_data),
      .q_restart_i(ib_restart_link),
      .q_p_ready_i(q_p_ready),
      .q_np_ready_i(q_np_ready),
      .q_cpl_hdrs_free_i(q_cpl_hdrs_free),
      .q_cpl_words_free_i(q_cpl_words_free),
      .q_p_word_valid_o(q_p_word_valid),
      .q_p_word_o(q_p_word),
      .q_p_commit_o(q_p_commit),
      .q_p_hdr_o(q_p_hdr),
      .q_p_abort_o(q_p_abort),
      .q_np_commit_o(q_np_commit),
      .q_np_hdr_o(q_np_hdr),
      .q_np_ur_o(q_np_ur),
      .q_cpl_word_valid_o(q_cpl_word_valid),
      .q_cpl_word_o(q_cpl_word),
      .q_cpl_last_o(q_cpl_last),
      .q_cpl_commit_o(q_cpl_commit),
      .q_cpl_hdr_o(q_cpl_hdr),
      .q_cpl_len_o(q_cpl_len),
      .q_cpl_abort_o(q_cpl_abort),
      .msg_valid_o(msg_valid_o),
      .msg_hdr_o(msg_hdr_o),
      .err_valid_o(filter_err_valid_o),
      .err_o(filter_err_o)
  );

  // received LTR messages for the power manager
  msg_dw1_t msg_dw1;

  assign msg_dw1 = msg_dw1_t'(msg_hdr_o[1]);
  assign ltr_valid_o = msg_valid_o && msg_dw1.code == MSG_LTR;

  // posted commits, watched by the power manager for PME_TO_Ack
  assign rx_p_commit_o = q_p_commit;
  assign rx_p_hdr_o = q_p_hdr;

  // inbound queues, read on the host side
  onx_ord_ib_queue u_ib_queue (
      .link_clk_i(link_clk_ib_queue_i),
      .link_rst_ni(link_rst_ni),
      .test_mode_i(test_mode_i),
      .l_restart_o(ib_restart_link),
      .l_p_ready_o(q_p_ready),
      .l_np_ready_o(q_np_ready),
      .l_cpl_hdrs_free_o(q_cpl_hdrs_free),
      .l_cpl_words_free_o(q_cpl_words_free),
      .l_p_word_valid_i(q_p_word_valid),
      .l_p_word_i(q_p_word),
      .l_p_commit_i(q_p_commit),
      .l_p_hdr_i(q_p_hdr),
      .l_p_abort_i(q_p_abort),
      .l_np_commit_i(q_np_commit),
      .l_np_hdr_i(q_np_hdr),
      .l_np_ur_i(q_np_ur),
      .l_cpl_word_valid_i(q_cpl_word_valid),
      .l_cpl_word_i(q_cpl_word),
      .l_cpl_last_i(q_cpl_last),
      .l_cpl_commit_i(q_cpl_commit),
      .l_cpl_hdr_i(q_cpl_hdr),
      .l_cpl_len_i(q_cpl_len),
      .l_cpl_abort_i(q_cpl_abort),
      .ret_p_hdr_o(ret_p_hdr),
      .ret_p_data_o(ret_p_data),
      .ret_np_hdr_o(ret_np_hdr),
      .l_contain_i(contain_i),
      .l_dl_up_i(dl_state != DL_INACTIVE),
      .aclk_i(aclk_port_i),
      .aresetn_i(aresetn_i),
      .h_restart_o(h_restart_o),
      .h_contain_i(h_contain_i),
      .h_discard_o(h_discard_o),
      .ib_p_valid_o(ib_p_valid_o),
      .ib_p_ready_i(ib_p_ready_i),
      .ib_p_hdr_o(ib_p_hdr_o),
      .ib_p_beat_o(ib_p_beat_o),
      .ib_p_abort_o(ib_p_abort_o),
      .ib_p_retire_i(ib_p_retire_i),
      .ib_np_valid_o(ib_np_valid_o),
      .ib_np_ready_i(ib_np_ready_i),
      .ib_np_hdr_o(ib_np_hdr_o),
      .ib_np_ur_o(ib_np_ur_o),
      .ib_np_clear_o(ib_np_clear_o),
      .ib_np_seen_o(ib_np_seen_o),
      .h_cpl_valid_o(h_cpl_valid_o),
      .h_cpl_ready_i(h_cpl_ready_i),
      .h_cpl_o(h_cpl_o),
      .h_cpl_data_valid_o(h_cpl_data_valid_o),
      .h_cpl_data_ready_i(h_cpl_data_ready_i),
      .h_cpl_data_o(h_cpl_data_o),
      .h_cpl_clear_inc_o(h_cpl_clear_inc_o),
      .h_idle_o(ib_idle_o)
  );

  // link status into the host domain
  port_status_t status;
  link_state_e link_state;
  logic [STATUS_W-1:0] status_host;
  logic status_update_unused;

  assign link_state = link_state_e'(phy_link_state_i);

  always_comb begin
    status = '0;
    status.link_up = phy_link_up_i;
    status.dl_active = dl_state == DL_ACTIVE;
    status.link_state = link_state;
    status.speed = phy_link_speed_i;
    status.width = phy_link_width_i;
    status.l1_substate = pm_substate_i;
    status.in_l1 = link_state == LINK_L1 || pm_in_l1_i;
    status.in_l0s = link_state == LINK_L0S || pm_in_l0s_i;
    status.outbound_idle = dll_tx_idle && !tx_pending_o;
    status.link_training = link_state inside {LINK_POLLING, LINK_CONFIG, LINK_RECOVERY};
  end

  onx_cfg_sync #(
      .WIDTH(STATUS_W),
      .RESET_VALUE('0)
  ) u_status_sync (
      .src_clk_i(link_clk_i),
      .src_rst_ni(link_rst_ni),
      .test_mode_i(test_mode_i),
      .src_data_i(status),
      .dst_clk_i(aclk_i),
      .dst_rst_ni(aresetn_i),
      .dst_data_o(status_host),
      .dst_update_o(status_update_unused)
  );

  assign host_status_o = port_status_t'(status_host);

  // The discard is a decode, so it crosses from a flop of the free-running clock. The part of it
  // that outlasts the flush holds completions on the host side. A read taken once the data link is
  // active crosses the inbound queue, the same synchronizer depth, before its completion can be
  // built, so the hold is seen on the host side before any completion of such a read.
  logic discard_q, cpl_hold_q;

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      discard_q  <= 1'b1;
      cpl_hold_q <= 1'b0;
    end else begin
      discard_q  <= discard;
      cpl_hold_q <= discard && !ob_flush;
    end
  end

  onx_sync u_ob_discard_sync (
      .clk_i(aclk_i),
      .rst_ni(aresetn_i),
      .d_i(discard_q),
      .q_o(host_discard_o)
  );

  onx_sync u_cpl_hold_sync (
      .clk_i(aclk_i),
      .rst_ni(aresetn_i),
      .d_i(cpl_hold_q),
      .q_o(host_cpl_hold_o)
  );

  // link control
  logic retrain_toggle_q;
  logic retrain_req_q;

  always_ff @(posedge link_clk_misc_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      retrain_toggle_q <= 1'b0;
      retrain_req_q <= 1'b0;
    end else begin
      retrain_toggle_q <= link_cfg_i.retrain;
      if (phy_retrain_ack_i) begin
        retrain_req_q <= 1'b0;
      end else if (link_cfg_i.retrain != retrain_toggle_q) begin
        retrain_req_q <= 1'b1;
      end
    end
  end

  assign phy_retrain_o = dll_retrain || retrain_req_q;
  assign phy_link_disable_o = contain_i || down_wait_q || !link_cfg_i.link_enable ||
                              link_cfg_i.link_disable;

  // inputs without a use
  logic unused_inputs;

  assign unused_inputs = ^{link_cfg_i, msg_dw1};

  `ONX_ASSERT(disabled_while_contained_a, link_clk_i, link_rst_ni, contain_i |-> phy_link_disable_o)
  `ONX_ASSERT(discard_while_down_a, link_clk_i, link_rst_ni, dl_state != DL_ACTIVE |-> discard)
  `ONX_ASSERT(disabled_until_down_a, link_clk_i, link_rst_ni,
              down_wait_q |-> phy_link_disable_o && dll_flush)
  `ONX_ASSERT(released_only_down_a, link_clk_i, link_rst_ni,
              $fell(down_wait_q) |-> !$past(phy_link_up_i))

endmodule
