// flat-port harness around onx_pm and onx_pm_msg for cocotb
module tb_pm
  import onx_pkg::*;
  import onx_pm_pkg::*;
(
    input  logic                   aclk,
    input  logic                   link_clk,
    input  logic                   aon_clk,
    input  logic                   aresetn,
    input  logic                   link_rst_n,
    input  logic                   aon_rst_n,
    // host domain
    input  logic                   perst_release,
    input  logic                   l1ss_enable,
    input  logic                   l11_enable,
    input  logic                   l12_enable,
    input  logic                   aspm_l11_enable,
    input  logic                   aspm_l12_enable,
    input  logic [            9:0] ltr_threshold_value,
    input  logic [            2:0] ltr_threshold_scale,
    input  logic [            7:0] t_power_on,
    input  logic [            7:0] t_common_mode,
    input  logic                   wake_enable,
    input  logic                   pme_l23_enable,
    input  logic                   pme_turn_off,
    input  logic [            7:0] pme_to_limit,
    output logic                   pme_to_expired,
    input  logic                   l12_residency_clear,
    input  logic                   host_active,
    input  logic                   tag_idle,
    input  logic                   tag_wake,
    input  logic                   port_idle,
    input  logic                   port_wake,
    output logic [           31:0] l12_residency,
    output logic                   link_pm_event,
    output logic                   tag_gate,
    output logic                   port_gate,
    input  logic [            1:0] shared_port_open,
    input  logic                   shared_idle,
    output logic                   shared_gate,
    // link domain
    input  logic                   aspm_l0s,
    input  logic                   aspm_l1,
    input  logic [           15:0] l0s_idle,
    input  logic [           15:0] l1_idle,
    input  logic [           15:0] root_port_id,
    input  logic                   dl_active,
    input  logic                   contain,
    input  logic                   phy_link_up,
    input  logic                   phy_pm_ack,
    input  logic                   phy_tx_ready,
    input  logic                   phy_rx_valid,
    input  logic                   tx_pending,
    input  logic                   tx_acked,
    input  logic                   tx_empty,
    input  logic                   ack_owed,
    input  logic                   update_owed,
    input  logic                   sw_exit,
    input  logic                   pm_rx_dllp_valid,
    input  logic [           31:0] pm_rx_dllp,
    input  logic                   rx_p_commit,
    input  logic [          127:0] rx_p_hdr,
    output logic                   pm_tx_req_valid,
    input  logic                   pm_tx_req_ready,
    output logic [           31:0] pm_tx_req,
    input  logic                   ltr_valid,
    input  logic [           31:0] ltr_value,
    input  logic [            7:0] p_hdr_avail,
    input  logic [            6:0] p_count,
    input  logic [            6:0] p_retired,
    input  logic                   p_retire,
    input  logic                   restart,
    output logic                   p_hold,
    input  logic                   tl_tx_ready,
    output logic                   tl_tx_valid,
    output logic [LINK_DATA_W-1:0] tl_tx_data,
    output logic                   tl_tx_sop,
    output logic                   tl_tx_eop,
    output logic [            2:0] tl_tx_last_dws,
    output logic [        LEN_W:0] tl_tx_dws,
    output logic                   commit_valid,
    output logic [            1:0] commit_cls,
    output logic [            1:0] phy_pm_req,
    output logic                   tx_block,
    output logic                   dll_block,
    output logic                   pm_ack_drop,
    output logic                   fc_flush,
    output logic [            7:0] link_gate,
    output logic                   in_l0s,
    output logic                   in_l1,
    output logic [            1:0] l1_substate,
    // pins
    input  logic                   clkreq_n,
    output logic                   clkreq_n_oe,
    output logic                   perst_n,
    input  logic                   wake_n,
    output logic                   wake
);

  // clocks stay low until the testbench sets clocks_on, so no edge is seen on random initial
  // values before the resets are driven
  bit   clocks_on = 1'b0;
  logic aclk_run;
  logic link_clk_run;
  logic aon_clk_run;

  assign aclk_run = aclk & clocks_on;
  assign link_clk_run = link_clk & clocks_on;
  assign aon_clk_run = aon_clk & clocks_on;

  port_aon_cfg_t aon_cfg;
  host_gate_t host_gate;
  link_gate_t link_gate_s;
  pm_req_e pm_req;
  l1_substate_e substate;
  logic nak_req;
  logic turn_off_req;
  logic turn_off_mark;
  logic turn_off_sent_unused;
  logic msg_start;
  msg_code_e msg_code;
  logic msg_done;
  logic arb_block_unused;
  logic arb_ready_unused;
  link_beat_t beat;
  logic abort_unused;
  credit_class_e cls;
  logic [FC_DATA_W-1:0] commit_data_unused;

  assign aon_cfg = '{
          perst_release: perst_release,
          l1ss_enable: l1ss_enable,
          l11_enable: l11_enable,
          l12_enable: l12_enable,
          aspm_l11_enable: aspm_l11_enable,
          aspm_l12_enable: aspm_l12_enable,
          ltr_threshold_value: ltr_threshold_value,
          ltr_threshold_scale: ltr_threshold_scale,
          t_power_on: t_power_on,
          t_common_mode: t_common_mode
      };

  onx_pm #(
      .GUARD_CYCLES(2048)
  ) u_pm (
      .aclk_i               (aclk_run),
      .aresetn_i            (aresetn),
      .link_clk_i           (link_clk_run),
      .link_rst_ni          (link_rst_n),
      .aon_clk_i            (aon_clk_run),
      .aon_rst_ni           (aon_rst_n),
      .test_mode_i          (1'b0),
      .aon_cfg_i            (aon_cfg),
      .wake_enable_i        (wake_enable),
      .pme_l23_enable_i     (pme_l23_enable),
      .pme_turn_off_i       (pme_turn_off),
      .pme_to_limit_i       (pme_to_limit),
      .pme_to_expired_o     (pme_to_expired),
      .l12_residency_clear_i(l12_residency_clear),
      .host_active_i        (host_active),
      .tag_idle_i           (tag_idle),
      .tag_wake_i           (tag_wake),
      .port_idle_i          (port_idle),
      .port_wake_i          (port_wake),
      .l12_residency_o      (l12_residency),
      .link_pm_event_o      (link_pm_event),
      .host_gate_o          (host_gate),
      .aspm_l0s_i           (aspm_l0s),
      .aspm_l1_i            (aspm_l1),
      .l0s_idle_i           (l0s_idle),
      .l1_idle_i            (l1_idle),
      .dl_state_i           (dl_active ? DL_ACTIVE : DL_INACTIVE),
      .contain_i            (contain),
      .phy_link_up_i        (phy_link_up),
      .phy_pm_ack_i         (phy_pm_ack),
      .phy_tx_ready_i       (phy_tx_ready),
      .phy_rx_valid_i       (phy_rx_valid),
      .tx_pending_i         (tx_pending),
      .tl_tx_busy_i         (1'b0),
      .tx_acked_i           (tx_acked),
      .tx_empty_i           (tx_empty),
      .ack_owed_i           (ack_owed),
      .update_owed_i        (update_owed),
      .sw_exit_i            (sw_exit),
      .pm_rx_dllp_valid_i   (pm_rx_dllp_valid),
      .pm_rx_dllp_i         (pm_rx_dllp),
      .rx_p_commit_i        (rx_p_commit),
      .rx_p_hdr_i           (rx_p_hdr),
      .pm_tx_req_valid_o    (pm_tx_req_valid),
      .pm_tx_req_ready_i    (pm_tx_req_ready),
      .pm_tx_req_o          (pm_tx_req),
      .ltr_valid_i          (ltr_valid),
      .ltr_value_i          (ltr_value),
      .nak_req_o            (nak_req),
      .turn_off_req_o       (turn_off_req),
      .turn_off_mark_o      (turn_off_mark),
      .turn_off_sent_o      (turn_off_sent_unused),
      .msg_start_i          (msg_start),
      .msg_code_i           (msg_code),
      .msg_done_i           (msg_done),
      .phy_pm_req_o         (pm_req),
      .tx_block_o           (tx_block),
      .dll_block_o          (dll_block),
      .pm_ack_drop_o        (pm_ack_drop),
      .fc_flush_o           (fc_flush),
      .link_gate_o          (link_gate_s),
      .in_l0s_o             (in_l0s),
      .in_l1_o              (in_l1),
      .l1_substate_o        (substate),
      .clkreq_n_i           (clkreq_n),
      .clkreq_n_oe_o        (clkreq_n_oe),
      .perst_n_o            (perst_n),
      .wake_n_i             (wake_n),
      .wake_o               (wake)
  );

  // The arbiter sends no tlp here, so the message injector is the only source of tlps. The
  // testbench models the arbiter's posted bursts through their published and retired counts.
  onx_pm_msg u_msg (
      .clk_i             (link_clk_run),
      .rst_ni            (link_rst_n),
      .root_port_id_i    (root_port_id),
      .dl_state_i        (dl_active ? DL_ACTIVE : DL_INACTIVE),
      .nak_req_i         (nak_req),
      .turn_off_req_i    (turn_off_req),
      .turn_off_mark_i   (turn_off_mark),
      .msg_start_o       (msg_start),
      .msg_code_o        (msg_code),
      .msg_done_o        (msg_done),
      .restart_i         (restart),
      .p_count_i         (p_count),
      .p_retired_i       (p_retired),
      .p_retire_i        (p_retire),
      .p_hold_o          (p_hold),
      .arb_block_o       (arb_block_unused),
      .arb_valid_i       (1'b0),
      .arb_ready_o       (arb_ready_unused),
      .arb_beat_i        ('0),
      .arb_dws_i         ('0),
      .arb_abort_i       (1'b0),
      .arb_commit_valid_i(1'b0),
      .arb_commit_cls_i  (CLASS_P),
      .arb_commit_data_i ('0),
      .p_hdr_avail_i     (p_hdr_avail),
      .tl_tx_valid_o     (tl_tx_valid),
      .tl_tx_ready_i     (tl_tx_ready),
      .tl_tx_beat_o      (beat),
      .tl_tx_dws_o       (tl_tx_dws),
      .tl_tx_abort_o     (abort_unused),
      .commit_valid_o    (commit_valid),
      .commit_cls_o      (cls),
      .commit_data_o     (commit_data_unused)
  );

  assign tl_tx_data = beat.data;
  assign tl_tx_sop = beat.sop;
  assign tl_tx_eop = beat.eop;
  assign tl_tx_last_dws = beat.last_dws;
  assign commit_cls = cls;
  assign phy_pm_req = pm_req;
  assign link_gate = link_gate_s;
  assign l1_substate = substate;
  assign tag_gate = host_gate.tag;
  assign port_gate = host_gate.port;

  // shared host units of a two-port top
  onx_pm_hold u_shared (
      .clk_i (aclk_run),
      .rst_ni(aresetn),
      .busy_i((|shared_port_open) || !shared_idle),
      .open_o(shared_gate)
  );

endmodule
