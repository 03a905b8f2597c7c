`include "onx_assert.svh"

module onx_pm
  import onx_pkg::*;
  import onx_pm_pkg::*;
#(
    parameter int unsigned AON_CYCLES_PER_US = 50,
    parameter int unsigned GUARD_CYCLES = 2048,
    parameter int unsigned HOST_HOLD = 16
) (
    input  logic                 aclk_i,
    input  logic                 aresetn_i,
    input  logic                 link_clk_i,
    input  logic                 link_rst_ni,
    input  logic                 aon_clk_i,
    input  logic                 aon_rst_ni,
    input  logic                 test_mode_i,
    // host domain
    input  port_aon_cfg_t        aon_cfg_i,
    input  logic                 wake_enable_i,
    input  logic                 pme_l23_enable_i,
    input  logic                 pme_turn_off_i,
    input  logic          [ 7:0] pme_to_limit_i,
    output logic                 pme_to_expired_o,
    input  logic                 l12_residency_clear_i,
    input  logic                 host_active_i,
    input  logic                 tag_idle_i,
    input  logic                 tag_wake_i,
    input  logic                 port_idle_i,
    input  logic                 port_wake_i,
    output logic          [31:0] l12_residency_o,
    output logic                 link_pm_event_o,
    output host_gate_t           host_gate_o,
    // link domain
    input  logic                 aspm_l0s_i,
    input  logic                 aspm_l1_i,
    input  logic          [15:0] l0s_idle_i,
    input  logic          [15:0] l1_idle_i,
    input  dl_state_e            dl_state_i,
    input  logic                 contain_i,
    input  logic                 phy_link_up_i,
    input  logic                 phy_pm_ack_i,
    input  logic                 phy_tx_ready_i,
    input  logic                 phy_rx_valid_i,
    input  logic                 tx_pending_i,
    input  logic                 tl_tx_busy_i,
    input  logic                 tx_acked_i,
    input  logic                 tx_empty_i,
    input  logic                 ack_owed_i,
    input  logic                 update_owed_i,
    input  logic                 sw_exit_i,
    input  logic                 pm_rx_dllp_valid_i,
    input  dllp_t                pm_rx_dllp_i,
    input  logic                 rx_p_commit_i,
    input  tlp_hdr_t             rx_p_hdr_i,
    output logic                 pm_tx_req_valid_o,
    input  logic                 pm_tx_req_ready_i,
    output dllp_t                pm_tx_req_o,
    input  logic                 ltr_valid_i,
    input  logic          [31:0] ltr_value_i,
    output logic                 nak_req_o,
    output logic                 turn_off_req_o,
    output logic                 turn_off_mark_o,
    output logic                 turn_off_sent_o,
    input  logic                 msg_start_i,
    input  msg_code_e            msg_code_i,
    input  logic                 msg_done_i,
    output pm_req_e              phy_pm_req_o,
    output logic                 tx_block_o,
    output logic                 dll_block_o,
    output logic                 pm_ack_drop_o,
    output logic                 fc_flush_o,
    output link_gate_t           link_gate_o,
    output logic                 in_l0s_o,
    output logic                 in_l1_o,
    output l1_substate_e         l1_substate_o,
    // always-on pins
    input  logic                 clkreq_n_i,
    output logic                 clkreq_n_oe_o,
    output logic                 perst_n_o,
    input  logic                 wake_n_i,
    output logic                 wake_o
);

  localparam int unsigned HOLD_W = $clog2(HOST_HOLD + 1);
  localparam int unsigned AON_CFG_W = $bits(port_aon_cfg_t) + 1;

  // host to link

  // a turn-off request waits while its crossing is busy
  logic turn_off_pending_q;
  logic turn_off_busy;
  logic turn_off_send;
  logic turn_off_link;

  assign turn_off_send = (turn_off_pending_q || pme_turn_off_i) && !turn_off_busy;

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      turn_off_pending_q <= 1'b0;
    end else begin
      turn_off_pending_q <= (turn_off_pending_q || pme_turn_off_i) && !turn_off_send;
    end
  end

  onx_pulse_sync u_turn_off_sync (
      .src_clk_i  (aclk_i),
      .src_rst_ni (aresetn_i),
      .src_pulse_i(turn_off_send),
      .src_busy_o (turn_off_busy),
      .dst_clk_i  (link_clk_i),
      .dst_rst_ni (link_rst_ni),
      .dst_pulse_o(turn_off_link)
  );

  // PME_TO_Ack timeout, in units of 100 us
  logic [7:0] to_limit_link;
  logic to_limit_update_unused;

  onx_cfg_sync #(
      .WIDTH(8),
      .RESET_VALUE('0)
  ) u_to_limit_sync (
      .test_mode_i (test_mode_i),
      .src_clk_i   (aclk_i),
      .src_rst_ni  (aresetn_i),
      .src_data_i  (pme_to_limit_i),
      .dst_clk_i   (link_clk_i),
      .dst_rst_ni  (link_rst_ni),
      .dst_data_o  (to_limit_link),
      .dst_update_o(to_limit_update_unused)
  );

  // outbound work for the port, held long enough to cross before the link side sees its queues
  logic [HOLD_W-1:0] host_hold_q;
  logic host_busy_q;
  logic host_busy_link;
  logic l23_enable_link;

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      host_hold_q <= '0;
      host_busy_q <= 1'b0;
    end else begin
      if (host_active_i) begin
        host_hold_q <= HOLD_W'(HOST_HOLD);
      end else if (host_hold_q != '0) begin
        host_hold_q <= host_hold_q - 1'b1;
      end
      host_busy_q <= host_active_i || host_hold_q != '0;
    end
  end

  onx_sync #(
      .WIDTH(2)
  ) u_host_link_sync (
      .clk_i (link_clk_i),
      .rst_ni(link_rst_ni),
      .d_i   ({host_busy_q, pme_l23_enable_i}),
      .q_o   ({host_busy_link, l23_enable_link})
  );

  // onx_tag clock: runs while it has work, and wakes in the cycle a request or completion shows
  onx_pm_hold #(
      .HOLD(HOST_HOLD)
  ) u_tag_hold (
      .clk_i (aclk_i),
      .rst_ni(aresetn_i),
      .busy_i(!tag_idle_i || tag_wake_i),
      .open_o(host_gate_o.tag)
  );

  // PME_TO_Ack committed to the inbound posted queue, seen before it retires on the host side
  tlp_dw0_t rx_dw0;
  msg_dw1_t rx_dw1;
  logic to_ack_rx_q;

  assign rx_dw0 = tlp_dw0_t'(rx_p_hdr_i[0]);
  assign rx_dw1 = msg_dw1_t'(rx_p_hdr_i[1]);

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      to_ack_rx_q <= 1'b0;
    end else begin
      to_ack_rx_q <= rx_p_commit_i && type_is_msg(rx_dw0.tlp_type) && rx_dw1.code == MSG_PME_TO_ACK;
    end
  end

  // link shell
  logic to_expired_link;
  logic l1_link;
  logic l1_pcipm_link;
  logic wake_req_link;
  logic wake_ack_link;
  logic exit_link;
  l1_substate_e substate_link;
  logic gate_open;

  onx_pm_link #(
      .GUARD_CYCLES(GUARD_CYCLES)
  ) u_link (
      .clk_i             (link_clk_i),
      .rst_ni            (link_rst_ni),
      .aspm_l0s_i        (aspm_l0s_i),
      .aspm_l1_i         (aspm_l1_i),
      .l0s_idle_i        (l0s_idle_i),
      .l1_idle_i         (l1_idle_i),
      .l23_enable_i      (l23_enable_link),
      .dl_state_i        (dl_state_i),
      .phy_link_up_i     (phy_link_up_i),
      .phy_pm_ack_i      (phy_pm_ack_i),
      .phy_tx_ready_i    (phy_tx_ready_i),
      .phy_rx_valid_i    (phy_rx_valid_i),
      .contain_i         (contain_i),
      .tx_pending_i      (tx_pending_i),
      .tl_tx_busy_i      (tl_tx_busy_i),
      .tx_acked_i        (tx_acked_i),
      .tx_empty_i        (tx_empty_i),
      .ack_owed_i        (ack_owed_i),
      .update_owed_i     (update_owed_i),
      .host_active_i     (host_busy_link),
      .sw_exit_i         (sw_exit_i),
      .pm_rx_dllp_valid_i(pm_rx_dllp_valid_i),
      .pm_rx_type_i      (pm_rx_dllp_i[31:24]),
      .pm_tx_req_valid_o (pm_tx_req_valid_o),
      .pm_tx_req_ready_i (pm_tx_req_ready_i),
      .pm_tx_req_o       (pm_tx_req_o),
      .turn_off_i        (turn_off_link),
      .to_ack_rx_i       (to_ack_rx_q),
      .to_limit_i        (to_limit_link),
      .to_expired_o      (to_expired_link),
      .nak_req_o         (nak_req_o),
      .turn_off_req_o    (turn_off_req_o),
      .turn_off_mark_o   (turn_off_mark_o),
      .turn_off_sent_o   (turn_off_sent_o),
      .msg_start_i       (msg_start_i),
      .msg_code_i        (msg_code_i),
      .msg_done_i        (msg_done_i),
      .l1_o              (l1_link),
      .l1_pcipm_o        (l1_pcipm_link),
      .wake_req_o        (wake_req_link),
      .wake_ack_i        (wake_ack_link),
      .aon_exit_i        (exit_link),
      .phy_pm_req_o      (phy_pm_req_o),
      .tx_block_o        (tx_block_o),
      .dll_block_o       (dll_block_o),
      .pm_ack_drop_o     (pm_ack_drop_o),
      .fc_flush_o        (fc_flush_o),
      .gate_open_o       (gate_open),
      .in_l0s_o          (in_l0s_o),
      .in_l1_o           (in_l1_o)
  );

  assign link_gate_o = '{
          dll_tx: gate_open,
          dll_rx: gate_open,
          fc: gate_open,
          ob_arb: gate_open,
          rx_filter: gate_open,
          ob_queue: gate_open,
          ib_queue: gate_open,
          misc: gate_open
      };

  // Port host clock: the queues, completion delivery and dispatcher. It also runs while the link
  // side is awake, because that side fills the inbound queues and drains the outbound ones, and
  // the host side learns of it only through synchronized pointers and restart flags.
  logic link_awake_host;
  logic port_busy;

  onx_sync #(
      .RESET_VALUE(1'b1)
  ) u_link_awake_sync (
      .clk_i (aclk_i),
      .rst_ni(aresetn_i),
      .d_i   (gate_open),
      .q_o   (link_awake_host)
  );

  assign port_busy = !port_idle_i || port_wake_i || link_awake_host;

  onx_pm_hold #(
      .HOLD(HOST_HOLD)
  ) u_port_hold (
      .clk_i (aclk_i),
      .rst_ni(aresetn_i),
      .busy_i(port_busy),
      .open_o(host_gate_o.port)
  );

  // latest LTR, cleared when the link goes down
  ltr_t ltr_q;

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      ltr_q <= '0;
    end else if (!phy_link_up_i) begin
      ltr_q <= '0;
    end else if (ltr_valid_i) begin
      ltr_q <= ltr_t'(ltr_value_i);
    end
  end

  // link to always-on
  logic [$bits(ltr_t)-1:0] ltr_aon_word;
  logic ltr_update_unused;
  logic l1_aon;
  logic l1_pcipm_aon;
  logic wake_req_aon;

  onx_cfg_sync #(
      .WIDTH($bits(ltr_t)),
      .RESET_VALUE('0)
  ) u_ltr_sync (
      .src_clk_i   (link_clk_i),
      .src_rst_ni  (link_rst_ni),
      .test_mode_i (test_mode_i),
      .src_data_i  (ltr_q),
      .dst_clk_i   (aon_clk_i),
      .dst_rst_ni  (aon_rst_ni),
      .dst_data_o  (ltr_aon_word),
      .dst_update_o(ltr_update_unused)
  );

  // flops of the link shell. L1 and wake_req can fall in one link cycle, and onx_pm_aon does not act
  // on the two resolved apart.
  onx_sync #(
      .WIDTH(3)
  ) u_link_aon_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   ({l1_link, l1_pcipm_link, wake_req_link}),
      .q_o   ({l1_aon, l1_pcipm_aon, wake_req_aon})
  );

  // host to always-on
  logic [AON_CFG_W-1:0] aon_cfg_word;
  logic aon_cfg_update_unused;
  port_aon_cfg_t aon_cfg;
  logic wake_enable_aon;
  logic clear_pending_q;
  logic clear_busy;
  logic clear_send;
  logic clear_aon;

  onx_cfg_sync #(
      .WIDTH(AON_CFG_W),
      .RESET_VALUE('0)
  ) u_aon_cfg_sync (
      .src_clk_i   (aclk_i),
      .src_rst_ni  (aresetn_i),
      .test_mode_i (test_mode_i),
      .src_data_i  ({wake_enable_i, aon_cfg_i}),
      .dst_clk_i   (aon_clk_i),
      .dst_rst_ni  (aon_rst_ni),
      .dst_data_o  (aon_cfg_word),
      .dst_update_o(aon_cfg_update_unused)
  );

  assign {wake_enable_aon, aon_cfg} = aon_cfg_word;
  assign clear_send = (clear_pending_q || l12_residency_clear_i) && !clear_busy;

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      clear_pending_q <= 1'b0;
    end else begin
      clear_pending_q <= (clear_pending_q || l12_residency_clear_i) && !clear_send;
    end
  end

  onx_pulse_sync u_clear_sync (
      .src_clk_i  (aclk_i),
      .src_rst_ni (aresetn_i),
      .src_pulse_i(clear_send),
      .src_busy_o (clear_busy),
      .dst_clk_i  (aon_clk_i),
      .dst_rst_ni (aon_rst_ni),
      .dst_pulse_o(clear_aon)
  );

  // pins. The endpoint can take CLKREQ# back within nanoseconds of the line going high, which a plain
  // synchronizer would miss, so a high line also resets a catch stage asynchronously. The stage holds
  // the high for two always-on cycles and is then synchronized like the pins.
  logic clkreq_n_sync;
  logic wake_n_sync;
  logic clkreq_low_held;
  logic clkreq_low_sync;

  onx_reset_sync u_clkreq_high_catch (
      .clk_i      (aon_clk_i),
      .rst_ni     (!clkreq_n_i && aon_rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (clkreq_low_held)
  );

  onx_sync #(
      .WIDTH(3),
      .RESET_VALUE(3'b111)
  ) u_pin_sync (
      .clk_i (aon_clk_i),
      .rst_ni(aon_rst_ni),
      .d_i   ({clkreq_n_i, wake_n_i, clkreq_low_held}),
      .q_o   ({clkreq_n_sync, wake_n_sync, clkreq_low_sync})
  );

  // L1 substate controller
  logic wake_ack_aon;
  logic exit_aon;
  l1_substate_e substate_aon;
  logic [31:0] residency_aon;

  onx_pm_aon #(
      .CYCLES_PER_US(AON_CYCLES_PER_US)
  ) u_aon (
      .clk_i            (aon_clk_i),
      .rst_ni           (aon_rst_ni),
      .cfg_i            (aon_cfg),
      .wake_enable_i    (wake_enable_aon),
      .l1_i             (l1_aon),
      .l1_pcipm_i       (l1_pcipm_aon),
      .wake_req_i       (wake_req_aon),
      .ltr_i            (ltr_t'(ltr_aon_word)),
      .clkreq_n_i       (clkreq_n_sync),
      .clkreq_high_i    (!clkreq_low_sync),
      .wake_n_i         (wake_n_sync),
      .clkreq_n_oe_o    (clkreq_n_oe_o),
      .perst_n_o        (perst_n_o),
      .wake_o           (wake_o),
      .wake_ack_o       (wake_ack_aon),
      .exit_o           (exit_aon),
      .substate_o       (substate_aon),
      .residency_clear_i(clear_aon),
      .residency_o      (residency_aon)
  );

  // always-on to link
  logic [1:0] substate_bits;

  onx_sync #(
      .WIDTH(4)
  ) u_aon_link_sync (
      .clk_i (link_clk_i),
      .rst_ni(link_rst_ni),
      .d_i   ({wake_ack_aon, exit_aon, substate_aon}),
      .q_o   ({wake_ack_link, exit_link, substate_bits})
  );

  assign substate_link = l1_substate_e'(substate_bits);
  assign l1_substate_o = substate_link;

  // link to host: an expired PME_TO_Ack wait, held while the crossing is busy
  logic to_expired_pending_q;
  logic to_expired_busy;
  logic to_expired_send;

  assign to_expired_send = (to_expired_pending_q || to_expired_link) && !to_expired_busy;

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      to_expired_pending_q <= 1'b0;
    end else begin
      to_expired_pending_q <= (to_expired_pending_q || to_expired_link) && !to_expired_send;
    end
  end

  onx_pulse_sync u_to_expired_sync (
      .src_clk_i  (link_clk_i),
      .src_rst_ni (link_rst_ni),
      .src_pulse_i(to_expired_send),
      .src_busy_o (to_expired_busy),
      .dst_clk_i  (aclk_i),
      .dst_rst_ni (aresetn_i),
      .dst_pulse_o(pme_to_expired_o)
  );

  // always-on to host
  logic residency_update_unused;
  logic wake_q;
  logic wake_pending_q;
  logic wake_busy;
  logic wake_send;

  onx_cfg_sync #(
      .WIDTH(32),
      .RESET_VALUE('0)
  ) u_residency_sync (
      .src_clk_i   (aon_clk_i),
      .src_rst_ni  (aon_rst_ni),
      .test_mode_i (test_mode_i),
      .src_data_i  (residency_aon),
      .dst_clk_i   (aclk_i),
      .dst_rst_ni  (aresetn_i),
      .dst_data_o  (l12_residency_o),
      .dst_update_o(residency_update_unused)
  );

  // a WAKE# assertion is a link PM event for the host
  assign wake_send = (wake_pending_q || (wake_o && !wake_q)) && !wake_busy;

  always_ff @(posedge aon_clk_i or negedge aon_rst_ni) begin
    if (!aon_rst_ni) begin
      wake_q <= 1'b0;
      wake_pending_q <= 1'b0;
    end else begin
      wake_q <= wake_o;
      wake_pending_q <= (wake_pending_q || (wake_o && !wake_q)) && !wake_send;
    end
  end

  onx_pulse_sync u_wake_event_sync (
      .src_clk_i  (aon_clk_i),
      .src_rst_ni (aon_rst_ni),
      .src_pulse_i(wake_send),
      .src_busy_o (wake_busy),
      .dst_clk_i  (aclk_i),
      .dst_rst_ni (aresetn_i),
      .dst_pulse_o(link_pm_event_o)
  );

  logic unused_outputs;
  logic [23:0] unused_dllp;

  assign unused_dllp = pm_rx_dllp_i[23:0];
  assign unused_outputs = ^{aon_cfg_update_unused, ltr_update_unused, residency_update_unused,
                            to_limit_update_unused,
                            unused_dllp, rx_p_hdr_i[3:2], rx_dw0, rx_dw1};

  // onx_err takes the message on the gated clock
  `ONX_ASSERT(pm_turn_off_sent_clocked, link_clk_i, link_rst_ni, turn_off_sent_o |-> gate_open)
  `ONX_ASSERT(pm_turn_off_kept, aclk_i, aresetn_i,
              pme_turn_off_i |=> turn_off_pending_q || turn_off_busy)
  `ONX_ASSERT_KNOWN(pm_host_known, aclk_i, aresetn_i, {host_gate_o, link_pm_event_o})

endmodule
