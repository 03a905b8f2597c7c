`include "onx_assert.svh"

module onx_err_host
  import onx_pkg::*;
  import onx_err_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic test_mode_i,

    // records from the link side
    input  logic        rec_valid_i,
    output logic        rec_ready_o,
    input  err_record_t rec_i,

    // merged link events, summary_i valid with summary_capture_i
    input logic     summary_capture_i,
    input summary_t summary_i,
    input logic     retrain_done_i,
    input logic     link_pm_event_i,

    // tracker records, one a cycle and never held
    input logic        tag_err_valid_i,
    input err_record_t tag_err_i,

    // inbound dispatcher records and pme messages, never held
    input logic        note_err_valid_i,
    input err_record_t note_err_i,
    input logic        pm_pme_i,
    input logic [15:0] pme_requester_id_i,
    input logic        pme_to_ack_i,

    output port_event_t event_o
);

  localparam int unsigned CODE_W = $bits(err_code_e);
  localparam int unsigned NOTE_DEPTH = 4;

  // dispatcher records wait behind tracker records; one that finds the queue full keeps its code
  logic note_valid;
  logic note_pop;
  err_record_t note;
  logic note_room;
  logic note_push;
  logic [$clog2(NOTE_DEPTH+1)-1:0] unused_note_count;
  logic [ERR_CODES-1:0] note_lost;

  assign note_push = note_err_valid_i && note_room;

  onx_fifo #(
      .WIDTH($bits(err_record_t)),
      .DEPTH(NOTE_DEPTH),
      .RAM  (1'b0)
  ) u_note_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .in_valid_i (note_push),
      .in_ready_o (note_room),
      .in_data_i  (note_err_i),
      .out_valid_o(note_valid),
      .out_ready_i(note_pop),
      .out_data_o (note),
      .count_o    (unused_note_count)
  );

  always_comb begin
    note_lost = '0;
    if (note_err_valid_i && !note_room) begin
      note_lost[note_err_i.code] = 1'b1;
    end
  end

  // a pme message takes the shared requester id field for its cycle and error messages wait
  logic pme_q;
  logic [15:0] pme_id_q;
  logic to_ack_q;
  logic retrain_q;

  // events still to be played out, one of each kind a cycle
  summary_t pending_q;
  summary_t played;
  summary_t incoming;
  summary_t pending_d;
  logic cor_now;
  logic uncor_now;
  logic uncor_fatal_now;
  logic uncor_other;
  logic lost_now;
  logic [ERR_CODES-1:0] lost_lowest;
  logic [CODE_W-1:0] lost_code;

  // an uncorrectable message of the other kind goes first, so the last one sets the source
  assign cor_now = !pme_q && (pending_q.msg_cor != '0);
  assign uncor_other = pending_q.uncor_last_fatal ? (pending_q.msg_nonfatal != '0) :
      (pending_q.msg_fatal != '0);
  assign uncor_now = !pme_q && (pending_q.msg_cor == '0) &&
      ((pending_q.msg_nonfatal != '0) || (pending_q.msg_fatal != '0));
  assign uncor_fatal_now = uncor_other ? !pending_q.uncor_last_fatal :
      pending_q.uncor_last_fatal;

  // lowest lost code
  assign lost_lowest = pending_q.lost_codes & (~pending_q.lost_codes + ERR_CODES'(1));

  always_comb begin
    lost_code = '0;
    for (int c = 0; c < ERR_CODES; c++) begin
      if (lost_lowest[c]) begin
        lost_code |= CODE_W'(c);
      end
    end
  end

  assign lost_now = !tag_err_valid_i && !note_valid && !rec_valid_i && (pending_q.lost_codes != '0);

  always_comb begin
    played = pending_q;
    for (int c = 0; c < COUNTERS; c++) begin
      if (pending_q.count[c] != '0) begin
        played.count[c] = pending_q.count[c] - COUNT_W'(1);
      end
    end
    if (cor_now) begin
      played.msg_cor = pending_q.msg_cor - MSG_COUNT_W'(1);
    end
    if (uncor_now && uncor_fatal_now) begin
      played.msg_fatal = pending_q.msg_fatal - MSG_COUNT_W'(1);
    end
    if (uncor_now && !uncor_fatal_now) begin
      played.msg_nonfatal = pending_q.msg_nonfatal - MSG_COUNT_W'(1);
    end
    played.ltr_valid = 1'b0;
    if (lost_now) begin
      played.lost_codes = pending_q.lost_codes & ~lost_lowest;
    end
  end

  always_comb begin
    incoming = summary_capture_i ? summary_i : '0;
    incoming.lost_codes |= note_lost;
  end

  assign pending_d = summary_merge(played, incoming);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      pme_q <= 1'b0;
      pme_id_q <= '0;
      to_ack_q <= 1'b0;
      retrain_q <= 1'b0;
    end else begin
      pending_q <= pending_d;
      pme_q <= pm_pme_i;
      if (pm_pme_i) begin
        pme_id_q <= pme_requester_id_i;
      end
      to_ack_q <= pme_to_ack_i;
      retrain_q <= retrain_done_i;
    end
  end

  // records: the tracker first, then the dispatcher, then the link, then codes without a header
  assign note_pop = note_valid && !tag_err_valid_i;
  assign rec_ready_o = !tag_err_valid_i && !note_valid;

  always_comb begin
    event_o = '0;
    if (tag_err_valid_i) begin
      event_o.err_valid = 1'b1;
      event_o.err = tag_err_i;
    end else if (note_valid) begin
      event_o.err_valid = 1'b1;
      event_o.err = note;
    end else if (rec_valid_i) begin
      event_o.err_valid = 1'b1;
      event_o.err = rec_i;
    end else if (lost_now) begin
      event_o.err_valid = 1'b1;
      event_o.err.code = err_code_e'(lost_code);
      event_o.err_hdr_lost = 1'b1;
    end
    event_o.bad_tlp = pending_q.count[COUNT_BAD_TLP] != '0;
    event_o.bad_dllp = pending_q.count[COUNT_BAD_DLLP] != '0;
    event_o.replay_timeout = pending_q.count[COUNT_REPLAY_TIMEOUT] != '0;
    event_o.replay_rollover = pending_q.count[COUNT_REPLAY_ROLLOVER] != '0;
    event_o.msg_err_cor = cor_now;
    event_o.msg_err_nonfatal = uncor_now && !uncor_fatal_now;
    event_o.msg_err_fatal = uncor_now && uncor_fatal_now;
    event_o.pm_pme = pme_q;
    event_o.pme_to_ack = to_ack_q;
    if (pme_q) begin
      event_o.msg_requester_id = pme_id_q;
    end else if (cor_now) begin
      event_o.msg_requester_id = pending_q.cor_id;
    end else begin
      event_o.msg_requester_id = pending_q.uncor_id;
    end
    event_o.ltr_valid = pending_q.ltr_valid;
    event_o.ltr_value = pending_q.ltr_value;
    event_o.retrain_done = retrain_q;
    event_o.link_pm_event = link_pm_event_i;
  end

  // assertions
  `ONX_ASSERT(OneIdUser, clk_i, rst_ni,
              $onehot0({event_o.msg_err_cor, event_o.msg_err_nonfatal, event_o.msg_err_fatal,
                        event_o.pm_pme}))
  `ONX_ASSERT(RecordTakenWhenShown, clk_i, rst_ni,
              rec_valid_i && !tag_err_valid_i && !note_valid |-> rec_ready_o)
  `ONX_ASSERT(LostCodeValid, clk_i, rst_ni, lost_now |-> lost_code != CODE_W'(ERR_NONE))
  `ONX_ASSERT(LostOneHot, clk_i, rst_ni, $onehot0(lost_lowest))
  `ONX_ASSERT_KNOWN(EventKnown, clk_i, rst_ni, event_o)

endmodule
