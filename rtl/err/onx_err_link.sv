`include "onx_assert.svh"

module onx_err_link
  import onx_pkg::*;
  import onx_err_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // containment, synchronized
    input logic contain_i,

    // error records, and the codes that are fatal
    input logic [NUM_ERR_CODES-1:0] err_fatal_i,
    input logic        filter_err_valid_i,
    input err_record_t filter_err_i,
    input logic        fc_err_valid_i,
    input err_record_t fc_err_i,
    input logic        dll_protocol_i,

    // link state and events
    input logic     dl_active_i,
    input logic     link_enabled_i,
    input logic     phy_link_up_i,
    input logic     stall_i,
    input logic     bad_tlp_i,
    input logic     bad_dllp_i,
    input logic     replay_timeout_i,
    input logic     replay_rollover_i,
    input logic     msg_valid_i,
    input tlp_hdr_t msg_hdr_i,
    input logic     retrain_ack_i,
    input logic     turn_off_sent_i,

    // record crossing
    output logic        rec_valid_o,
    input  logic        rec_ready_i,
    output err_record_t rec_o,

    // merged events, sent by handshake
    output logic     summary_send_o,
    input  logic     summary_busy_i,
    output summary_t summary_o,

    // containment causes, one handshake each
    output logic [CAUSES-1:0] cause_send_o,
    input  logic [CAUSES-1:0] cause_busy_i,

    // retrain completions, by handshake
    output logic retrain_send_o,
    input  logic retrain_busy_i
);

  localparam int unsigned SOURCES = 4;
  localparam int unsigned SOURCE_W = 2;
  localparam int unsigned SOURCE_DEPTH = 2;

  typedef enum logic [SOURCE_W-1:0] {
    SOURCE_FILTER = 2'd0,
    SOURCE_FC     = 2'd1,
    SOURCE_DLL    = 2'd2,
    SOURCE_DOWN   = 2'd3
  } source_e;

  // A drop of an active link that is not contained is a surprise down. A link that software disables
  // is not, because the disable clears up_q before the phy drops the link.
  logic up_q;
  logic link_down;
  logic surprise_down;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q <= 1'b0;
    end else begin
      up_q <= dl_active_i && link_enabled_i && phy_link_up_i && !contain_i;
    end
  end

  assign link_down = up_q && !phy_link_up_i && !contain_i;

  // The first data link down after a PME_Turn_Off is the power-down that the message announced. It
  // still contains the port but logs no error.
  logic turn_off_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_off_q <= 1'b0;
    end else if (turn_off_sent_i) begin
      turn_off_q <= 1'b1;
    end else if (!dl_active_i) begin
      turn_off_q <= 1'b0;
    end
  end

  assign surprise_down = link_down && !turn_off_q;

  // received messages
  msg_dw1_t msg_dw1;
  logic msg_cor;
  logic msg_nonfatal;
  logic msg_fatal;
  logic msg_ltr;

  assign msg_dw1 = msg_dw1_t'(msg_hdr_i[1]);
  assign msg_cor = msg_valid_i && (msg_dw1.code == MSG_ERR_COR);
  assign msg_nonfatal = msg_valid_i && (msg_dw1.code == MSG_ERR_NONFATAL);
  assign msg_fatal = msg_valid_i && (msg_dw1.code == MSG_ERR_FATAL);
  assign msg_ltr = msg_valid_i && (msg_dw1.code == MSG_LTR);

  logic unused_msg;
  assign unused_msg = ^{msg_hdr_i[2], msg_hdr_i[0], msg_dw1.tag};

  // containment causes
  logic [CAUSES-1:0] cause_event;
  logic [CAUSES-1:0] cause_pending_q;
  logic [CAUSES-1:0] cause_want;

  always_comb begin
    cause_event = '0;
    cause_event[CAUSE_FATAL] = (filter_err_valid_i && err_fatal_i[filter_err_i.code]) ||
        (fc_err_valid_i && err_fatal_i[fc_err_i.code]) ||
        (dll_protocol_i && err_fatal_i[ERR_DLL_PROTOCOL]) ||
        (surprise_down && err_fatal_i[ERR_SURPRISE_DOWN]);
    cause_event[CAUSE_LINK_DOWN] = link_down;
    cause_event[CAUSE_STALL] = stall_i;
    cause_event[CAUSE_MSG_NONFATAL] = msg_nonfatal;
    cause_event[CAUSE_MSG_FATAL] = msg_fatal;
  end

  // a cause raised while its handshake is busy waits and merges with later ones, which is enough
  // because the host status is sticky
  assign cause_want = cause_pending_q | cause_event;
  assign cause_send_o = cause_want & ~cause_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_pending_q <= '0;
    end else begin
      cause_pending_q <= cause_want & cause_busy_i;
    end
  end

  // retrain completions merge while the handshake is busy
  logic retrain_ack_q;
  logic retrain_pending_q;
  logic retrain_want;

  assign retrain_want = retrain_pending_q || (retrain_ack_i && !retrain_ack_q);
  assign retrain_send_o = retrain_want && !retrain_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retrain_ack_q <= 1'b0;
      retrain_pending_q <= 1'b0;
    end else begin
      retrain_ack_q <= retrain_ack_i;
      retrain_pending_q <= retrain_want && retrain_busy_i;
    end
  end

  // the filter and onx_fc each keep two records, so that a record from each in the same cycle and
  // a third behind them are all kept
  logic [SOURCES-1:0] source_valid;
  logic [SOURCES-1:0] source_pop;
  err_record_t source_rec[SOURCES];
  logic dll_pending_q;
  logic down_pending_q;
  logic [1:0] in_valid;
  err_record_t in_rec[2];
  logic [1:0] in_lost;

  assign in_valid = {fc_err_valid_i, filter_err_valid_i};
  assign in_rec[0] = filter_err_i;
  assign in_rec[1] = fc_err_i;

  for (genvar s = 0; s < 2; s++) begin : gen_buffer
    err_record_t entry_q[SOURCE_DEPTH];
    logic [1:0] count_q;
    logic [1:0] kept;
    logic accept;

    assign kept = count_q - 2'(source_pop[s]);
    assign accept = in_valid[s] && (kept < 2'(SOURCE_DEPTH));
    assign in_lost[s] = in_valid[s] && !accept;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else begin
        count_q <= kept + 2'(accept);
      end
    end

    always_ff @(posedge clk_i) begin
      if (source_pop[s]) begin
        entry_q[0] <= entry_q[1];
      end
      if (accept) begin
        entry_q[kept[0]] <= in_rec[s];
      end
    end

    assign source_valid[s] = count_q != '0;
    assign source_rec[s] = entry_q[0];

    `ONX_ASSERT(BufferBound, clk_i, rst_ni, count_q <= 2'(SOURCE_DEPTH))
  end

  // a second code-only record while the first waits is identical and merges with it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dll_pending_q  <= 1'b0;
      down_pending_q <= 1'b0;
    end else begin
      dll_pending_q  <= (dll_pending_q && !source_pop[SOURCE_DLL]) || dll_protocol_i;
      down_pending_q <= (down_pending_q && !source_pop[SOURCE_DOWN]) || surprise_down;
    end
  end

  assign source_valid[SOURCE_DLL] = dll_pending_q;
  assign source_valid[SOURCE_DOWN] = down_pending_q;
  assign source_rec[SOURCE_DLL] = '{code: ERR_DLL_PROTOCOL, hdr: '0};
  assign source_rec[SOURCE_DOWN] = '{code: ERR_SURPRISE_DOWN, hdr: '0};

  // round robin onto the crossing, one record a cycle
  logic [SOURCE_W-1:0] next_q;
  logic [SOURCE_W-1:0] grant;
  logic any;

  always_comb begin
    grant = next_q;
    any = 1'b0;
    for (int unsigned i = 0; i < SOURCES; i++) begin
      if (!any && source_valid[SOURCE_W'(next_q + SOURCE_W'(i))]) begin
        any = 1'b1;
        grant = SOURCE_W'(next_q + SOURCE_W'(i));
      end
    end
  end

  assign rec_valid_o = any;
  assign rec_o = source_rec[grant];

  always_comb begin
    source_pop = '0;
    source_pop[grant] = any && rec_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else if (any && rec_ready_i) begin
      next_q <= grant + SOURCE_W'(1);
    end
  end

  // a record that finds its source full keeps only its code
  logic [ERR_CODES-1:0] lost_codes;

  always_comb begin
    lost_codes = '0;
    if (in_lost[0]) begin
      lost_codes[filter_err_i.code] = 1'b1;
    end
    if (in_lost[1]) begin
      lost_codes[fc_err_i.code] = 1'b1;
    end
  end

  // events of this cycle
  summary_t fresh;
  logic fresh_any;

  always_comb begin
    fresh = '0;
    fresh.count[COUNT_BAD_TLP] = COUNT_W'(bad_tlp_i);
    fresh.count[COUNT_BAD_DLLP] = COUNT_W'(bad_dllp_i);
    fresh.count[COUNT_REPLAY_TIMEOUT] = COUNT_W'(replay_timeout_i);
    fresh.count[COUNT_REPLAY_ROLLOVER] = COUNT_W'(replay_rollover_i);
    fresh.msg_cor = MSG_COUNT_W'(msg_cor);
    fresh.msg_nonfatal = MSG_COUNT_W'(msg_nonfatal);
    fresh.msg_fatal = MSG_COUNT_W'(msg_fatal);
    fresh.uncor_last_fatal = msg_fatal;
    fresh.cor_id = msg_dw1.requester_id;
    fresh.uncor_id = msg_dw1.requester_id;
    fresh.ltr_valid = msg_ltr;
    fresh.ltr_value = msg_hdr_i[3];
    fresh.lost_codes = lost_codes;
  end

  assign fresh_any = bad_tlp_i || bad_dllp_i || replay_timeout_i || replay_rollover_i ||
      msg_cor || msg_nonfatal || msg_fatal || msg_ltr || (lost_codes != '0);

  // merged events wait here while the handshake is busy
  summary_t acc_q;
  logic acc_valid_q;
  summary_t merged;

  assign merged = summary_merge(acc_q, fresh);
  assign summary_send_o = (acc_valid_q || fresh_any) && !summary_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
      acc_valid_q <= 1'b0;
    end else if (summary_send_o) begin
      acc_q <= '0;
      acc_valid_q <= 1'b0;
    end else if (fresh_any) begin
      acc_q <= merged;
      acc_valid_q <= 1'b1;
    end
  end

  assign summary_o = merged;

  // assertions
  `ONX_ASSERT(AccEmptyWhenIdle, clk_i, rst_ni, !acc_valid_q |-> (acc_q == '0))
  `ONX_ASSERT(CauseSendsWhenIdle, clk_i, rst_ni, (cause_send_o & cause_busy_i) == '0)
  `ONX_ASSERT(RecordHeld, clk_i, rst_ni, rec_valid_o && !rec_ready_i |=> rec_valid_o)
  `ONX_ASSERT(DisabledSourceNeverPops, clk_i, rst_ni, (source_pop & ~source_valid) == '0)
  `ONX_ASSERT_KNOWN(RecValidKnown, clk_i, rst_ni, rec_valid_o)
  `ONX_ASSERT_KNOWN(SendKnown, clk_i, rst_ni, {summary_send_o, cause_send_o, retrain_send_o})

endmodule
