`include "onx_assert.svh"

module onx_pm_msg
  import onx_pkg::*;
#(
    parameter int unsigned BLOCK_CYCLES = 4,
    parameter int unsigned STAMP_W = 7
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic          [         15:0] root_port_id_i,
    input  dl_state_e                     dl_state_i,
    // requests from the link shell
    input  logic                          nak_req_i,
    input  logic                          turn_off_req_i,
    input  logic                          turn_off_mark_i,
    output logic                          msg_start_o,
    output msg_code_e                     msg_code_o,
    output logic                          msg_done_o,
    // posted position on the link side
    input  logic                          restart_i,
    input  logic          [  STAMP_W-1:0] p_count_i,
    input  logic          [  STAMP_W-1:0] p_retired_i,
    input  logic                          p_retire_i,
    output logic                          p_hold_o,
    output logic                          arb_block_o,
    // outbound arbiter
    input  logic                          arb_valid_i,
    output logic                          arb_ready_o,
    input  link_beat_t                    arb_beat_i,
    input  logic          [      LEN_W:0] arb_dws_i,
    input  logic                          arb_abort_i,
    input  logic                          arb_commit_valid_i,
    input  credit_class_e                 arb_commit_cls_i,
    input  logic          [FC_DATA_W-1:0] arb_commit_data_i,
    input  logic          [ FC_HDR_W-1:0] p_hdr_avail_i,
    // data link layer and flow control
    output logic                          tl_tx_valid_o,
    input  logic                          tl_tx_ready_i,
    output link_beat_t                    tl_tx_beat_o,
    output logic          [      LEN_W:0] tl_tx_dws_o,
    output logic                          tl_tx_abort_o,
    output logic                          commit_valid_o,
    output credit_class_e                 commit_cls_o,
    output logic          [FC_DATA_W-1:0] commit_data_o
);

  localparam int unsigned BLOCK_W = $clog2(BLOCK_CYCLES + 1);
  localparam int unsigned MSG_DWS = 4;

  // The bursts published and not yet retired when a turn-off request is marked are counted down as
  // they retire. A retire in the marking cycle is one of them. It is left out of the hold in that
  // cycle, because the hold gates the arbiter's commit and would close a loop.
  logic [STAMP_W-1:0] ahead;
  logic [STAMP_W-1:0] remaining_q;
  logic turn_off_ready;

  assign ahead = p_count_i - p_retired_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
    end else if (restart_i) begin
      remaining_q <= '0;
    end else if (turn_off_mark_i) begin
      remaining_q <= ahead - STAMP_W'(p_retire_i);
    end else if (remaining_q != '0) begin
      remaining_q <= remaining_q - STAMP_W'(p_retire_i);
    end
  end

  // Once its position is reached the message is the next posted TLP, so later posted heads are
  // held from then on. Non-posted requests and completions still pass while credits are withheld.
  assign turn_off_ready = turn_off_req_i && (turn_off_mark_i ? ahead == '0 : remaining_q == '0);
  assign p_hold_o = turn_off_ready;

  // The whole arbiter is held once a message may go and a posted header credit is shown, and a
  // tlp it committed before the hold goes first.
  logic want;
  msg_code_e start_code;
  logic [BLOCK_W-1:0] block_q;
  logic hold_q;
  logic arb_mid_q;
  logic send_q;
  logic start;

  assign want = nak_req_i || turn_off_ready;
  assign start_code = nak_req_i ? MSG_PM_ACTIVE_NAK : MSG_PME_TURN_OFF;
  assign arb_block_o = want && (hold_q || p_hdr_avail_i != '0);
  assign start = want && !send_q && block_q == BLOCK_W'(BLOCK_CYCLES) && !arb_mid_q &&
      !arb_valid_i && p_hdr_avail_i != '0 && dl_state_i == DL_ACTIVE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= '0;
      hold_q <= 1'b0;
      arb_mid_q <= 1'b0;
      send_q <= 1'b0;
    end else begin
      if (!want || msg_done_o) begin
        block_q <= '0;
        hold_q  <= 1'b0;
      end else begin
        hold_q <= arb_block_o;
        if (arb_block_o && block_q != BLOCK_W'(BLOCK_CYCLES)) begin
          block_q <= block_q + 1'b1;
        end
      end
      if (arb_valid_i && arb_ready_o) begin
        arb_mid_q <= !arb_beat_i.eop;
      end
      if (start) begin
        send_q <= 1'b1;
      end else if (tl_tx_ready_i || dl_state_i != DL_ACTIVE) begin
        send_q <= 1'b0;
      end
    end
  end

  assign msg_done_o = send_q && (tl_tx_ready_i || dl_state_i != DL_ACTIVE);

  // the code is taken with the message and reported with its start and done
  msg_code_e code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q <= MSG_PM_ACTIVE_NAK;
    end else if (start) begin
      code_q <= start_code;
    end
  end

  assign msg_start_o = start;
  assign msg_code_o  = send_q ? code_q : start_code;

  // message tlp: 4-dword header, no data, local or broadcast routing
  tlp_dw0_t   dw0;
  msg_dw1_t   dw1;
  link_beat_t msg_beat;

  always_comb begin
    dw0 = '0;
    dw0.fmt = FMT_4DW;
    dw0.tlp_type = code_q == MSG_PME_TURN_OFF ? TYPE_MSG_BC : TYPE_MSG_LOC;
    dw1 = '{requester_id: root_port_id_i, tag: 8'h00, code: code_q};
    msg_beat = '0;
    msg_beat.sop = 1'b1;
    msg_beat.eop = 1'b1;
    msg_beat.last_dws = LINK_DWS_W'(MSG_DWS);
    msg_beat.data[DW_W-1:0] = dw_swap(dw0);
    msg_beat.data[DW_W+:DW_W] = dw_swap(dw1);
  end

  // output mux
  assign tl_tx_valid_o = send_q || arb_valid_i;
  assign arb_ready_o = !send_q && tl_tx_ready_i;
  assign tl_tx_beat_o = send_q ? msg_beat : arb_beat_i;
  assign tl_tx_dws_o = send_q ? (LEN_W + 1)'(MSG_DWS) : arb_dws_i;
  assign tl_tx_abort_o = !send_q && arb_abort_i;

  // posted header credit for the message
  assign commit_valid_o = arb_commit_valid_i || start;
  assign commit_cls_o = start ? CLASS_P : arb_commit_cls_i;
  assign commit_data_o = start ? '0 : arb_commit_data_i;

  // assertions
  `ONX_ASSERT(msg_no_commit_race, clk_i, rst_ni, !(start && arb_commit_valid_i))
  `ONX_ASSERT(msg_between_tlps, clk_i, rst_ni, start |-> !arb_mid_q)
  `ONX_ASSERT(msg_after_hold, clk_i, rst_ni, start |-> hold_q)
  `ONX_ASSERT(msg_ahead_in_range, clk_i, rst_ni, turn_off_mark_i |-> !ahead[STAMP_W-1])
  `ONX_ASSERT(msg_retire_counted, clk_i, rst_ni, turn_off_mark_i && p_retire_i |-> ahead != '0)
  `ONX_ASSERT(msg_posted_held, clk_i, rst_ni,
              p_hold_o |=> !(arb_commit_valid_i && arb_commit_cls_i == CLASS_P))
  `ONX_ASSERT(msg_code_held, clk_i, rst_ni,
              send_q && !msg_done_o |=> send_q && $stable(code_q) && msg_code_o == code_q)
  `ONX_ASSERT(msg_beat_held, clk_i, rst_ni,
              send_q && !tl_tx_ready_i && dl_state_i == DL_ACTIVE |=> send_q && $stable(code_q))
  `ONX_ASSERT_KNOWN(msg_outputs_known, clk_i, rst_ni, {tl_tx_valid_o, arb_ready_o, commit_valid_o,
                                                       msg_done_o, msg_start_o, p_hold_o})

endmodule
