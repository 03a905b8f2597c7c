module onx_formal_pm
  import onx_pkg::*;
  import onx_pm_pkg::*;
#(
    parameter int unsigned GUARD_CYCLES = 3,
    parameter int unsigned QUIET_CYCLES = 2,
    parameter int unsigned ACK_GAP = 2,
    parameter int unsigned ENTRY_TIMEOUT = 8,
    parameter int unsigned WAKE_HOLD = 2,
    parameter bit PARTNER_IDLE = 1'b0
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [255:0] stim_i
);

  localparam int unsigned RUN_W = $clog2(QUIET_CYCLES + 2);
  localparam logic [RUN_W-1:0] RUN_MAX = RUN_W'(QUIET_CYCLES + 1);

  // Every input is free. The transmit and receive status (acknowledged, empty, owed) is left without
  // any assumption, because the rule must hold for whatever the data link layer and flow control
  // report. In simulation the owed flags and link faults are made rare so that handshakes complete.
  logic tx_acked, tx_empty, ack_owed, update_owed, tl_tx_busy, tx_pending, host_active;
  logic phy_link_up, contain, phy_pm_ack;
  dl_state_e dl_state;
  logic pm_rx_dllp_valid;
  logic [7:0] pm_rx_type;

  // With PARTNER_IDLE set, no Ack or Nak is owed and every TLP is acknowledged in a cycle where the
  // phy reports the requested state, because no TLP crosses a link in electrical idle. Without it,
  // the unit's own check that L1 is entered only with nothing owed fails in simulation.
  logic partner_quiet;

  assign partner_quiet = PARTNER_IDLE && phy_pm_ack;
  assign tx_acked    = !(stim_i[0] && stim_i[1] && stim_i[2] && stim_i[3]) || partner_quiet;
  assign tx_empty    = !(stim_i[4] && stim_i[5] && stim_i[6]);
  assign ack_owed    = stim_i[7] && stim_i[8] && stim_i[9] && stim_i[10] && !partner_quiet;
  assign update_owed = stim_i[11] && stim_i[12] && stim_i[13] && stim_i[14];
  assign tl_tx_busy  = stim_i[15] && stim_i[16] && stim_i[17] && stim_i[18];
  assign tx_pending  = stim_i[19] && stim_i[20] && stim_i[21];
  assign host_active = stim_i[22] && stim_i[23] && stim_i[24];
  assign phy_link_up = !(stim_i[25] && stim_i[26] && stim_i[27] && stim_i[28] && stim_i[29]);
  assign contain     = stim_i[30] && stim_i[31] && stim_i[32] && stim_i[33] && stim_i[34];
  assign dl_state    = (stim_i[35] && stim_i[36] && stim_i[37] && stim_i[38]) ?
      dl_state_e'(stim_i[39+:2]) : DL_ACTIVE;
  assign phy_pm_ack  = stim_i[41] && stim_i[42];

  // received PM DLLPs, mostly the three requests
  always_comb begin
    unique case (stim_i[44+:2])
      2'd0: pm_rx_type = DLLP_PM_ENTER_L1;
      2'd1: pm_rx_type = DLLP_PM_ENTER_L23;
      2'd2: pm_rx_type = DLLP_PM_AS_REQ_L1;
      default: pm_rx_type = stim_i[48+:8];
    endcase
  end
  assign pm_rx_dllp_valid = stim_i[46] && stim_i[47];

  // the message inserter takes one offered message at a time, Nak first, and completes it later
  logic nak_req, turn_off_req, turn_off_mark_unused;
  logic msg_start, msg_done, msg_busy_q;
  msg_code_e msg_code, msg_code_q;

  assign msg_start = !msg_busy_q && (nak_req || turn_off_req) && stim_i[56];
  assign msg_code  = msg_busy_q ? msg_code_q : nak_req ? MSG_PM_ACTIVE_NAK : MSG_PME_TURN_OFF;
  assign msg_done  = msg_busy_q && stim_i[57];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_busy_q <= 1'b0;
      msg_code_q <= MSG_PM_ACTIVE_NAK;
    end else if (msg_start) begin
      msg_busy_q <= 1'b1;
      msg_code_q <= msg_code;
    end else if (msg_done) begin
      msg_busy_q <= 1'b0;
    end
  end

  pm_req_e phy_pm_req;
  logic pm_tx_req_valid;
  dllp_t pm_tx_req;
  logic tx_block, dll_block, pm_ack_drop, fc_flush, gate_open, in_l0s, in_l1;
  logic l1, l1_pcipm, wake_req;

  onx_pm_link #(
      .GUARD_CYCLES (GUARD_CYCLES),
      .QUIET_CYCLES (QUIET_CYCLES),
      .ACK_GAP      (ACK_GAP),
      .ENTRY_TIMEOUT(ENTRY_TIMEOUT),
      .WAKE_HOLD    (WAKE_HOLD)
  ) u_pm_link (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .aspm_l0s_i        (stim_i[60]),
      .aspm_l1_i         (stim_i[61] || stim_i[62]),
      .l0s_idle_i        (16'(stim_i[64+:2])),
      .l1_idle_i         (16'(stim_i[66+:2])),
      .l23_enable_i      (stim_i[63]),
      .dl_state_i        (dl_state),
      .phy_link_up_i     (phy_link_up),
      .phy_pm_ack_i      (phy_pm_ack),
      .phy_tx_ready_i    (stim_i[68] || stim_i[69]),
      .phy_rx_valid_i    (stim_i[70] && stim_i[71]),
      .contain_i         (contain),
      .tx_pending_i      (tx_pending),
      .tl_tx_busy_i      (tl_tx_busy),
      .tx_acked_i        (tx_acked),
      .tx_empty_i        (tx_empty),
      .ack_owed_i        (ack_owed),
      .update_owed_i     (update_owed),
      .host_active_i     (host_active),
      .sw_exit_i         (stim_i[72] && stim_i[73] && stim_i[74]),
      .pm_rx_dllp_valid_i(pm_rx_dllp_valid),
      .pm_rx_type_i      (pm_rx_type),
      .pm_tx_req_valid_o (pm_tx_req_valid),
      .pm_tx_req_ready_i (stim_i[75] || stim_i[76]),
      .pm_tx_req_o       (pm_tx_req),
      .turn_off_i        (stim_i[77] && stim_i[78] && stim_i[79]),
      .to_ack_rx_i       (stim_i[80] && stim_i[81]),
      .nak_req_o         (nak_req),
      .turn_off_req_o    (turn_off_req),
      .turn_off_mark_o   (turn_off_mark_unused),
      .msg_start_i       (msg_start),
      .msg_code_i        (msg_code),
      .msg_done_i        (msg_done),
      .l1_o              (l1),
      .l1_pcipm_o        (l1_pcipm),
      .wake_req_o        (wake_req),
      .wake_ack_i        (stim_i[82] && stim_i[83]),
      .aon_exit_i        (stim_i[84] && stim_i[85] && stim_i[86]),
      .phy_pm_req_o      (phy_pm_req),
      .tx_block_o        (tx_block),
      .dll_block_o       (dll_block),
      .pm_ack_drop_o     (pm_ack_drop),
      .fc_flush_o        (fc_flush),
      .gate_open_o       (gate_open),
      .in_l0s_o          (in_l0s),
      .in_l1_o           (in_l1)
  );

  // nothing unacknowledged, untransmitted or owed, and something owed, as the port reports them
  logic settled, owed;

  assign settled = tx_acked && tx_empty && !ack_owed && !update_owed;
  assign owed    = !tx_acked || ack_owed || update_owed;

  // the request to the phy is up while it asks for L1 or L2/L3 Ready
  logic up, up_q;
  pm_req_e phy_pm_req_q;

  assign up = phy_pm_req inside {PM_REQ_L1, PM_REQ_L23};

  // Consecutive settled cycles, and the same count one and two cycles back. The status and the
  // request are each registered once in the unit, so a request seen in cycle t was decided on
  // status from cycle t - 2 and earlier.
  logic [RUN_W-1:0] run_q, run_1_q, run_2_q;

  // The phy has entered the state once its acknowledge is high after having been low since the
  // last L0s request, which keeps an acknowledge left over from L0s from counting.
  logic ack_low_q, entered_q, entry;

  assign entry = phy_pm_ack && ack_low_q;

  // something became owed while the request was up and before the phy entered
  logic drop_due_q, drop_due_1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q         <= 1'b0;
      phy_pm_req_q <= PM_REQ_NONE;
      run_q        <= '0;
      run_1_q      <= '0;
      run_2_q      <= '0;
      ack_low_q    <= 1'b0;
      entered_q    <= 1'b0;
      drop_due_q   <= 1'b0;
      drop_due_1_q <= 1'b0;
    end else begin
      up_q         <= up;
      phy_pm_req_q <= phy_pm_req;
      if (!settled) begin
        run_q <= '0;
      end else if (run_q != RUN_MAX) begin
        run_q <= run_q + RUN_W'(1);
      end
      run_1_q      <= run_q;
      run_2_q      <= run_1_q;
      ack_low_q    <= (phy_pm_req != PM_REQ_L0S && ack_low_q) || !phy_pm_ack;
      entered_q    <= entry || (entered_q && up);
      drop_due_q   <= up && owed && !entered_q && !entry;
      drop_due_1_q <= drop_due_q;
    end
  end

`ifdef FORMAL
  // reset in the first cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      // the request rises only after QUIET_CYCLES settled cycles
      entry_settled: assert (!(up && !up_q) || (32'(run_2_q) >= QUIET_CYCLES));
      // something owed during the handshake withdraws the request. It returns to 0 and the wait
      // restarts, or, after a link fault in the same cycles, the port falls back to L0 or L0s.
      owed_drops: assert (!drop_due_1_q || !up);
      // no TLP is offered while the request is up, and the requested state does not change
      blocked_while_up: assert (!up || tx_block);
      request_kept: assert (!(up && up_q) || (phy_pm_req == phy_pm_req_q));
      // PM_Request_Ack only on settled status
      request_ack_settled: assert (!pm_tx_req_valid || (run_q != '0));
    end
  end

`else
  EntrySettled: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (up && !up_q) |-> (32'(run_2_q) >= QUIET_CYCLES));
  OwedDrops: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (up && owed && !entered_q && !entry) |=> ##1 !up);
  BlockedWhileUp: assert property (@(posedge clk_i) disable iff (!rst_ni)
    up |-> tx_block);
  RequestKept: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (up && up_q) |-> $stable(phy_pm_req));
  RequestAckSettled: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pm_tx_req_valid |-> $past(settled));

  // requests dropped for something owed, for the testbench to report
  int unsigned hits_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hits_q <= 0;
    end else if (drop_due_1_q) begin
      hits_q <= hits_q + 1;
    end
  end
`endif

endmodule
