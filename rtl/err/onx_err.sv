`include "onx_assert.svh"

module onx_err
  import onx_pkg::*;
  import onx_err_pkg::*;
#(
    parameter int unsigned RECORD_DEPTH = 8
) (
    // host domain
    input logic aclk_i,
    input logic aresetn_i,
    input logic link_rst_seen_host_ni,
    input logic aon_rst_seen_host_ni,
    input logic test_mode_i,

    input  logic                       sw_trigger_i,
    input  logic [CONTAIN_REASONS-1:0] clear_i,
    input  logic                       nonfatal_enable_i,
    input  logic                       fatal_msg_enable_i,
    input  logic [  NUM_ERR_CODES-1:0] err_fatal_i,
    input  logic                       tag_err_valid_i,
    input  err_record_t                tag_err_i,
    input  logic                       note_err_valid_i,
    input  err_record_t                note_err_i,
    input  logic                       pm_pme_i,
    input  logic [               15:0] pme_requester_id_i,
    input  logic                       pme_to_ack_i,
    input  logic                       link_pm_event_i,
    output logic [CONTAIN_REASONS-1:0] contain_status_o,
    output logic                       contained_o,
    output logic                       contain_busy_o,
    output port_event_t                event_o,

    // link domain: the containment synchronizer runs on the free-running clock, everything else
    // on a clock that may be gated in L1
    input  logic link_clk_i,
    input  logic link_gclk_i,
    input  logic link_rst_ni,
    input  logic host_rst_seen_link_ni,
    output logic contain_link_o,

    input logic [NUM_ERR_CODES-1:0] link_err_fatal_i,
    input logic                     filter_err_valid_i,
    input err_record_t              filter_err_i,
    input logic                     fc_err_valid_i,
    input err_record_t              fc_err_i,
    input logic                     dll_protocol_i,
    input logic                     dl_active_i,
    input logic                     link_enabled_i,
    input logic                     phy_link_up_i,
    input logic                     stall_i,
    input logic                     bad_tlp_i,
    input logic                     bad_dllp_i,
    input logic                     replay_timeout_i,
    input logic                     replay_rollover_i,
    input logic                     msg_valid_i,
    input tlp_hdr_t                 msg_hdr_i,
    input logic                     retrain_ack_i,
    input logic                     turn_off_sent_i
);

  // Containment crosses as a four-phase handshake, because a level held for a single host cycle
  // can fall between two link clock edges. The request rises with the containment and stays up
  // until the link side has answered it, and a containment that starts while the last answer is
  // still falling waits for it.
  logic contained_next;
  logic link_req_q, link_again_q;
  logic link_ack;
  logic contained_sync;
  logic link_ack_q;

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      link_req_q   <= 1'b1;
      link_again_q <= 1'b0;
    end else begin
      link_req_q   <= link_ack ? (link_req_q && contained_next) :
                                 (link_req_q || contained_next || link_again_q);
      link_again_q <= !link_req_q && link_ack && (link_again_q || contained_next);
    end
  end

  assign contain_busy_o = contained_o || link_req_q || link_again_q;

  onx_sync #(
      .WIDTH(1),
      .RESET_VALUE(1'b1)
  ) u_contain_sync (
      .clk_i (link_clk_i),
      .rst_ni(link_rst_ni),
      .d_i   (link_req_q),
      .q_o   (contained_sync)
  );

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      link_ack_q <= 1'b0;
    end else begin
      link_ack_q <= contained_sync;
    end
  end

  onx_sync u_contain_ack_sync (
      .clk_i (aclk_i),
      .rst_ni(aresetn_i),
      .d_i   (link_ack_q),
      .q_o   (link_ack)
  );

  // the link side holds containment while the host is in reset as well
  assign contain_link_o = contained_sync || !host_rst_seen_link_ni;

  // link side
  logic link_rec_valid;
  logic link_rec_ready;
  err_record_t link_rec;
  logic summary_send;
  logic summary_busy;
  summary_t summary;
  logic [CAUSES-1:0] cause_send;
  logic [CAUSES-1:0] cause_busy;
  logic retrain_send;
  logic retrain_busy;

  onx_err_link u_link (
      .clk_i             (link_gclk_i),
      .rst_ni            (link_rst_ni),
      .contain_i         (contain_link_o),
      .err_fatal_i       (link_err_fatal_i),
      .filter_err_valid_i(filter_err_valid_i),
      .filter_err_i      (filter_err_i),
      .fc_err_valid_i    (fc_err_valid_i),
      .fc_err_i          (fc_err_i),
      .dll_protocol_i    (dll_protocol_i),
      .dl_active_i       (dl_active_i),
      .link_enabled_i    (link_enabled_i),
      .phy_link_up_i     (phy_link_up_i),
      .stall_i           (stall_i),
      .bad_tlp_i         (bad_tlp_i),
      .bad_dllp_i        (bad_dllp_i),
      .replay_timeout_i  (replay_timeout_i),
      .replay_rollover_i (replay_rollover_i),
      .msg_valid_i       (msg_valid_i),
      .msg_hdr_i         (msg_hdr_i),
      .retrain_ack_i     (retrain_ack_i),
      .turn_off_sent_i   (turn_off_sent_i),
      .rec_valid_o       (link_rec_valid),
      .rec_ready_i       (link_rec_ready),
      .rec_o             (link_rec),
      .summary_send_o    (summary_send),
      .summary_busy_i    (summary_busy),
      .summary_o         (summary),
      .cause_send_o      (cause_send),
      .cause_busy_i      (cause_busy),
      .retrain_send_o    (retrain_send),
      .retrain_busy_i    (retrain_busy)
  );

  // crossings
  logic [$clog2(RECORD_DEPTH+1)-1:0] unused_rec_free;
  logic unused_rec_peer_rst_w;
  logic unused_rec_peer_rst_r;
  logic unused_rec_last;
  logic host_rec_valid;
  logic host_rec_ready;
  err_record_t host_rec;

  onx_async_fifo #(
      .WIDTH($bits(err_record_t)),
      .DEPTH(RECORD_DEPTH)
  ) u_rec_fifo (
      .wclk_i      (link_gclk_i),
      .wrst_ni     (link_rst_ni),
      .test_mode_i (test_mode_i),
      .w_valid_i   (link_rec_valid),
      .w_ready_o   (link_rec_ready),
      .w_data_i    (link_rec),
      .w_last_i    (1'b1),
      .w_abort_i   (1'b0),
      .w_free_o    (unused_rec_free),
      .w_peer_rst_o(unused_rec_peer_rst_w),
      .rclk_i      (aclk_i),
      .rrst_ni     (aresetn_i),
      .r_valid_o   (host_rec_valid),
      .r_ready_i   (host_rec_ready),
      .r_data_o    (host_rec),
      .r_last_o    (unused_rec_last),
      .r_peer_rst_o(unused_rec_peer_rst_r)
  );

  logic summary_capture;
  logic [$bits(summary_t)-1:0] summary_host;

  onx_word_sync #(
      .WIDTH($bits(summary_t))
  ) u_summary_sync (
      .src_clk_i  (link_gclk_i),
      .src_rst_ni (link_rst_ni),
      .src_valid_i(summary_send),
      .src_busy_o (summary_busy),
      .src_data_i (summary),
      .dst_clk_i  (aclk_i),
      .dst_rst_ni (aresetn_i),
      .dst_valid_o(summary_capture),
      .dst_data_o (summary_host)
  );

  logic [CAUSES-1:0] cause;

  for (genvar c = 0; c < CAUSES; c++) begin : gen_cause
    onx_pulse_sync u_cause_sync (
        .src_clk_i  (link_gclk_i),
        .src_rst_ni (link_rst_ni),
        .src_pulse_i(cause_send[c]),
        .src_busy_o (cause_busy[c]),
        .dst_clk_i  (aclk_i),
        .dst_rst_ni (aresetn_i),
        .dst_pulse_o(cause[c])
    );
  end

  logic retrain_done;

  onx_pulse_sync u_retrain_sync (
      .src_clk_i  (link_gclk_i),
      .src_rst_ni (link_rst_ni),
      .src_pulse_i(retrain_send),
      .src_busy_o (retrain_busy),
      .dst_clk_i  (aclk_i),
      .dst_rst_ni (aresetn_i),
      .dst_pulse_o(retrain_done)
  );

  // host side
  onx_err_host u_host (
      .clk_i             (aclk_i),
      .rst_ni            (aresetn_i),
      .test_mode_i       (test_mode_i),
      .rec_valid_i       (host_rec_valid),
      .rec_ready_o       (host_rec_ready),
      .rec_i             (host_rec),
      .summary_capture_i (summary_capture),
      .summary_i         (summary_t'(summary_host)),
      .retrain_done_i    (retrain_done),
      .link_pm_event_i   (link_pm_event_i),
      .tag_err_valid_i   (tag_err_valid_i),
      .tag_err_i         (tag_err_i),
      .note_err_valid_i  (note_err_valid_i),
      .note_err_i        (note_err_i),
      .pm_pme_i          (pm_pme_i),
      .pme_requester_id_i(pme_requester_id_i),
      .pme_to_ack_i      (pme_to_ack_i),
      .event_o           (event_o)
  );

  // a record of a code set fatal on the host side contains at once
  logic host_fatal;

  assign host_fatal = (tag_err_valid_i && err_fatal_i[tag_err_i.code]) ||
      (note_err_valid_i && err_fatal_i[note_err_i.code]);

  // every trigger but the received error messages is always enabled
  logic [CONTAIN_REASONS-1:0] enable;

  always_comb begin
    enable = '1;
    enable[CONTAIN_MSG_NONFATAL] = nonfatal_enable_i;
    enable[CONTAIN_MSG_FATAL] = fatal_msg_enable_i;
  end

  onx_err_contain u_contain (
      .clk_i           (aclk_i),
      .rst_ni          (aresetn_i),
      .link_in_reset_i (!link_rst_seen_host_ni),
      .aon_in_reset_i  (!aon_rst_seen_host_ni),
      .sw_trigger_i    (sw_trigger_i),
      .enable_i        (enable),
      .clear_i         (clear_i),
      .fatal_i         (cause[CAUSE_FATAL] || host_fatal),
      .msg_nonfatal_i  (cause[CAUSE_MSG_NONFATAL]),
      .msg_fatal_i     (cause[CAUSE_MSG_FATAL]),
      .link_down_i     (cause[CAUSE_LINK_DOWN]),
      .stall_i         (cause[CAUSE_STALL]),
      .status_o        (contain_status_o),
      .contained_o     (contained_o),
      .contained_next_o(contained_next)
  );

  `ONX_ASSERT(ContainedLinkFollows, link_clk_i, link_rst_ni,
              !host_rst_seen_link_ni |-> contain_link_o)
  `ONX_ASSERT(ContainAsked, aclk_i, aresetn_i, contained_o |-> link_req_q || link_again_q)
  `ONX_ASSERT(ContainHeldUntilAnswered, aclk_i, aresetn_i, link_req_q && !link_ack |=> link_req_q)
  `ONX_ASSERT(ContainAskedWhenIdle, aclk_i, aresetn_i, $rose(link_req_q) |-> !$past(link_ack))
  `ONX_ASSERT(ContainAgainWhileFalling, aclk_i, aresetn_i, link_again_q |-> !link_req_q)
  `ONX_ASSERT(ContainAnswerFollows, link_clk_i, link_rst_ni, $rose(link_ack_q) |-> $past(contain_link_o))
  `ONX_ASSERT_KNOWN(ContainReqKnown, aclk_i, aresetn_i, {link_req_q, link_again_q})

endmodule
