`include "onx_assert.svh"

module onx_port
  import onx_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 256,
    parameter int unsigned REPLAY_BYTES = 8192
) (
    input logic aclk_i,
    input logic aresetn_i,
    input logic link_clk_i,
    input logic link_rst_ni,
    input logic aon_clk_i,
    input logic aon_rst_ni,
    input logic test_mode_i,
    input logic link_rst_seen_host_ni,
    input logic aon_rst_seen_host_ni,
    input logic host_rst_seen_link_ni,

    // configuration and register block, host domain
    input host_cfg_t host_cfg_i,
    input port_host_cfg_t port_host_cfg_i,
    input port_link_cfg_t port_link_cfg_i,
    input port_aon_cfg_t port_aon_cfg_i,
    input logic wake_enable_i,
    input logic pme_l23_enable_i,
    input logic [7:0] pme_to_limit_i,
    input logic [CONTAIN_REASONS-1:0] contain_clear_i,
    input logic contain_trigger_i,
    input logic contain_nonfatal_en_i,
    input logic contain_fatal_msg_en_i,
    input logic retrain_i,
    input logic pme_turn_off_i,
    input logic l12_residency_clear_i,
    output logic [CONTAIN_REASONS-1:0] contain_status_o,
    output logic contained_o,
    output logic ib_discard_o,
    output logic port_ready_o,
    output logic refuse_o,
    output port_status_t port_status_o,
    output port_event_t port_event_o,
    output logic pme_to_expired_o,
    output logic [31:0] l12_residency_o,
    output logic port_clock_en_o,

    // outbound posted queue, host side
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

    // completions: requests without data to the builder, built completions back
    output logic ur_req_valid_o,
    input logic ur_req_ready_i,
    output ib_rd_t ur_req_o,
    input logic ob_cpl_hdr_valid_i,
    output logic ob_cpl_hdr_ready_o,
    input tlp_desc_t ob_cpl_hdr_i,
    input logic ob_cpl_data_valid_i,
    output logic ob_cpl_data_ready_o,
    input host_beat_t ob_cpl_data_i,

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
    input logic pm_pme_i,
    input logic [15:0] pm_pme_requester_id_i,
    input logic pme_to_ack_i,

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
    input logic phy_retrain_ack_i,
    output logic [1:0] phy_pm_req_o,
    input logic phy_pm_ack_i,

    // always-on pins
    input  logic clkreq_n_i,
    output logic clkreq_n_oe_o,
    output logic perst_n_o,
    input  logic wake_n_i,
    output logic wake_o
);

  // clock gates: onx_pm closes every link-clock unit but its own shell in L1, the tracker clock
  // while the tracker is idle, and the port host clock while the port is idle with its link in L1
  onx_pm_pkg::link_gate_t link_gate;
  onx_pm_pkg::host_gate_t host_gate;
  logic aclk_tag;
  logic aclk_port;
  logic link_clk_dll_tx;
  logic link_clk_dll_rx;
  logic link_clk_fc;
  logic link_clk_ob_arb;
  logic link_clk_rx_filter;
  logic link_clk_ob_queue;
  logic link_clk_ib_queue;
  logic link_clk_misc;

  onx_clk_gate u_gate_host_tag (
      .clk_i(aclk_i),
      .en_i(host_gate.tag),
      .test_en_i(test_mode_i),
      .clk_o(aclk_tag)
  );

  onx_clk_gate u_gate_host_port (
      .clk_i(aclk_i),
      .en_i(host_gate.port),
      .test_en_i(test_mode_i),
      .clk_o(aclk_port)
  );

  onx_clk_gate u_gate_link_dll_tx (
      .clk_i(link_clk_i),
      .en_i(link_gate.dll_tx),
      .test_en_i(test_mode_i),
      .clk_o(link_clk_dll_tx)
  );

  onx_clk_gate u_gate_link_dll_rx (
      .clk_i(link_clk_i),
      .en_i(link_gate.dll_rx),
      .test_en_i(test_mode_i),
      .clk_o(link_clk_dll_rx)
  );

  onx_clk_gate u_gate_link_fc (
      .clk_i(link_clk_i),
      .en_i(link_gate.fc),
      .test_en_i(test_mode_i),
      .clk_o(link_clk_fc)
  );

  onx_clk_gate u_gate_link_ob_arb (
      .clk_i(link_clk_i),
      .en_i(link_gate.ob_arb),
      .test_en_i(test_mode_i),
      .clk_o(link_clk_ob_arb)
  );

  onx_clk_gate u_gate_link_rx_filter (
      .clk_i(link_clk_i),
      .en_i(link_gate.rx_filter),
      .test_en_i(test_mode_i),
      .clk_o(link_clk_rx_filter)
  );

  onx_clk_gate u_gate_link_ob_queue (
      .clk_i(link_clk_i),
      .en_i(link_gate.ob_queue),
      .test_en_i(test_mode_i),
      .clk_o(link_clk_ob_queue)
  );

  onx_clk_gate u_gate_link_ib_queue (
      .clk_i(link_clk_i),
      .en_i(link_gate.ib_queue),
      .test_en_i(test_mode_i),
      .clk_o(link_clk_ib_queue)
  );

  onx_clk_gate u_gate_link_misc (
      .clk_i(link_clk_i),
      .en_i(link_gate.misc),
      .test_en_i(test_mode_i),
      .clk_o(link_clk_misc)
  );

  assign port_clock_en_o = host_gate.port;

  // between the halves and the shared units
  port_link_cfg_t link_cfg;
  port_status_t status_host;
  logic ob_discard_host;
  logic cpl_hold_host;
  logic pm_host_active;
  logic tag_idle;
  logic pm_tag_wake;
  logic port_idle;
  logic port_wake;
  logic ib_idle;
  logic pm_port_idle;
  logic pm_port_wake;
  logic tag_err_valid;
  err_record_t tag_err;
  logic dispatch_err_valid;
  err_record_t dispatch_err;
  logic contain_link;
  logic contain_busy;
  dl_state_e dl_state;
  logic tx_pending;
  logic tl_tx_busy;
  logic tx_acked;
  logic tx_empty;
  logic ack_owed;
  logic update_owed;
  logic pm_rx_dllp_valid;
  dllp_t pm_rx_dllp;
  logic pm_ltr_valid;
  logic pm_rx_p_commit;
  tlp_hdr_t pm_rx_p_hdr;
  logic msg_valid;
  tlp_hdr_t msg_hdr;
  logic filter_err_valid;
  err_record_t filter_err;
  logic fc_err_valid;
  err_record_t fc_err;
  logic ev_dll_protocol;
  logic ev_bad_tlp;
  logic ev_bad_dllp;
  logic ev_replay_timeout;
  logic ev_replay_rollover;
  logic stall;

  // power management requests
  logic pm_tx_block;
  logic pm_dll_block;
  logic pm_ack_drop;
  logic pm_fc_flush;
  logic pm_tx_req_valid;
  logic pm_tx_req_ready;
  dllp_t pm_tx_req;
  logic pm_nak_req;
  logic pm_turn_off_req;
  logic pm_turn_off_mark;
  logic pm_turn_off_sent;
  logic pm_msg_start;
  msg_code_e pm_msg_code;
  logic pm_msg_done;
  logic pm_in_l0s;
  logic pm_in_l1;
  l1_substate_e pm_substate;
  logic pm_link_event;

  // outbound queue from the host half to the link half
  logic ob_restart_link;
  logic [6:0] ob_p_count_link;
  logic burst_valid;
  logic burst_ready;
  ob_burst_t burst;
  logic [6:0] burst_np_stamp;
  logic [6:0] burst_cpl_stamp;
  logic strb_valid;
  logic strb_ready;
  logic [HOST_STRB_W-1:0] strb;
  logic strb_last;
  logic data_valid;
  logic data_ready;
  logic [HOST_DATA_W-1:0] data;
  logic np_valid;
  logic np_ready;
  ob_np_t np;
  logic [6:0] np_stamp;
  logic cpl_valid;
  logic cpl_ready;
  tlp_desc_t cpl;
  logic [6:0] cpl_stamp;
  logic cpl_data_valid;
  logic cpl_data_ready;
  logic [HOST_DATA_W-1:0] cpl_data;

  // inbound queue from the link half to the host half
  logic ib_restart_host;
  logic ib_discard_host;

  assign ib_discard_o = ib_discard_host;
  logic ib_p_valid;
  logic ib_p_ready;
  tlp_hdr_t ib_p_hdr;
  host_beat_t ib_p_beat;
  logic ib_p_abort;
  logic ib_p_retire;
  logic ib_np_valid;
  logic ib_np_ready;
  tlp_hdr_t ib_np_hdr;
  logic ib_np_ur;
  logic ib_np_clear;
  logic ib_np_seen;
  logic h_cpl_valid;
  logic h_cpl_ready;
  onx_ord_pkg::ib_cpl_t h_cpl;
  logic h_cpl_data_valid;
  logic h_cpl_data_ready;
  logic [HOST_DATA_W-1:0] h_cpl_data;
  logic [3:0] h_cpl_clear_inc;

  // host half
  onx_port_host #(
      .NUM_TAGS(NUM_TAGS)
  ) u_host (
      .aclk_i(aclk_i),
      .aresetn_i(aresetn_i),
      .tag_clk_i(aclk_tag),
      .port_clk_i(aclk_port),
      .link_clk_i(link_clk_ob_queue),
      .link_clk_misc_i(link_clk_misc),
      .link_rst_ni(link_rst_ni),
      .test_mode_i(test_mode_i),
      .host_cfg_i(host_cfg_i),
      .port_host_cfg_i(port_host_cfg_i),
      .port_link_cfg_i(port_link_cfg_i),
      .link_cfg_o(link_cfg),
      .contained_i(contained_o),
      .contain_busy_i(contain_busy),
      .retrain_i(retrain_i),
      .link_status_i(status_host),
      .ob_discard_i(ob_discard_host),
      .port_ready_o(port_ready_o),
      .refuse_o(refuse_o),
      .port_status_o(port_status_o),
      .ob_p_data_valid_i(ob_p_data_valid_i),
      .ob_p_data_ready_o(ob_p_data_ready_o),
      .ob_p_data_i(ob_p_data_i),
      .ob_p_hdr_valid_i(ob_p_hdr_valid_i),
      .ob_p_hdr_ready_o(ob_p_hdr_ready_o),
      .ob_p_hdr_i(ob_p_hdr_i),
      .ob_p_words_free_o(ob_p_words_free_o),
      .ob_p_hdrs_free_o(ob_p_hdrs_free_o),
      .ob_restart_o(ob_restart_o),
      .tag_req_valid_i(tag_req_valid_i),
      .tag_req_ready_o(tag_req_ready_o),
      .tag_req_i(tag_req_i),
      .tag_r_valid_o(tag_r_valid_o),
      .tag_r_ready_i(tag_r_ready_i),
      .tag_r_o(tag_r_o),
      .tag_b_valid_o(tag_b_valid_o),
      .tag_b_ready_i(tag_b_ready_i),
      .tag_b_o(tag_b_o),
      .ob_cpl_hdr_valid_i(ob_cpl_hdr_valid_i),
      .ob_cpl_hdr_ready_o(ob_cpl_hdr_ready_o),
      .ob_cpl_hdr_i(ob_cpl_hdr_i),
      .ob_cpl_data_valid_i(ob_cpl_data_valid_i),
      .ob_cpl_data_ready_o(ob_cpl_data_ready_o),
      .ob_cpl_data_i(ob_cpl_data_i),
      .cpl_hold_i(cpl_hold_host),
      .l_restart_o(ob_restart_link),
      .l_p_count_o(ob_p_count_link),
      .l_burst_valid_o(burst_valid),
      .l_burst_ready_i(burst_ready),
      .l_burst_o(burst),
      .l_burst_np_stamp_o(burst_np_stamp),
      .l_burst_cpl_stamp_o(burst_cpl_stamp),
      .l_strb_valid_o(strb_valid),
      .l_strb_ready_i(strb_ready),
      .l_strb_o(strb),
      .l_strb_last_o(strb_last),
      .l_data_valid_o(data_valid),
      .l_data_ready_i(data_ready),
      .l_data_o(data),
      .l_np_valid_o(np_valid),
      .l_np_ready_i(np_ready),
      .l_np_o(np),
      .l_np_stamp_o(np_stamp),
      .l_cpl_valid_o(cpl_valid),
      .l_cpl_ready_i(cpl_ready),
      .l_cpl_o(cpl),
      .l_cpl_stamp_o(cpl_stamp),
      .l_cpl_data_valid_o(cpl_data_valid),
      .l_cpl_data_ready_i(cpl_data_ready),
      .l_cpl_data_o(cpl_data),
      .h_restart_i(ib_restart_host),
      .ib_discard_i(ib_discard_host),
      .ib_p_valid_i(ib_p_valid),
      .ib_p_ready_o(ib_p_ready),
      .ib_p_hdr_i(ib_p_hdr),
      .ib_p_beat_i(ib_p_beat),
      .ib_p_abort_i(ib_p_abort),
      .ib_p_retire_o(ib_p_retire),
      .ib_np_valid_i(ib_np_valid),
      .ib_np_ready_o(ib_np_ready),
      .ib_np_hdr_i(ib_np_hdr),
      .ib_np_ur_i(ib_np_ur),
      .ib_np_clear_i(ib_np_clear),
      .ib_np_seen_i(ib_np_seen),
      .h_cpl_valid_i(h_cpl_valid),
      .h_cpl_ready_o(h_cpl_ready),
      .h_cpl_i(h_cpl),
      .h_cpl_data_valid_i(h_cpl_data_valid),
      .h_cpl_data_ready_o(h_cpl_data_ready),
      .h_cpl_data_i(h_cpl_data),
      .h_cpl_clear_inc_i(h_cpl_clear_inc),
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
      .intx_clear_o(intx_clear_o),
      .pme_valid_o(pme_valid_o),
      .pme_requester_id_o(pme_requester_id_o),
      .pme_to_ack_o(pme_to_ack_o),
      .host_active_o(pm_host_active),
      .tag_idle_o(tag_idle),
      .tag_wake_o(pm_tag_wake),
      .port_idle_o(port_idle),
      .port_wake_o(port_wake),
      .tag_err_valid_o(tag_err_valid),
      .tag_err_o(tag_err),
      .dispatch_err_valid_o(dispatch_err_valid),
      .dispatch_err_o(dispatch_err)
  );

  // link half
  onx_port_link #(
      .REPLAY_BYTES(REPLAY_BYTES)
  ) u_link (
      .link_clk_i(link_clk_i),
      .link_rst_ni(link_rst_ni),
      .link_clk_dll_tx_i(link_clk_dll_tx),
      .link_clk_dll_rx_i(link_clk_dll_rx),
      .link_clk_fc_i(link_clk_fc),
      .link_clk_ob_arb_i(link_clk_ob_arb),
      .link_clk_rx_filter_i(link_clk_rx_filter),
      .link_clk_ib_queue_i(link_clk_ib_queue),
      .link_clk_misc_i(link_clk_misc),
      .aclk_i(aclk_i),
      .aclk_port_i(aclk_port),
      .aresetn_i(aresetn_i),
      .test_mode_i(test_mode_i),
      .link_cfg_i(link_cfg),
      .contain_i(contain_link),
      .l_restart_i(ob_restart_link),
      .l_p_count_i(ob_p_count_link),
      .l_burst_valid_i(burst_valid),
      .l_burst_ready_o(burst_ready),
      .l_burst_i(burst),
      .l_burst_np_stamp_i(burst_np_stamp),
      .l_burst_cpl_stamp_i(burst_cpl_stamp),
      .l_strb_valid_i(strb_valid),
      .l_strb_ready_o(strb_ready),
      .l_strb_i(strb),
      .l_strb_last_i(strb_last),
      .l_data_valid_i(data_valid),
      .l_data_ready_o(data_ready),
      .l_data_i(data),
      .l_np_valid_i(np_valid),
      .l_np_ready_o(np_ready),
      .l_np_i(np),
      .l_np_stamp_i(np_stamp),
      .l_cpl_valid_i(cpl_valid),
      .l_cpl_ready_o(cpl_ready),
      .l_cpl_i(cpl),
      .l_cpl_stamp_i(cpl_stamp),
      .l_cpl_data_valid_i(cpl_data_valid),
      .l_cpl_data_ready_o(cpl_data_ready),
      .l_cpl_data_i(cpl_data),
      .h_restart_o(ib_restart_host),
      .h_contain_i(contain_busy),
      .h_discard_o(ib_discard_host),
      .ib_p_valid_o(ib_p_valid),
      .ib_p_ready_i(ib_p_ready),
      .ib_p_hdr_o(ib_p_hdr),
      .ib_p_beat_o(ib_p_beat),
      .ib_p_abort_o(ib_p_abort),
      .ib_p_retire_i(ib_p_retire),
      .ib_np_valid_o(ib_np_valid),
      .ib_np_ready_i(ib_np_ready),
      .ib_np_hdr_o(ib_np_hdr),
      .ib_np_ur_o(ib_np_ur),
      .ib_np_clear_o(ib_np_clear),
      .ib_np_seen_o(ib_np_seen),
      .h_cpl_valid_o(h_cpl_valid),
      .h_cpl_ready_i(h_cpl_ready),
      .h_cpl_o(h_cpl),
      .h_cpl_data_valid_o(h_cpl_data_valid),
      .h_cpl_data_ready_i(h_cpl_data_ready),
      .h_cpl_data_o(h_cpl_data),
      .h_cpl_clear_inc_o(h_cpl_clear_inc),
      .ib_idle_o(ib_idle),
      .host_status_o(status_host),
      .host_discard_o(ob_discard_host),
      .host_cpl_hold_o(cpl_hold_host),
      .pm_tx_block_i(pm_tx_block),
      .pm_dll_block_i(pm_dll_block),
      .pm_ack_drop_i(pm_ack_drop),
      .pm_fc_flush_i(pm_fc_flush),
      .pm_tx_req_valid_i(pm_tx_req_valid),
      .pm_tx_req_ready_o(pm_tx_req_ready),
      .pm_tx_req_i(pm_tx_req),
      .pm_nak_req_i(pm_nak_req),
      .pm_turn_off_req_i(pm_turn_off_req),
      .pm_turn_off_mark_i(pm_turn_off_mark),
      .pm_msg_start_o(pm_msg_start),
      .pm_msg_code_o(pm_msg_code),
      .pm_msg_done_o(pm_msg_done),
      .pm_in_l0s_i(pm_in_l0s),
      .pm_in_l1_i(pm_in_l1),
      .pm_substate_i(pm_substate),
      .pm_rx_dllp_valid_o(pm_rx_dllp_valid),
      .pm_rx_dllp_o(pm_rx_dllp),
      .ltr_valid_o(pm_ltr_valid),
      .rx_p_commit_o(pm_rx_p_commit),
      .rx_p_hdr_o(pm_rx_p_hdr),
      .dl_state_o(dl_state),
      .tx_pending_o(tx_pending),
      .tl_tx_busy_o(tl_tx_busy),
      .tx_acked_o(tx_acked),
      .tx_empty_o(tx_empty),
      .ack_owed_o(ack_owed),
      .update_owed_o(update_owed),
      .filter_err_valid_o(filter_err_valid),
      .filter_err_o(filter_err),
      .fc_err_valid_o(fc_err_valid),
      .fc_err_o(fc_err),
      .dll_protocol_o(ev_dll_protocol),
      .bad_tlp_o(ev_bad_tlp),
      .bad_dllp_o(ev_bad_dllp),
      .replay_timeout_o(ev_replay_timeout),
      .replay_rollover_o(ev_replay_rollover),
      .stall_o(stall),
      .msg_valid_o(msg_valid),
      .msg_hdr_o(msg_hdr),
      .phy_tx_valid_o(phy_tx_valid_o),
      .phy_tx_ready_i(phy_tx_ready_i),
      .phy_tx_data_o(phy_tx_data_o),
      .phy_tx_sop_o(phy_tx_sop_o),
      .phy_tx_eop_o(phy_tx_eop_o),
      .phy_tx_dllp_o(phy_tx_dllp_o),
      .phy_tx_last_dws_o(phy_tx_last_dws_o),
      .phy_tx_nullify_o(phy_tx_nullify_o),
      .phy_rx_valid_i(phy_rx_valid_i),
      .phy_rx_data_i(phy_rx_data_i),
      .phy_rx_sop_i(phy_rx_sop_i),
      .phy_rx_eop_i(phy_rx_eop_i),
      .phy_rx_dllp_i(phy_rx_dllp_i),
      .phy_rx_last_dws_i(phy_rx_last_dws_i),
      .phy_rx_error_i(phy_rx_error_i),
      .phy_rx_nullify_i(phy_rx_nullify_i),
      .phy_link_up_i(phy_link_up_i),
      .phy_link_state_i(phy_link_state_i),
      .phy_link_speed_i(phy_link_speed_i),
      .phy_link_width_i(phy_link_width_i),
      .phy_link_disable_o(phy_link_disable_o),
      .phy_retrain_o(phy_retrain_o),
      .phy_retrain_ack_i(phy_retrain_ack_i)
  );

  // errors, events and containment
  onx_err u_err (
      .aclk_i(aclk_i),
      .aresetn_i(aresetn_i),
      .link_rst_seen_host_ni(link_rst_seen_host_ni),
      .aon_rst_seen_host_ni(aon_rst_seen_host_ni),
      .test_mode_i(test_mode_i),
      .sw_trigger_i(contain_trigger_i),
      .clear_i(contain_clear_i),
      .nonfatal_enable_i(contain_nonfatal_en_i),
      .fatal_msg_enable_i(contain_fatal_msg_en_i),
      .err_fatal_i(port_link_cfg_i.err_fatal),
      .tag_err_valid_i(tag_err_valid),
      .tag_err_i(tag_err),
      .note_err_valid_i(dispatch_err_valid),
      .note_err_i(dispatch_err),
      .pm_pme_i(pm_pme_i),
      .pme_requester_id_i(pm_pme_requester_id_i),
      .pme_to_ack_i(pme_to_ack_i),
      .link_pm_event_i(pm_link_event),
      .contain_status_o(contain_status_o),
      .contained_o(contained_o),
      .contain_busy_o(contain_busy),
      .event_o(port_event_o),
      .link_clk_i(link_clk_i),
      .link_gclk_i(link_clk_misc),
      .link_rst_ni(link_rst_ni),
      .host_rst_seen_link_ni(host_rst_seen_link_ni),
      .contain_link_o(contain_link),
      .link_err_fatal_i(link_cfg.err_fatal),
      .filter_err_valid_i(filter_err_valid),
      .filter_err_i(filter_err),
      .fc_err_valid_i(fc_err_valid),
      .fc_err_i(fc_err),
      .dll_protocol_i(ev_dll_protocol),
      .dl_active_i(dl_state == DL_ACTIVE),
      .link_enabled_i(link_cfg.link_enable && !link_cfg.link_disable),
      .phy_link_up_i(phy_link_up_i),
      .stall_i(stall),
      .bad_tlp_i(ev_bad_tlp),
      .bad_dllp_i(ev_bad_dllp),
      .replay_timeout_i(ev_replay_timeout),
      .replay_rollover_i(ev_replay_rollover),
      .msg_valid_i(msg_valid),
      .msg_hdr_i(msg_hdr),
      .retrain_ack_i(phy_retrain_ack_i),
      .turn_off_sent_i(pm_turn_off_sent)
  );

  // link power management. A link reset opens the port clock at once, so the host side of every
  // crossing sees its peer go down.
  assign pm_port_idle = port_idle && ib_idle;
  assign pm_port_wake = port_wake || !link_rst_seen_host_ni;

  onx_pm u_pm (
      .aclk_i(aclk_i),
      .aresetn_i(aresetn_i),
      .link_clk_i(link_clk_i),
      .link_rst_ni(link_rst_ni),
      .aon_clk_i(aon_clk_i),
      .aon_rst_ni(aon_rst_ni),
      .test_mode_i(test_mode_i),
      .aon_cfg_i(port_aon_cfg_i),
      .wake_enable_i(wake_enable_i),
      .pme_l23_enable_i(pme_l23_enable_i),
      .pme_turn_off_i(pme_turn_off_i),
      .pme_to_limit_i(pme_to_limit_i),
      .pme_to_expired_o(pme_to_expired_o),
      .l12_residency_clear_i(l12_residency_clear_i),
      .host_active_i(pm_host_active),
      .tag_idle_i(tag_idle),
      .tag_wake_i(pm_tag_wake),
      .port_idle_i(pm_port_idle),
      .port_wake_i(pm_port_wake),
      .l12_residency_o(l12_residency_o),
      .link_pm_event_o(pm_link_event),
      .host_gate_o(host_gate),
      .aspm_l0s_i(link_cfg.aspm_l0s),
      .aspm_l1_i(link_cfg.aspm_l1),
      .l0s_idle_i(link_cfg.l0s_idle),
      .l1_idle_i(link_cfg.l1_idle),
      .dl_state_i(dl_state),
      .contain_i(contain_link),
      .phy_link_up_i(phy_link_up_i),
      .phy_pm_ack_i(phy_pm_ack_i),
      .phy_tx_ready_i(phy_tx_ready_i),
      .phy_rx_valid_i(phy_rx_valid_i),
      .tx_pending_i(tx_pending),
      .tl_tx_busy_i(tl_tx_busy),
      .tx_acked_i(tx_acked),
      .tx_empty_i(tx_empty),
      .ack_owed_i(ack_owed),
      .update_owed_i(update_owed),
      .sw_exit_i(phy_retrain_o),
      .pm_rx_dllp_valid_i(pm_rx_dllp_valid),
      .pm_rx_dllp_i(pm_rx_dllp),
      .rx_p_commit_i(pm_rx_p_commit),
      .rx_p_hdr_i(pm_rx_p_hdr),
      .pm_tx_req_valid_o(pm_tx_req_valid),
      .pm_tx_req_ready_i(pm_tx_req_ready),
      .pm_tx_req_o(pm_tx_req),
      .ltr_valid_i(pm_ltr_valid),
      .ltr_value_i(msg_hdr[3]),
      .nak_req_o(pm_nak_req),
      .turn_off_req_o(pm_turn_off_req),
      .turn_off_mark_o(pm_turn_off_mark),
      .turn_off_sent_o(pm_turn_off_sent),
      .msg_start_i(pm_msg_start),
      .msg_code_i(pm_msg_code),
      .msg_done_i(pm_msg_done),
      .phy_pm_req_o(phy_pm_req_o),
      .tx_block_o(pm_tx_block),
      .dll_block_o(pm_dll_block),
      .pm_ack_drop_o(pm_ack_drop),
      .fc_flush_o(pm_fc_flush),
      .link_gate_o(link_gate),
      .in_l0s_o(pm_in_l0s),
      .in_l1_o(pm_in_l1),
      .l1_substate_o(pm_substate),
      .clkreq_n_i(clkreq_n_i),
      .clkreq_n_oe_o(clkreq_n_oe_o),
      .perst_n_o(perst_n_o),
      .wake_n_i(wake_n_i),
      .wake_o(wake_o)
  );

  `ONX_ASSERT(tag_clock_open_a, aclk_i, aresetn_i, !tag_idle || pm_tag_wake |-> host_gate.tag)
  `ONX_ASSERT(port_clock_open_a, aclk_i, aresetn_i,
              !pm_port_idle || pm_port_wake |-> host_gate.port)
  `ONX_ASSERT(port_clock_pulses_a, aclk_i, aresetn_i,
              wr_done_i || wr_err_i || msi_done_i || msi_err_i |-> host_gate.port)
  `ONX_ASSERT(port_clock_outputs_a, aclk_i, aresetn_i,
              wr_req_valid_o || wr_data_valid_o || rd_req_valid_o || ur_req_valid_o || msi_valid_o ||
              intx_valid_o || pme_valid_o || pme_to_ack_o || dispatch_err_valid |-> host_gate.port)
  `ONX_ASSERT(port_clock_link_awake_a, aclk_i, aresetn_i, link_gate != '0 |-> ##2 host_gate.port)

endmodule
