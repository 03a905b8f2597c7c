`include "onx_assert.svh"

module onx_pm_link
  import onx_pkg::*;
  import onx_pm_pkg::*;
#(
    parameter int unsigned GUARD_CYCLES = 2048,
    parameter int unsigned QUIET_CYCLES = 8,
    parameter int unsigned ACK_GAP = 32,
    parameter int unsigned ENTRY_TIMEOUT = 16384,
    parameter int unsigned WAKE_HOLD = 32,
    parameter int unsigned TO_UNIT_CYCLES = 50000,
    parameter int unsigned TO_DEFAULT_UNITS = 100
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // configuration
    input  logic             aspm_l0s_i,
    input  logic             aspm_l1_i,
    input  logic      [15:0] l0s_idle_i,
    input  logic      [15:0] l1_idle_i,
    input  logic             l23_enable_i,
    input  logic      [ 7:0] to_limit_i,
    // link state
    input  dl_state_e        dl_state_i,
    input  logic             phy_link_up_i,
    input  logic             phy_pm_ack_i,
    input  logic             phy_tx_ready_i,
    input  logic             phy_rx_valid_i,
    input  logic             contain_i,
    // transmit and receive state of the port
    input  logic             tx_pending_i,
    input  logic             tl_tx_busy_i,
    input  logic             tx_acked_i,
    input  logic             tx_empty_i,
    input  logic             ack_owed_i,
    input  logic             update_owed_i,
    input  logic             host_active_i,
    input  logic             sw_exit_i,
    // pm dllps
    input  logic             pm_rx_dllp_valid_i,
    input  logic      [ 7:0] pm_rx_type_i,
    output logic             pm_tx_req_valid_o,
    input  logic             pm_tx_req_ready_i,
    output dllp_t            pm_tx_req_o,
    // pm messages
    input  logic             turn_off_i,
    input  logic             to_ack_rx_i,
    output logic             to_expired_o,
    output logic             nak_req_o,
    output logic             turn_off_req_o,
    output logic             turn_off_mark_o,
    output logic             turn_off_sent_o,
    input  logic             msg_start_i,
    input  msg_code_e        msg_code_i,
    input  logic             msg_done_i,
    // always-on controller
    output logic             l1_o,
    output logic             l1_pcipm_o,
    output logic             wake_req_o,
    input  logic             wake_ack_i,
    input  logic             aon_exit_i,
    // control
    output pm_req_e          phy_pm_req_o,
    output logic             tx_block_o,
    output logic             dll_block_o,
    output logic             pm_ack_drop_o,
    output logic             fc_flush_o,
    output logic             gate_open_o,
    output logic             in_l0s_o,
    output logic             in_l1_o
);

  localparam int unsigned GUARD_W = $clog2(GUARD_CYCLES + 1);
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);
  localparam int unsigned GAP_W = $clog2(ACK_GAP + 1);
  localparam int unsigned TIMEOUT_W = $clog2(ENTRY_TIMEOUT + 1);
  localparam int unsigned HOLD_W = $clog2(WAKE_HOLD + 1);
  localparam int unsigned TO_UNIT_W = $clog2(TO_UNIT_CYCLES);

  pm_state_e state_q, state_d;

  // port status, registered once to keep the state machine off the units' paths
  logic tx_pending_q;
  logic tl_tx_busy_q;
  logic tx_acked_q;
  logic tx_empty_q;
  logic ack_owed_q;
  logic update_owed_q;
  logic host_active_q;
  logic sw_exit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_pending_q <= 1'b0;
      tl_tx_busy_q <= 1'b0;
      tx_acked_q <= 1'b1;
      tx_empty_q <= 1'b1;
      ack_owed_q <= 1'b0;
      update_owed_q <= 1'b0;
      host_active_q <= 1'b0;
      sw_exit_q <= 1'b0;
    end else begin
      tx_pending_q <= tx_pending_i;
      tl_tx_busy_q <= tl_tx_busy_i;
      tx_acked_q <= tx_acked_i;
      tx_empty_q <= tx_empty_i;
      ack_owed_q <= ack_owed_i;
      update_owed_q <= update_owed_i;
      host_active_q <= host_active_i;
      sw_exit_q <= sw_exit_i;
    end
  end

  pm_entry_e entry_q, entry_d;

  // phy status, registered once
  logic pm_ack_q;
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pm_ack_q <= 1'b0;
      ready_q  <= 1'b0;
    end else begin
      pm_ack_q <= phy_pm_ack_i;
      ready_q  <= phy_tx_ready_i;
    end
  end

  logic link_ok;

  assign link_ok = phy_link_up_i && dl_state_i == DL_ACTIVE && !contain_i;

  // received requests
  logic req_aspm;
  logic req_l1;
  logic req_l23;

  assign req_aspm = pm_rx_dllp_valid_i && pm_rx_type_i == DLLP_PM_AS_REQ_L1;
  assign req_l1   = pm_rx_dllp_valid_i && pm_rx_type_i == DLLP_PM_ENTER_L1;
  assign req_l23  = pm_rx_dllp_valid_i && pm_rx_type_i == DLLP_PM_ENTER_L23;

  // transmit conditions
  logic nak_owed_q;
  logic turn_off_q;
  logic msg_busy_q;
  logic turn_off_sent_q;
  logic to_ack_seen_q;
  logic l23_ready;
  logic tlp_waiting;
  logic nothing_to_send;
  logic port_idle;
  logic quiet;
  logic owed_again;
  logic exit_wanted;

  assign tlp_waiting = tx_pending_q || tl_tx_busy_q || host_active_q || nak_owed_q || turn_off_q ||
      msg_busy_q;
  assign nothing_to_send = !tlp_waiting && tx_empty_q && !ack_owed_q;
  assign port_idle = !tlp_waiting && tx_acked_q;
  assign quiet = tx_acked_q && tx_empty_q && !ack_owed_q && !update_owed_q && !tl_tx_busy_q;
  assign owed_again = !tx_acked_q || ack_owed_q || update_owed_q || tl_tx_busy_q;
  assign exit_wanted = entry_q != ENTRY_L23 &&
      (tlp_waiting || !tx_empty_q || ack_owed_q || sw_exit_q || aon_exit_i);

  // idle timers
  logic [15:0] l0s_count_q;
  logic [15:0] l1_count_q;
  logic l0s_due;
  logic aspm_ok;

  assign l0s_due = aspm_l0s_i && nothing_to_send && l0s_count_q >= l0s_idle_i;
  assign aspm_ok = aspm_l1_i && !tlp_waiting && l1_count_q >= l1_idle_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l0s_count_q <= '0;
      l1_count_q  <= '0;
    end else begin
      if (state_q != PM_L0 || !nothing_to_send || !link_ok) begin
        l0s_count_q <= '0;
      end else if (l0s_count_q != '1) begin
        l0s_count_q <= l0s_count_q + 1'b1;
      end
      if (!port_idle || !link_ok) begin
        l1_count_q <= '0;
      end else if (l1_count_q != '1) begin
        l1_count_q <= l1_count_q + 1'b1;
      end
    end
  end

  // entry timers
  logic [QUIET_W-1:0] quiet_q;
  logic [GUARD_W-1:0] guard_q;
  logic [TIMEOUT_W-1:0] timeout_q;
  logic ack_low_seen_q;
  logic entered_q;
  logic entry_expired;

  assign entry_expired = timeout_q == TIMEOUT_W'(ENTRY_TIMEOUT);

  // state machine
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      PM_L0, PM_L0S: begin
        if (req_l1 || req_l23) begin
          state_d = PM_WAIT;
        end else if (req_aspm) begin
          state_d = aspm_ok ? PM_WAIT : PM_REJECT;
        end else if (state_q == PM_L0 && l0s_due) begin
          state_d = PM_L0S;
        end else if (state_q == PM_L0S && (!nothing_to_send || !aspm_l0s_i)) begin
          state_d = PM_L0;
        end
      end
      PM_REJECT: begin
        if ((req_l1 || req_l23) && !nak_owed_q) begin
          state_d = PM_WAIT;
        end else if (!nak_owed_q && guard_q == '0) begin
          state_d = PM_L0;
        end
      end
      PM_WAIT: begin
        if (entry_expired || (entered_q && !pm_ack_q)) begin
          state_d = PM_L0;
        end else if (quiet_q == QUIET_W'(QUIET_CYCLES)) begin
          state_d = PM_REQUEST_ACK;
        end
      end
      PM_REQUEST_ACK: begin
        if (pm_ack_q && ack_low_seen_q) begin
          state_d = PM_L1;
        end else if (entry_expired) begin
          state_d = PM_L0;
        end else if (owed_again) begin
          state_d = PM_WAIT;
        end
      end
      PM_L1: begin
        if (!pm_ack_q) begin
          state_d = PM_L0;
        end else if (exit_wanted && !wake_ack_i) begin
          state_d = PM_EXIT_WAKE;
        end
      end
      PM_EXIT_WAKE: begin
        if (!pm_ack_q) begin
          state_d = PM_L0;
        end else if (wake_ack_i) begin
          state_d = PM_EXIT;
        end
      end
      PM_EXIT: begin
        if (!pm_ack_q) begin
          state_d = PM_L0;
        end
      end
      default: state_d = PM_L0;
    endcase
    if (!link_ok) begin
      state_d = PM_L0;
    end
  end

  logic entering;

  assign entering = state_d == PM_WAIT && !(state_q inside {PM_WAIT, PM_REQUEST_ACK});

  // PM_Enter_L23 means L2/L3 Ready once the PME_TO_Ack has arrived, without waiting for the posted
  // requests ahead of it to retire. A repeat that arrives before the phy is asked for a state
  // still counts, so a request that overtook the receive pipeline is not turned into L1.
  assign l23_ready = l23_enable_i && to_ack_seen_q;

  always_comb begin
    entry_d = entry_q;
    if (entering) begin
      entry_d = req_l23 && l23_ready ? ENTRY_L23 : req_l1 || req_l23 ? ENTRY_PCIPM : ENTRY_ASPM;
    end else if (state_q == PM_WAIT && req_l23 && l23_ready) begin
      entry_d = ENTRY_L23;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PM_L0;
      entry_q <= ENTRY_ASPM;
    end else begin
      state_q <= state_d;
      entry_q <= entry_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
      guard_q <= '0;
      timeout_q <= '0;
      ack_low_seen_q <= 1'b0;
      entered_q <= 1'b0;
    end else begin
      if (state_q != PM_WAIT || !quiet) begin
        quiet_q <= '0;
      end else if (quiet_q != QUIET_W'(QUIET_CYCLES)) begin
        quiet_q <= quiet_q + 1'b1;
      end

      if (state_q != PM_REJECT) begin
        guard_q <= GUARD_W'(GUARD_CYCLES);
      end else if (!nak_owed_q && guard_q != '0) begin
        guard_q <= guard_q - 1'b1;
      end

      if (!(state_q inside {PM_WAIT, PM_REQUEST_ACK})) begin
        timeout_q <= '0;
      end else if (!entry_expired) begin
        timeout_q <= timeout_q + 1'b1;
      end

      // a pm_ack left over from L0s or from an abandoned entry must fall before it can mean L1
      if (state_d == PM_WAIT && state_q != PM_WAIT) begin
        ack_low_seen_q <= 1'b0;
      end else if (!pm_ack_q) begin
        ack_low_seen_q <= 1'b1;
      end

      // the phy went into L1 after the port withdrew its request: once it is out again, the
      // partner has given up the handshake, so the port does too
      if (state_q != PM_WAIT) begin
        entered_q <= 1'b0;
      end else if (pm_ack_q && ack_low_seen_q) begin
        entered_q <= 1'b1;
      end
    end
  end

  // The inserter reports the code of a message when it takes it. That message is booked at its
  // done, because the code offered can change while its beat waits for the data link layer.
  msg_code_e msg_code_q;
  logic nak_done;
  logic turn_off_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_busy_q <= 1'b0;
      msg_code_q <= MSG_PM_ACTIVE_NAK;
    end else if (msg_start_i) begin
      msg_busy_q <= 1'b1;
      msg_code_q <= msg_code_i;
    end else if (msg_done_i) begin
      msg_busy_q <= 1'b0;
    end
  end

  assign nak_done = msg_done_i && msg_code_q == MSG_PM_ACTIVE_NAK;
  assign turn_off_done = msg_done_i && msg_code_q == MSG_PME_TURN_OFF;

  // a message done while the link is not up was dropped, not sent
  assign turn_off_sent_o = turn_off_done && link_ok;

  // messages: PM_Active_State_Nak for a rejected request, PME_Turn_Off for software, and the
  // PME_TO_Ack that answers a PME_Turn_Off sent on this link. A turn-off request is marked for
  // the inserter, which records the posted position then. One that arrives after its message
  // was taken is not merged into it and waits for a message of its own.
  logic turn_off_mark_q;
  logic turn_off_again_q;
  logic turn_off_offer;

  assign turn_off_offer = turn_off_q && state_q inside {PM_L0, PM_L0S, PM_REJECT};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nak_owed_q <= 1'b0;
      turn_off_q <= 1'b0;
      turn_off_mark_q <= 1'b0;
      turn_off_again_q <= 1'b0;
      turn_off_sent_q <= 1'b0;
      to_ack_seen_q <= 1'b0;
    end else if (!link_ok) begin
      nak_owed_q <= 1'b0;
      turn_off_q <= turn_off_i;
      turn_off_mark_q <= turn_off_i;
      turn_off_again_q <= 1'b0;
      turn_off_sent_q <= 1'b0;
      to_ack_seen_q <= 1'b0;
    end else begin
      if (state_d == PM_REJECT && state_q != PM_REJECT) begin
        nak_owed_q <= 1'b1;
      end else if (nak_done) begin
        nak_owed_q <= 1'b0;
      end
      if (turn_off_i) begin
        turn_off_q <= 1'b1;
      end else if (turn_off_done && !turn_off_again_q) begin
        turn_off_q <= 1'b0;
      end
      if (turn_off_i) begin
        turn_off_mark_q <= 1'b1;
      end else if (turn_off_mark_o) begin
        turn_off_mark_q <= 1'b0;
      end
      if (msg_start_i) begin
        turn_off_again_q <= turn_off_i && msg_code_i == MSG_PME_TURN_OFF;
      end else if (msg_done_i) begin
        turn_off_again_q <= 1'b0;
      end else if (turn_off_i && msg_busy_q && msg_code_q == MSG_PME_TURN_OFF) begin
        turn_off_again_q <= 1'b1;
      end
      if (turn_off_i || to_expired_o) begin
        turn_off_sent_q <= 1'b0;
      end else if (turn_off_done && !turn_off_again_q) begin
        turn_off_sent_q <= 1'b1;
      end
      if (turn_off_i) begin
        to_ack_seen_q <= 1'b0;
      end else if (to_ack_rx_i && turn_off_sent_q) begin
        to_ack_seen_q <= 1'b1;
      end
    end
  end

  // PME_TO_Ack timeout in units of TO_UNIT_CYCLES from the turn-off's hand-over; a late PME_TO_Ack
  // no longer counts, and an ack in the cycle of expiry wins
  logic to_wait;
  logic [TO_UNIT_W-1:0] to_cycle_q;
  logic [7:0] to_units_q;
  logic [7:0] to_limit_q;

  assign to_wait = turn_off_sent_q && !to_ack_seen_q;
  assign to_expired_o = to_wait && to_units_q >= to_limit_q && !to_ack_rx_i && link_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      to_cycle_q <= '0;
      to_units_q <= '0;
      to_limit_q <= 8'(TO_DEFAULT_UNITS);
    end else begin
      to_limit_q <= to_limit_i == '0 ? 8'(TO_DEFAULT_UNITS) : to_limit_i;
      if (!to_wait) begin
        to_cycle_q <= '0;
        to_units_q <= '0;
      end else if (to_cycle_q == TO_UNIT_W'(TO_UNIT_CYCLES - 1)) begin
        to_cycle_q <= '0;
        to_units_q <= to_units_q + 1'b1;
      end else begin
        to_cycle_q <= to_cycle_q + 1'b1;
      end
    end
  end

  assign nak_req_o = nak_owed_q;
  assign turn_off_req_o = turn_off_offer;
  assign turn_off_mark_o = turn_off_mark_q && turn_off_offer;

  // PM_Request_Ack is repeated with a gap, only into an empty transmit path the phy is taking
  // from, so none is left queued when the phy enters electrical idle
  logic [GAP_W-1:0] gap_q;

  assign pm_tx_req_valid_o = state_q == PM_REQUEST_ACK && gap_q == '0 && tx_empty_q && ready_q &&
      !pm_ack_q && !owed_again && pm_tx_req_ready_i;
  assign pm_tx_req_o = {DLLP_PM_REQ_ACK, 24'h000000};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else if (pm_tx_req_valid_o) begin
      gap_q <= GAP_W'(ACK_GAP);
    end else if (gap_q != '0) begin
      gap_q <= gap_q - 1'b1;
    end
  end

  // phy request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phy_pm_req_o <= PM_REQ_NONE;
    end else begin
      unique case (state_d)
        PM_L0S:  phy_pm_req_o <= PM_REQ_L0S;
        PM_REQUEST_ACK, PM_L1, PM_EXIT_WAKE: begin
          phy_pm_req_o <= entry_d == ENTRY_L23 ? PM_REQ_L23 : PM_REQ_L1;
        end
        default: phy_pm_req_o <= PM_REQ_NONE;
      endcase
    end
  end

  assign tx_block_o = state_q inside {PM_WAIT, PM_REQUEST_ACK, PM_L1, PM_EXIT_WAKE, PM_EXIT};
  assign dll_block_o = state_q inside {PM_L1, PM_EXIT_WAKE, PM_EXIT};

  // a PM_Request_Ack still queued when the phy stops taking beats for its L1 entry is dropped
  assign pm_ack_drop_o = phy_pm_req_o >= PM_REQ_L1 && !ready_q;
  assign fc_flush_o = state_q inside {PM_WAIT, PM_REQUEST_ACK};

  // always-on side, from flops because each one goes straight into a synchronizer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_o <= 1'b0;
      l1_pcipm_o <= 1'b0;
      wake_req_o <= 1'b0;
    end else begin
      l1_o <= state_d inside {PM_L1, PM_EXIT_WAKE, PM_EXIT} && entry_d != ENTRY_L23;
      l1_pcipm_o <= entry_d == ENTRY_PCIPM;
      wake_req_o <= state_d inside {PM_EXIT_WAKE, PM_EXIT};
    end
  end

  // clock gates close once L1 has held for a while with no wake cause visible to the shell
  logic wake_cause;
  logic [HOLD_W-1:0] hold_q;

  assign wake_cause = state_q != PM_L1 || !pm_ack_q || !phy_link_up_i || contain_i ||
      phy_rx_valid_i || host_active_q || turn_off_q || aon_exit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= HOLD_W'(WAKE_HOLD);
      gate_open_o <= 1'b1;
    end else begin
      if (wake_cause) begin
        hold_q <= HOLD_W'(WAKE_HOLD);
      end else if (hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
      gate_open_o <= wake_cause || hold_q > HOLD_W'(1);
    end
  end

  // status
  assign in_l0s_o = state_q == PM_L0S && pm_ack_q;
  assign in_l1_o  = state_q inside {PM_L1, PM_EXIT_WAKE, PM_EXIT} && pm_ack_q;

  // assertions
  `ONX_ASSERT(pm_l1_only_quiet, clk_i, rst_ni,
              state_q == PM_REQUEST_ACK && state_d == PM_L1 |-> tx_acked_q && !ack_owed_q)
  `ONX_ASSERT(pm_request_ack_only_quiet, clk_i, rst_ni,
              pm_tx_req_valid_o |-> tx_acked_q && tx_empty_q && !ack_owed_q && !update_owed_q)
  `ONX_ASSERT(pm_block_before_request, clk_i, rst_ni, phy_pm_req_o >= PM_REQ_L1 |-> tx_block_o)
  `ONX_ASSERT(pm_request_kept, clk_i, rst_ni,
              phy_pm_req_o >= PM_REQ_L1 && $past(phy_pm_req_o) >= PM_REQ_L1 |-> $stable(phy_pm_req_o))
  `ONX_ASSERT(pm_one_message, clk_i, rst_ni, msg_done_i |-> msg_busy_q)
  `ONX_ASSERT(pm_start_offered, clk_i, rst_ni,
              msg_start_i |-> !msg_busy_q && (msg_code_i == MSG_PM_ACTIVE_NAK ? nak_req_o :
                                              msg_code_i == MSG_PME_TURN_OFF && turn_off_req_o))
  `ONX_ASSERT(pm_code_stable, clk_i, rst_ni, msg_busy_q |-> msg_code_i == msg_code_q)
  `ONX_ASSERT(pm_to_expired_once, clk_i, rst_ni, to_expired_o |=> !to_expired_o)
  `ONX_ASSERT(pm_gates_open_awake, clk_i, rst_ni, !gate_open_o |-> $past(state_q) == PM_L1)
  `ONX_ASSERT(pm_aon_follows_state, clk_i, rst_ni,
              l1_o == (state_q inside {PM_L1, PM_EXIT_WAKE, PM_EXIT} && entry_q != ENTRY_L23) &&
              wake_req_o == (state_q inside {PM_EXIT_WAKE, PM_EXIT}))
  `ONX_ASSERT(pm_wake_before_exit, clk_i, rst_ni,
              state_q == PM_EXIT_WAKE && state_d == PM_EXIT |-> wake_ack_i)
  `ONX_ASSERT_KNOWN(pm_outputs_known, clk_i, rst_ni, {state_q, phy_pm_req_o, tx_block_o,
                                                      pm_tx_req_valid_o, nak_req_o, turn_off_req_o,
                                                      gate_open_o})

endmodule
