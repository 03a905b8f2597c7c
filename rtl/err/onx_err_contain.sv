`include "onx_assert.svh"

module onx_err_contain
  import onx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // other domains in reset, seen in the host domain
    input logic link_in_reset_i,
    input logic aon_in_reset_i,

    // software
    input logic                       sw_trigger_i,
    input logic [CONTAIN_REASONS-1:0] enable_i,
    input logic [CONTAIN_REASONS-1:0] clear_i,

    // causes, host-domain pulses
    input logic fatal_i,
    input logic msg_nonfatal_i,
    input logic msg_fatal_i,
    input logic link_down_i,
    input logic stall_i,

    output logic [CONTAIN_REASONS-1:0] status_o,
    output logic                       contained_o,
    output logic                       contained_next_o
);

  logic [CONTAIN_REASONS-1:0] trigger;
  logic [CONTAIN_REASONS-1:0] set;
  logic [CONTAIN_REASONS-1:0] status_d;
  logic [CONTAIN_REASONS-1:0] status_q;
  logic contained_q;

  always_comb begin
    trigger = '0;
    trigger[CONTAIN_SOFTWARE] = sw_trigger_i;
    trigger[CONTAIN_FATAL] = fatal_i;
    trigger[CONTAIN_MSG_NONFATAL] = msg_nonfatal_i;
    trigger[CONTAIN_LINK_DOWN] = link_down_i || aon_in_reset_i;
    trigger[CONTAIN_LINK_RESET] = link_in_reset_i;
    trigger[CONTAIN_STALL] = stall_i;
    trigger[CONTAIN_MSG_FATAL] = msg_fatal_i;
  end

  assign set = trigger & enable_i;

  // a trigger in the same cycle as its clear wins
  assign status_d = (status_q & ~clear_i) | set;

  // The port leaves host reset contained. The summary has a flop of its own because it crosses to
  // the link side.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= CONTAIN_REASONS'(1) << CONTAIN_HOST_RESET;
      contained_q <= 1'b1;
    end else begin
      status_q <= status_d;
      contained_q <= |status_d;
    end
  end

  assign status_o = status_q;
  assign contained_o = contained_q;
  assign contained_next_o = |status_d;

  // assertions
  `ONX_ASSERT(HeldInLinkReset, clk_i, rst_ni,
              link_in_reset_i && enable_i[CONTAIN_LINK_RESET] |=> status_q[CONTAIN_LINK_RESET])
  `ONX_ASSERT(HeldInAonReset, clk_i, rst_ni,
              aon_in_reset_i && enable_i[CONTAIN_LINK_DOWN] |=> status_q[CONTAIN_LINK_DOWN])
  `ONX_ASSERT(TriggerContains, clk_i, rst_ni, (|set) |=> contained_o)
  `ONX_ASSERT(ClearOnlyBySoftware, clk_i, rst_ni,
              $fell(contained_o) |-> $past(clear_i != '0))
  `ONX_ASSERT(ContainedIsStatus, clk_i, rst_ni, contained_o == (|status_q))
  `ONX_ASSERT_KNOWN(StatusKnown, clk_i, rst_ni, status_q)

endmodule
