`include "onx_assert.svh"

module onx_pm_aon
  import onx_pkg::*;
  import onx_pm_pkg::*;
#(
    parameter int unsigned CYCLES_PER_US = 50
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  port_aon_cfg_t        cfg_i,
    input  logic                 wake_enable_i,
    // from the link shell, synchronized
    input  logic                 l1_i,
    input  logic                 l1_pcipm_i,
    input  logic                 wake_req_i,
    input  ltr_t                 ltr_i,
    // pins, synchronized where they are inputs
    input  logic                 clkreq_n_i,
    input  logic                 clkreq_high_i,
    input  logic                 wake_n_i,
    output logic                 clkreq_n_oe_o,
    output logic                 perst_n_o,
    output logic                 wake_o,
    // to the link shell
    output logic                 wake_ack_o,
    output logic                 exit_o,
    output l1_substate_e         substate_o,
    // L1.2 residency
    input  logic                 residency_clear_i,
    output logic          [31:0] residency_o
);

  localparam int unsigned US_W = $clog2(CYCLES_PER_US);
  localparam int unsigned STAY_CYCLES = L12_STAY_US * CYCLES_PER_US;
  localparam int unsigned STAY_W = $clog2(STAY_CYCLES + 1);
  localparam int unsigned EXIT_US_W = 9;
  localparam logic [EXIT_US_W-1:0] EXIT_FLOOR_US = EXIT_US_W'(PORT_T_POWER_ON_US + PORT_COMMON_MODE_US);

  // substate enables by how L1 was entered, and the last LTR against the threshold for ASPM L1.2
  logic [LTR_NS_W-1:0] threshold_ns_q;
  logic [LTR_NS_W-1:0] snoop_ns_q;
  logic [LTR_NS_W-1:0] no_snoop_ns_q;
  logic snoop_ok_q;
  logic no_snoop_ok_q;
  logic l12_ok;
  logic l11_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_ns_q <= '0;
      snoop_ns_q <= '0;
      no_snoop_ns_q <= '0;
      snoop_ok_q <= 1'b0;
      no_snoop_ok_q <= 1'b0;
    end else begin
      threshold_ns_q <= ltr_ns(cfg_i.ltr_threshold_scale, cfg_i.ltr_threshold_value);
      snoop_ns_q <= ltr_ns(ltr_i.snoop.scale, ltr_i.snoop.value);
      no_snoop_ns_q <= ltr_ns(ltr_i.no_snoop.scale, ltr_i.no_snoop.value);
      snoop_ok_q <= !ltr_i.snoop.required || snoop_ns_q >= threshold_ns_q;
      no_snoop_ok_q <= !ltr_i.no_snoop.required || no_snoop_ns_q >= threshold_ns_q;
    end
  end

  assign l12_ok = l1_pcipm_i ? cfg_i.l12_enable : cfg_i.aspm_l12_enable && snoop_ok_q &&
      no_snoop_ok_q;
  assign l11_ok = l1_pcipm_i ? cfg_i.l11_enable : cfg_i.aspm_l11_enable;

  // L1.2 exit time: T_POWER_ON then T_COMMONMODE, neither below the port's own value
  logic [EXIT_US_W-1:0] exit_us_q;
  logic [7:0] power_on_us;
  logic [7:0] common_mode_us;

  assign power_on_us = cfg_i.t_power_on < 8'(PORT_T_POWER_ON_US) ? 8'(PORT_T_POWER_ON_US) :
      cfg_i.t_power_on;
  assign common_mode_us = cfg_i.t_common_mode < 8'(PORT_COMMON_MODE_US) ?
      8'(PORT_COMMON_MODE_US) : cfg_i.t_common_mode;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exit_us_q <= EXIT_FLOOR_US;
    end else begin
      exit_us_q <= EXIT_US_W'(power_on_us) + EXIT_US_W'(common_mode_us);
    end
  end

  // substate state machine
  aon_state_e state_q, state_d;
  logic [US_W-1:0] us_q;
  logic [EXIT_US_W-1:0] power_on_q;
  logic [STAY_W-1:0] stay_q;
  logic power_on_done;
  logic stay_done;
  logic exit_q;
  logic woken_q;
  logic ep_clkreq;

  assign ep_clkreq = !clkreq_n_i;
  assign power_on_done = power_on_q >= exit_us_q;
  assign stay_done = stay_q == STAY_W'(STAY_CYCLES);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      AON_IDLE: begin
        if (l1_i && !wake_req_i && !exit_q && !woken_q && cfg_i.l1ss_enable &&
            (l11_ok || l12_ok)) begin
          state_d = AON_RELEASE;
        end
      end
      AON_RELEASE: begin
        if (!l1_i || wake_req_i) begin
          state_d = AON_IDLE;
        end else if (!ep_clkreq || clkreq_high_i) begin
          state_d = l12_ok ? AON_L12 : AON_L11;
        end
      end
      AON_L11: begin
        if (!l1_i || wake_req_i || ep_clkreq) begin
          state_d = AON_IDLE;
        end
      end
      // the port's own exit waits out the stay and the endpoint's does not; a link that left L1
      // without an exit has no phy exit to hold back
      AON_L12: begin
        if (!l1_i) begin
          state_d = AON_IDLE;
        end else if (ep_clkreq || (wake_req_i && stay_done)) begin
          state_d = AON_POWER_ON;
        end
      end
      AON_POWER_ON: begin
        if (power_on_done || !l1_i) begin
          state_d = AON_IDLE;
        end
      end
      default: state_d = AON_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AON_IDLE;
      us_q <= '0;
      power_on_q <= '0;
      stay_q <= '0;
      exit_q <= 1'b0;
      woken_q <= 1'b0;
      clkreq_n_oe_o <= 1'b0;
      wake_ack_o <= 1'b0;
      substate_o <= L1_SUB_L10;
    end else begin
      state_q <= state_d;

      if (state_q != AON_L12) begin
        stay_q <= '0;
      end else if (!stay_done) begin
        stay_q <= stay_q + 1'b1;
      end

      // exit time in microseconds of the always-on clock
      if (state_q != AON_POWER_ON) begin
        us_q <= '0;
        power_on_q <= '0;
      end else if (us_q == US_W'(CYCLES_PER_US - 1)) begin
        us_q <= '0;
        if (!power_on_done) begin
          power_on_q <= power_on_q + 1'b1;
        end
      end else begin
        us_q <= us_q + 1'b1;
      end

      // an exit asked by the endpoint through CLKREQ# holds until the link leaves L1
      if (!l1_i) begin
        exit_q <= 1'b0;
      end else if (state_q inside {AON_L11, AON_L12} && ep_clkreq) begin
        exit_q <= 1'b1;
      end

      // L1 and wake_req fall together at the end of a port exit but can be synchronized a cycle
      // apart. The link leaves L1 after every port exit, so L1 alone is not taken as a new L1 until
      // it has been seen low.
      if (!l1_i) begin
        woken_q <= 1'b0;
      end else if (wake_req_i) begin
        woken_q <= 1'b1;
      end

      clkreq_n_oe_o <= state_d inside {AON_IDLE, AON_POWER_ON};
      wake_ack_o <= state_d == AON_IDLE && wake_req_i;
      unique case (state_d)
        AON_L11: substate_o <= L1_SUB_L11;
        AON_L12, AON_POWER_ON: substate_o <= L1_SUB_L12;
        default: substate_o <= L1_SUB_L10;
      endcase
    end
  end

  assign exit_o = exit_q;

  // L1.2 residency, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      residency_o <= '0;
    end else if (residency_clear_i) begin
      residency_o <= '0;
    end else if (state_q == AON_L12 && residency_o != '1) begin
      residency_o <= residency_o + 1'b1;
    end
  end

  // PERST# and WAKE#
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perst_n_o <= 1'b0;
      wake_o <= 1'b0;
    end else begin
      perst_n_o <= cfg_i.perst_release;
      wake_o <= wake_enable_i && !wake_n_i;
    end
  end

  // assertions
  `ONX_ASSERT(aon_released_in_substate, clk_i, rst_ni,
              state_q inside {AON_L11, AON_L12} |-> !clkreq_n_oe_o)
  `ONX_ASSERT(aon_no_release_after_wake, clk_i, rst_ni,
              woken_q |-> state_d inside {AON_IDLE, AON_L12, AON_POWER_ON})
  `ONX_ASSERT(aon_no_release_on_wake, clk_i, rst_ni,
              state_q == AON_IDLE && wake_req_i |=> state_q == AON_IDLE)
  `ONX_ASSERT(aon_wake_ack_with_clock, clk_i, rst_ni, wake_ack_o |-> clkreq_n_oe_o)
  `ONX_ASSERT(aon_l12_stay, clk_i, rst_ni,
              state_q == AON_L12 && state_d == AON_POWER_ON && !ep_clkreq |-> stay_done)
  `ONX_ASSERT(
      aon_exit_time, clk_i, rst_ni,
      state_q == AON_POWER_ON && state_d != AON_POWER_ON && l1_i |-> power_on_q >= EXIT_FLOOR_US)
  `ONX_ASSERT(aon_l12_via_power_on, clk_i, rst_ni,
              state_q == AON_L12 && state_d != AON_L12 && l1_i |-> state_d == AON_POWER_ON)
  `ONX_ASSERT_KNOWN(aon_outputs_known, clk_i, rst_ni, {clkreq_n_oe_o, perst_n_o, wake_o,
                                                       wake_ack_o, substate_o})

endmodule
