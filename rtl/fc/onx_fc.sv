`include "onx_assert.svh"

module onx_fc
  import onx_pkg::*;
#(
    parameter int unsigned PH_CREDITS = RX_PH_CREDITS,
    parameter int unsigned PD_CREDITS = RX_PD_CREDITS,
    parameter int unsigned NPH_CREDITS = RX_NPH_CREDITS,
    parameter int unsigned HDR_THRESHOLD = 8,
    parameter int unsigned DATA_THRESHOLD = 64,
    parameter int unsigned DATA_LOW = 32,
    parameter int unsigned UPDATE_PERIOD = 8192,
    parameter int unsigned INIT_PERIOD = 64
) (
    input  logic                                         link_clk_i,
    input  logic                                         link_rst_ni,
    // data link layer
    input  dl_state_e                                    dl_state_i,
    output logic                                         fc_init_done_o,
    input  logic                                         fc_dllp_valid_i,
    input  fc_dllp_t                                     fc_dllp_i,
    input  logic                                         rx_tlp_i,
    output logic                                         fc_tx_req_valid_o,
    input  logic                                         fc_tx_req_ready_i,
    output dllp_t                                        fc_tx_req_o,
    // power management: advertise every freed credit now, and whether any is still owed
    input  logic                                         pm_flush_i,
    output logic                                         update_owed_o,
    // receive credits, from the receive filter and the inbound queues
    input  logic                                         rx_consume_valid_i,
    input  credit_class_e                                rx_consume_cls_i,
    input  logic          [FC_DATA_W-1:0]                rx_consume_data_i,
    input  logic                                         rx_refund_valid_i,
    input  credit_class_e                                rx_refund_cls_i,
    input  logic          [FC_DATA_W-1:0]                rx_refund_data_i,
    input  logic                                         rx_free_valid_i,
    input  credit_class_e                                rx_free_cls_i,
    input  logic          [FC_DATA_W-1:0]                rx_free_data_i,
    input  logic                                         ret_p_hdr_i,
    input  logic          [FC_DATA_W-1:0]                ret_p_data_i,
    input  logic                                         ret_np_hdr_i,
    input  logic                                         rx_flush_i,
    output logic          [ FC_HDR_W-1:0]                rx_p_hdr_avail_o,
    output logic          [FC_DATA_W-1:0]                rx_p_data_avail_o,
    output logic          [ FC_HDR_W-1:0]                rx_np_hdr_avail_o,
    // transmit credits, for the outbound arbiter
    output logic          [          2:0][ FC_HDR_W-1:0] tx_hdr_avail_o,
    output logic          [          2:0][FC_DATA_W-1:0] tx_data_avail_o,
    input  logic                                         tx_commit_valid_i,
    input  credit_class_e                                tx_commit_cls_i,
    input  logic          [FC_DATA_W-1:0]                tx_commit_data_i,
    input  logic                                         tx_nullify_valid_i,
    input  tlp_dw0_t                                     tx_nullify_hdr_i,
    // flow control protocol errors
    output logic                                         err_valid_o,
    output err_record_t                                  err_o
);

  localparam int unsigned CLASSES = 3;
  localparam int unsigned PERIOD_W = $clog2(UPDATE_PERIOD);
  localparam int unsigned GAP_W = $clog2(INIT_PERIOD + 1);

  typedef enum logic [2:0] {
    FC_IDLE,
    FC_WAIT,
    FC_INIT1,
    FC_INIT2,
    FC_DONE
  } fc_state_e;

  fc_state_e state_q, state_d;
  logic link_down, load_rx, all_idle;
  logic [CLASSES-1:0] recorded_q;
  logic dllp_in, dllp_init, dllp_init2, dllp_update;

  // initialization
  assign link_down = dl_state_i == DL_INACTIVE;
  assign dllp_in = fc_dllp_valid_i;
  assign dllp_init = dllp_in && !fc_dllp_i.update;
  assign dllp_init2 = dllp_init && fc_dllp_i.init2;
  // A partner that finished first sends only UpdateFC, so one ends FC_INIT2 as an InitFC2 does.
  assign dllp_update = dllp_in && fc_dllp_i.update && (state_q inside {FC_INIT2, FC_DONE});

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      FC_IDLE:  if (dl_state_i == DL_INIT) state_d = FC_WAIT;
      FC_WAIT:  if (all_idle) state_d = FC_INIT1;
      FC_INIT1: if (recorded_q == '1) state_d = FC_INIT2;
      FC_INIT2: if (dllp_init2 || dllp_update || rx_tlp_i) state_d = FC_DONE;
      FC_DONE:  state_d = FC_DONE;
      default:  state_d = FC_IDLE;
    endcase
    if (link_down) begin
      state_d = FC_IDLE;
    end
  end

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      state_q    <= FC_IDLE;
      recorded_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q != FC_INIT1) begin
        recorded_q <= '0;
      end else if (dllp_init) begin
        recorded_q[fc_dllp_i.cls] <= 1'b1;
      end
    end
  end

  assign load_rx = (state_q == FC_WAIT) && all_idle;
  assign fc_init_done_o = state_q == FC_DONE;

  // receive credits
  logic [FC_HDR_W-1:0] ph_consume, ph_refund, ph_free, nph_consume, nph_refund, nph_free;
  logic [FC_DATA_W-1:0] pd_consume, pd_refund, pd_free;
  logic [FC_HDR_W-1:0] ph_alloc, ph_freed, nph_alloc, nph_freed;
  logic [FC_DATA_W-1:0] pd_alloc, pd_freed;
  logic ph_idle, pd_idle, nph_idle;
  logic p_sent, np_sent;
  logic [ FC_HDR_W-1:0] sent_hdr;
  logic [FC_DATA_W-1:0] sent_data;

  // the admission is late and the amounts early, so the counters take them apart
  logic p_consume, np_consume;

  assign p_consume = rx_consume_valid_i && rx_consume_cls_i == CLASS_P;
  assign np_consume = rx_consume_valid_i && rx_consume_cls_i == CLASS_NP;
  assign ph_consume = FC_HDR_W'(1);
  assign pd_consume = rx_consume_data_i;
  assign nph_consume = FC_HDR_W'(1);
  assign ph_refund = FC_HDR_W'(rx_refund_valid_i && rx_refund_cls_i == CLASS_P);
  assign pd_refund = (rx_refund_valid_i && rx_refund_cls_i == CLASS_P) ? rx_refund_data_i : '0;
  assign nph_refund = FC_HDR_W'(rx_refund_valid_i && rx_refund_cls_i == CLASS_NP);
  assign ph_free = FC_HDR_W'(rx_free_valid_i && rx_free_cls_i == CLASS_P) + FC_HDR_W'(ret_p_hdr_i);
  assign pd_free = ((rx_free_valid_i && rx_free_cls_i == CLASS_P) ? rx_free_data_i : '0) +
                   ret_p_data_i;
  assign nph_free = FC_HDR_W'(rx_free_valid_i && rx_free_cls_i == CLASS_NP) +
                    FC_HDR_W'(ret_np_hdr_i);

  onx_fc_rx_count #(
      .WIDTH(FC_HDR_W),
      .CAP  (PH_CREDITS)
  ) u_ph (
      .clk_i          (link_clk_i),
      .rst_ni         (link_rst_ni),
      .link_down_i    (link_down),
      .init_i         (load_rx),
      .consume_valid_i(p_consume),
      .consume_i      (ph_consume),
      .refund_i       (ph_refund),
      .free_i         (ph_free),
      .flush_i        (rx_flush_i),
      .sent_i         (p_sent),
      .sent_value_i   (sent_hdr),
      .avail_o        (rx_p_hdr_avail_o),
      .alloc_o        (ph_alloc),
      .freed_o        (ph_freed),
      .idle_o         (ph_idle)
  );

  onx_fc_rx_count #(
      .WIDTH(FC_DATA_W),
      .CAP  (PD_CREDITS)
  ) u_pd (
      .clk_i          (link_clk_i),
      .rst_ni         (link_rst_ni),
      .link_down_i    (link_down),
      .init_i         (load_rx),
      .consume_valid_i(p_consume),
      .consume_i      (pd_consume),
      .refund_i       (pd_refund),
      .free_i         (pd_free),
      .flush_i        (rx_flush_i),
      .sent_i         (p_sent),
      .sent_value_i   (sent_data),
      .avail_o        (rx_p_data_avail_o),
      .alloc_o        (pd_alloc),
      .freed_o        (pd_freed),
      .idle_o         (pd_idle)
  );

  onx_fc_rx_count #(
      .WIDTH(FC_HDR_W),
      .CAP  (NPH_CREDITS)
  ) u_nph (
      .clk_i          (link_clk_i),
      .rst_ni         (link_rst_ni),
      .link_down_i    (link_down),
      .init_i         (load_rx),
      .consume_valid_i(np_consume),
      .consume_i      (nph_consume),
      .refund_i       (nph_refund),
      .free_i         (nph_free),
      .flush_i        (rx_flush_i),
      .sent_i         (np_sent),
      .sent_value_i   (sent_hdr),
      .avail_o        (rx_np_hdr_avail_o),
      .alloc_o        (nph_alloc),
      .freed_o        (nph_freed),
      .idle_o         (nph_idle)
  );

  assign all_idle = ph_idle && pd_idle && nph_idle;

  // UpdateFC policy: enough freed, a class that ran out got something back, or the timer
  credit_class_e req_cls_q;
  logic req_update_q;
  logic [PERIOD_W-1:0] period_q;
  logic p_due_q, np_due_q, p_starved_q, np_starved_q;
  logic p_low, np_low, p_want, np_want, p_queued, np_queued;
  logic p_many_q, p_any_q, np_many_q, np_any_q, p_sent_q, np_sent_q;

  assign p_low = (rx_p_hdr_avail_o == '0) || (rx_p_data_avail_o < FC_DATA_W'(DATA_LOW));
  assign np_low = rx_np_hdr_avail_o == '0;
  // a class with an UpdateFC already waiting to go gets no second one until its values are sent
  assign p_queued = fc_tx_req_valid_o && req_update_q && (req_cls_q == CLASS_P);
  assign np_queued = fc_tx_req_valid_o && req_update_q && (req_cls_q == CLASS_NP);
  // The freed counts are compared a cycle ahead. Right after a send they are stale, so the class
  // waits that cycle rather than send the same values again.
  assign p_want = (state_q == FC_DONE) && !p_queued && !p_sent_q &&
                  (p_due_q || p_many_q || ((p_starved_q || pm_flush_i) && p_any_q));
  assign np_want = (state_q == FC_DONE) && !np_queued && !np_sent_q &&
                   (np_due_q || np_many_q || ((np_starved_q || pm_flush_i) && np_any_q));

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      p_many_q  <= 1'b0;
      p_any_q   <= 1'b0;
      np_many_q <= 1'b0;
      np_any_q  <= 1'b0;
      p_sent_q  <= 1'b0;
      np_sent_q <= 1'b0;
    end else begin
      p_many_q <= (ph_freed >= FC_HDR_W'(HDR_THRESHOLD)) ||
                  (pd_freed >= FC_DATA_W'(DATA_THRESHOLD));
      p_any_q <= (ph_freed != '0) || (pd_freed != '0);
      np_many_q <= nph_freed >= FC_HDR_W'(HDR_THRESHOLD);
      np_any_q <= nph_freed != '0;
      p_sent_q <= p_sent;
      np_sent_q <= np_sent;
    end
  end

  // credits freed but not yet advertised, or an UpdateFC not yet taken
  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      update_owed_o <= 1'b0;
    end else begin
      update_owed_o <= (state_q == FC_DONE) &&
                       (ph_freed != '0 || pd_freed != '0 || nph_freed != '0 || fc_tx_req_valid_o);
    end
  end

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      period_q     <= '0;
      p_due_q      <= 1'b0;
      np_due_q     <= 1'b0;
      p_starved_q  <= 1'b0;
      np_starved_q <= 1'b0;
    end else if (state_q != FC_DONE) begin
      period_q     <= '0;
      p_due_q      <= 1'b0;
      np_due_q     <= 1'b0;
      p_starved_q  <= 1'b0;
      np_starved_q <= 1'b0;
    end else begin
      period_q     <= (period_q == PERIOD_W'(UPDATE_PERIOD - 1)) ? '0 : period_q + PERIOD_W'(1);
      // the refresh waits out an L1 handshake, whose flush has just sent every class
      p_due_q      <= (p_due_q && !p_sent) || (period_q == '0 && !pm_flush_i);
      np_due_q     <= (np_due_q && !np_sent) || (period_q == '0 && !pm_flush_i);
      p_starved_q  <= (p_starved_q && !p_sent) || p_low;
      np_starved_q <= (np_starved_q && !np_sent) || np_low;
    end
  end

  // DLLP requests: InitFC sequences during initialization, UpdateFC after
  logic [1:0] seq_q;
  logic [GAP_W-1:0] gap_q;
  logic req_fire, pick_np_q;
  dllp_t next_dllp;
  logic next_valid, next_update;
  credit_class_e next_cls;

  function automatic dllp_t fc_dllp(input logic [7:0] kind, input logic [FC_HDR_W-1:0] hdr_fc,
                                    input logic [FC_DATA_W-1:0] data_fc);
    dllp_t value;
    value = '0;
    value[31:24] = kind;
    value[21:14] = hdr_fc;
    value[11:0] = data_fc;
    return value;
  endfunction

  always_comb begin
    next_valid = 1'b0;
    next_update = 1'b0;
    next_cls = CLASS_P;
    next_dllp = '0;
    if ((state_q == FC_INIT1 || state_q == FC_INIT2) && gap_q == '0) begin
      next_valid = 1'b1;
      next_cls   = credit_class_e'(seq_q);
      unique case ({
        state_q == FC_INIT2, seq_q
      })
        3'b000:  next_dllp = fc_dllp(DLLP_INITFC1_P, FC_HDR_W'(PH_CREDITS), FC_DATA_W'(PD_CREDITS));
        3'b001:  next_dllp = fc_dllp(DLLP_INITFC1_NP, FC_HDR_W'(NPH_CREDITS), '0);
        3'b010:  next_dllp = fc_dllp(DLLP_INITFC1_CPL, '0, '0);
        3'b100:  next_dllp = fc_dllp(DLLP_INITFC2_P, FC_HDR_W'(PH_CREDITS), FC_DATA_W'(PD_CREDITS));
        3'b101:  next_dllp = fc_dllp(DLLP_INITFC2_NP, FC_HDR_W'(NPH_CREDITS), '0);
        default: next_dllp = fc_dllp(DLLP_INITFC2_CPL, '0, '0);
      endcase
    end else if (p_want && (!np_want || !pick_np_q)) begin
      next_valid = 1'b1;
      next_update = 1'b1;
      next_cls = CLASS_P;
      next_dllp = fc_dllp(DLLP_UPDATEFC_P, ph_alloc, pd_alloc);
    end else if (np_want) begin
      next_valid = 1'b1;
      next_update = 1'b1;
      next_cls = CLASS_NP;
      next_dllp = fc_dllp(DLLP_UPDATEFC_NP, nph_alloc, '0);
    end
  end

  assign req_fire = fc_tx_req_valid_o && fc_tx_req_ready_i;
  assign p_sent = req_fire && req_update_q && (req_cls_q == CLASS_P);
  assign np_sent = req_fire && req_update_q && (req_cls_q == CLASS_NP);
  assign sent_hdr = fc_tx_req_o[21:14];
  assign sent_data = fc_tx_req_o[11:0];

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      fc_tx_req_valid_o <= 1'b0;
      fc_tx_req_o       <= '0;
      req_cls_q         <= CLASS_P;
      req_update_q      <= 1'b0;
      seq_q             <= '0;
      gap_q             <= '0;
      pick_np_q         <= 1'b0;
    end else begin
      if (link_down) begin
        fc_tx_req_valid_o <= 1'b0;
      end else if (!fc_tx_req_valid_o || req_fire) begin
        fc_tx_req_valid_o <= next_valid;
        fc_tx_req_o       <= next_dllp;
        req_cls_q         <= next_cls;
        req_update_q      <= next_update;
      end

      // init sequences go P, NP, Cpl, then pause
      if (state_q != FC_INIT1 && state_q != FC_INIT2) begin
        seq_q <= '0;
        gap_q <= '0;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - GAP_W'(1);
      end else if (!fc_tx_req_valid_o || req_fire) begin
        if (seq_q == 2'd2) begin
          seq_q <= '0;
          gap_q <= GAP_W'(INIT_PERIOD);
        end else begin
          seq_q <= seq_q + 2'd1;
        end
      end

      if (req_fire && req_update_q) begin
        pick_np_q <= req_cls_q == CLASS_P;
      end
    end
  end

  // transmit credits
  logic [CLASSES-1:0] tx_error;
  logic [CLASSES-1:0] record_cls, update_cls;

  // A nullified tlp never reaches the partner's buffer, so the credits committed for it are given
  // back. Its class and size are decoded again from its header.
  logic refund_q;
  credit_class_e refund_cls_q;
  logic [FC_DATA_W-1:0] refund_data_q;
  credit_class_e nullify_cls;
  logic [LEN_W-1:0] nullify_dws;
  logic unused_nullify_fields;

  assign unused_nullify_fields = ^tx_nullify_hdr_i[23:10];

  always_comb begin
    if (type_is_msg(tx_nullify_hdr_i.tlp_type)) begin
      nullify_cls = CLASS_P;
    end else if (tx_nullify_hdr_i.tlp_type inside {TYPE_CPL, TYPE_CPL_LK}) begin
      nullify_cls = CLASS_CPL;
    end else if (tx_nullify_hdr_i.tlp_type == TYPE_MEM && fmt_has_data(tx_nullify_hdr_i.fmt)) begin
      nullify_cls = CLASS_P;
    end else begin
      nullify_cls = CLASS_NP;
    end
    if (!fmt_has_data(tx_nullify_hdr_i.fmt)) begin
      nullify_dws = '0;
    end else if (tx_nullify_hdr_i.length == '0) begin
      nullify_dws = LEN_W'(1024);
    end else begin
      nullify_dws = LEN_W'(tx_nullify_hdr_i.length);
    end
  end

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      refund_q <= 1'b0;
    end else begin
      refund_q <= tx_nullify_valid_i;
    end
  end

  always_ff @(posedge link_clk_i) begin
    if (tx_nullify_valid_i) begin
      refund_cls_q  <= nullify_cls;
      refund_data_q <= FC_DATA_W'((32'(nullify_dws) + 32'd3) >> 2);
    end
  end

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      record_cls[c] = (state_q == FC_INIT1) && dllp_init && !recorded_q[c] &&
                      (fc_dllp_i.cls == credit_class_e'(c));
      update_cls[c] = dllp_update && (fc_dllp_i.cls == credit_class_e'(c));
    end
  end

  // The commit is registered before it reaches the counters, which keeps the arbiter's pick out of
  // their adders. While it waits, its class shows no header credit, so neither the arbiter nor a
  // message can start another tlp of that class on the count that does not include it yet.
  logic [CLASSES-1:0] commit_q;
  logic [FC_DATA_W-1:0] commit_data_q;
  logic [CLASSES-1:0][FC_HDR_W-1:0] hdr_avail;

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      commit_q      <= '0;
      commit_data_q <= '0;
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        commit_q[c] <= tx_commit_valid_i && (tx_commit_cls_i == credit_class_e'(c));
      end
      commit_data_q <= tx_commit_data_i;
    end
  end

  for (genvar c = 0; c < CLASSES; c++) begin : gen_tx
    onx_fc_tx u_tx (
        .clk_i        (link_clk_i),
        .rst_ni       (link_rst_ni),
        .link_down_i  (link_down),
        .init_i       (record_cls[c]),
        .update_i     (update_cls[c]),
        .hdr_fc_i     (fc_dllp_i.hdr_fc),
        .data_fc_i    (fc_dllp_i.data_fc),
        .commit_i     (commit_q[c]),
        .commit_data_i(commit_data_q),
        .refund_i     (refund_q && (refund_cls_q == credit_class_e'(c))),
        .refund_data_i(refund_data_q),
        .hdr_avail_o  (hdr_avail[c]),
        .data_avail_o (tx_data_avail_o[c]),
        .error_o      (tx_error[c])
    );

    assign tx_hdr_avail_o[c] = commit_q[c] ? '0 : hdr_avail[c];
  end

  // protocol error record carries the offending DLLP
  fc_dllp_t last_dllp_q;
  logic unused_init2;

  always_ff @(posedge link_clk_i) begin
    if (dllp_in) begin
      last_dllp_q <= fc_dllp_i;
    end
  end

  assign unused_init2 = last_dllp_q.init2 ^ last_dllp_q.update;
  assign err_valid_o  = tx_error != '0;
  assign err_o.code   = ERR_FC_PROTOCOL;
  always_comb begin
    err_o.hdr = '0;
    err_o.hdr[0] =
        fc_dllp({2'b10, last_dllp_q.cls, 4'b0000}, last_dllp_q.hdr_fc, last_dllp_q.data_fc);
  end

  // assertions
  `ONX_ASSERT(
      ReqHeld, link_clk_i, link_rst_ni,
      (fc_tx_req_valid_o && !fc_tx_req_ready_i && !link_down) |=> (fc_tx_req_valid_o && $stable
      (fc_tx_req_o)))
  `ONX_ASSERT(CommitOnlyDone, link_clk_i, link_rst_ni, tx_commit_valid_i |-> fc_init_done_o)
  `ONX_ASSERT(CommitNotWaiting, link_clk_i, link_rst_ni,
              tx_commit_valid_i |-> !commit_q[tx_commit_cls_i])
  `ONX_ASSERT(NullifyOnlyDone, link_clk_i, link_rst_ni,
              tx_nullify_valid_i && !link_down |-> fc_init_done_o)
  `ONX_ASSERT(NoRxBeforeInit, link_clk_i, link_rst_ni,
              rx_consume_valid_i |-> (state_q inside {FC_INIT1, FC_INIT2, FC_DONE}))

endmodule
