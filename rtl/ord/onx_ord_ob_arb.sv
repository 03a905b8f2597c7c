`include "onx_assert.svh"

module onx_ord_ob_arb
  import onx_pkg::*;
  import onx_ord_pkg::*;
#(
    parameter int unsigned STAMP_W = 7,
    parameter int unsigned NP_ENTRIES = OB_NP_ENTRIES,
    parameter int unsigned CPL_HDRS = OB_CPL_HDRS,
    parameter int unsigned TRACK_DEPTH = 8,
    parameter int unsigned DESC_DEPTH = 4,
    parameter int unsigned STALL_UNIT = STALL_UNIT_LOG2
) (
    input  logic                                           link_clk_i,
    input  logic                                           link_rst_ni,
    input  logic                                           test_mode_i,
    // configuration and link state
    input  size_code_e                                     mps_i,
    input  logic          [           15:0]                root_port_id_i,
    input  logic          [           15:0]                stall_limit_i,
    input  dl_state_e                                      dl_state_i,
    input  logic                                           tx_block_i,
    input  logic                                           p_hold_i,
    input  logic                                           contain_i,
    // outbound queues, link side
    input  logic                                           restart_i,
    input  logic                                           burst_valid_i,
    output logic                                           burst_ready_o,
    input  ob_burst_t                                      burst_i,
    input  logic          [    STAMP_W-1:0]                burst_np_stamp_i,
    input  logic          [    STAMP_W-1:0]                burst_cpl_stamp_i,
    input  logic                                           strb_valid_i,
    output logic                                           strb_ready_o,
    input  logic          [HOST_STRB_W-1:0]                strb_i,
    input  logic                                           strb_last_i,
    input  logic                                           data_valid_i,
    output logic                                           data_ready_o,
    input  logic          [HOST_DATA_W-1:0]                data_i,
    input  logic                                           np_valid_i,
    output logic                                           np_ready_o,
    input  ob_np_t                                         np_i,
    input  logic          [    STAMP_W-1:0]                np_stamp_i,
    input  logic                                           cpl_valid_i,
    output logic                                           cpl_ready_o,
    input  tlp_desc_t                                      cpl_i,
    input  logic          [    STAMP_W-1:0]                cpl_stamp_i,
    input  logic                                           cpl_data_valid_i,
    output logic                                           cpl_data_ready_o,
    input  logic          [HOST_DATA_W-1:0]                cpl_data_i,
    // transmit credits from onx_fc
    input  logic          [            2:0][ FC_HDR_W-1:0] tx_hdr_avail_i,
    input  logic          [            2:0][FC_DATA_W-1:0] tx_data_avail_i,
    output logic                                           tx_commit_valid_o,
    output credit_class_e                                  tx_commit_cls_o,
    output logic          [  FC_DATA_W-1:0]                tx_commit_data_o,
    // to onx_dll_tx
    output logic                                           tl_tx_valid_o,
    input  logic                                           tl_tx_ready_i,
    output link_beat_t                                     tl_tx_beat_o,
    output logic          [        LEN_W:0]                tl_tx_dws_o,
    output logic                                           tl_tx_abort_o,
    // status
    output logic                                           tx_pending_o,
    output logic                                           p_retire_o,
    output logic          [    STAMP_W-1:0]                p_retired_o,
    output logic                                           discard_o,
    output logic                                           stall_o
);

  localparam int unsigned CLASSES = 3;
  localparam int unsigned OUT_W = $bits(link_beat_t) + LEN_W + 2;

  typedef logic [CLASSES-1:0] class_mask_t;

  // segmenter and descriptor queue
  logic take_valid, take_ready;
  logic [STAMP_W-1:0] take_np_stamp, take_cpl_stamp;
  logic seg_desc_valid, seg_desc_ready, seg_held;
  ob_desc_t seg_desc;
  logic desc_valid, desc_pop;
  logic [$clog2(DESC_DEPTH+1)-1:0] desc_count_unused;
  ob_desc_t desc;

  onx_ord_ob_seg #(
      .STAMP_W(STAMP_W)
  ) u_seg (
      .clk_i            (link_clk_i),
      .rst_ni           (link_rst_ni),
      .restart_i        (restart_i),
      .mps_i            (mps_i),
      .burst_valid_i    (burst_valid_i),
      .burst_ready_o    (burst_ready_o),
      .burst_i          (burst_i),
      .burst_np_stamp_i (burst_np_stamp_i),
      .burst_cpl_stamp_i(burst_cpl_stamp_i),
      .strb_valid_i     (strb_valid_i),
      .strb_ready_o     (strb_ready_o),
      .strb_i           (strb_i),
      .strb_last_i      (strb_last_i),
      .take_valid_o     (take_valid),
      .take_ready_i     (take_ready),
      .take_np_stamp_o  (take_np_stamp),
      .take_cpl_stamp_o (take_cpl_stamp),
      .held_o           (seg_held),
      .desc_valid_o     (seg_desc_valid),
      .desc_ready_i     (seg_desc_ready),
      .desc_o           (seg_desc)
  );

  onx_fifo #(
      .WIDTH($bits(ob_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .clk_i      (link_clk_i),
      .rst_ni     (link_rst_ni),
      .test_mode_i(test_mode_i),
      .clear_i    (restart_i),
      .in_valid_i (seg_desc_valid),
      .in_ready_o (seg_desc_ready),
      .in_data_i  (seg_desc),
      .out_valid_o(desc_valid),
      .out_ready_i(desc_pop),
      .out_data_o (desc),
      .count_o    (desc_count_unused)
  );

  // ordering tracker
  logic commit;
  credit_class_e pick;
  logic np_deq, cpl_deq, retire;
  logic np_clear, cpl_clear, cpl_visible;

  onx_ord_ob_order #(
      .STAMP_W  (STAMP_W),
      .DEPTH    (TRACK_DEPTH),
      .NP_DEPTH (NP_ENTRIES),
      .CPL_DEPTH(CPL_HDRS)
  ) u_order (
      .clk_i           (link_clk_i),
      .rst_ni          (link_rst_ni),
      .restart_i       (restart_i),
      .take_valid_i    (take_valid),
      .take_ready_o    (take_ready),
      .take_np_stamp_i (take_np_stamp),
      .take_cpl_stamp_i(take_cpl_stamp),
      .retire_i        (retire),
      .np_stamp_i      (np_stamp_i),
      .np_deq_i        (np_deq),
      .cpl_stamp_i     (cpl_stamp_i),
      .cpl_deq_i       (cpl_deq),
      .np_clear_o      (np_clear),
      .cpl_clear_o     (cpl_clear),
      .cpl_visible_o   (cpl_visible)
  );

  // posted head: words before the tlp are dropped first
  logic fmt_busy, fmt_p_pop, fmt_cpl_pop;
  credit_class_e fmt_cls;
  logic [7:0] skip_count_q;
  logic skip_pending, skip_pop, skip_done, p_ready;

  assign skip_pending = desc_valid && (skip_count_q != desc.skip);
  assign skip_pop = skip_pending && data_valid_i && !(fmt_busy && fmt_cls == CLASS_P) && !restart_i;
  assign skip_done = desc_valid && !desc.tlp && !skip_pending && !restart_i;
  assign p_ready = desc_valid && desc.tlp && !skip_pending && data_valid_i;

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      skip_count_q <= '0;
    end else if (restart_i || desc_pop) begin
      skip_count_q <= '0;
    end else if (skip_pop) begin
      skip_count_q <= skip_count_q + 8'd1;
    end
  end

  assign data_ready_o = skip_pop || fmt_p_pop;

  // tlp of each head
  ob_start_t [CLASSES-1:0] head;
  logic [CLASSES-1:0][FC_DATA_W-1:0] need;
  ob_shape_t [CLASSES-1:0] shape, shape_q;
  logic p_hdr4;
  tlp_dw0_t p_dw0, np_dw0, cpl_dw0;
  req_dw1_t p_dw1;

  assign p_hdr4 = desc.addr[PCIE_ADDR_W-1:32] != '0;

  always_comb begin
    p_dw0 = '0;
    p_dw0.fmt = p_hdr4 ? FMT_4DW_DATA : FMT_3DW_DATA;
    p_dw0.tlp_type = TYPE_MEM;
    p_dw0.ro = desc.ro;
    p_dw0.ns = desc.ns;
    p_dw0.length = desc.len[9:0];
    p_dw1 = '0;
    p_dw1.requester_id = root_port_id_i;
    p_dw1.last_be = desc.last_be;
    p_dw1.first_be = desc.first_be;

    head[CLASS_P] = '0;
    head[CLASS_P].cls = CLASS_P;
    head[CLASS_P].hdr[0] = p_dw0;
    head[CLASS_P].hdr[1] = p_dw1;
    if (p_hdr4) begin
      head[CLASS_P].hdr[2] = desc.addr[63:32];
      head[CLASS_P].hdr[3] = {desc.addr[31:2], 2'b00};
    end else begin
      head[CLASS_P].hdr[2] = {desc.addr[31:2], 2'b00};
    end
    head[CLASS_P].hdr4 = p_hdr4;
    head[CLASS_P].len = desc.len;
    head[CLASS_P].lane = desc.addr[4:2];
    head[CLASS_P].keep = desc.keep;

    np_dw0 = tlp_dw0_t'(np_i.hdr[0]);
    head[CLASS_NP] = '0;
    head[CLASS_NP].cls = CLASS_NP;
    head[CLASS_NP].hdr = np_i.hdr;
    head[CLASS_NP].hdr4 = np_dw0.fmt[0];
    head[CLASS_NP].len = np_dw0.fmt[1] ? LEN_W'(1) : '0;
    head[CLASS_NP].np_data = np_i.data;

    cpl_dw0 = tlp_dw0_t'(cpl_i.hdr[0]);
    head[CLASS_CPL] = '0;
    head[CLASS_CPL].cls = CLASS_CPL;
    head[CLASS_CPL].hdr = cpl_i.hdr;
    head[CLASS_CPL].hdr4 = cpl_dw0.fmt[0];
    head[CLASS_CPL].len = cpl_i.len_dw;

    for (int c = 0; c < CLASSES; c++) begin
      need[c]  = data_credits(head[c].len);
      shape[c] = tlp_shape(head[c].hdr4, head[c].len, head[c].lane);
    end
  end

  logic unused_fields;
  assign unused_fields = ^{np_dw0, cpl_dw0, cpl_i.port};

  // eligibility, registered; a class just committed sits out one cycle while its state settles
  class_mask_t elig_d, elig_q, mask_q, eff;
  logic [CLASSES-1:0][FC_DATA_W-1:0] need_q;
  class_mask_t credit_ok;
  logic flush_q, settle_q;
  logic cpl_ready_head, cpl_order_ok;

  // containment discards the queues; after a release the sink stays on until they are empty
  logic discard_q, discard, queues_empty;
  logic [2:0] empty_count_q;

  assign queues_empty = !(burst_valid_i || desc_valid || strb_valid_i || seg_held || data_valid_i ||
                          np_valid_i || cpl_valid_i || cpl_data_valid_i || fmt_busy);
  assign discard = contain_i || discard_q;
  assign discard_o = discard;

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      discard_q     <= 1'b0;
      empty_count_q <= '0;
    end else begin
      discard_q     <= contain_i || (discard_q && !(queues_empty && (empty_count_q == 3'd7)));
      empty_count_q <= queues_empty ? empty_count_q + 3'(empty_count_q != 3'd7) : '0;
    end
  end

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      credit_ok[c] = discard || ((tx_hdr_avail_i[c] != '0) && (tx_data_avail_i[c] >= need[c]));
    end
  end

  assign cpl_ready_head = cpl_valid_i && ((cpl_i.len_dw == '0) || cpl_data_valid_i);
  assign cpl_order_ok = cpl_dw0.ro ? cpl_visible : cpl_clear;
  assign elig_d[CLASS_P] = p_ready && credit_ok[CLASS_P] && (!p_hold_i || discard);
  assign elig_d[CLASS_NP] = np_valid_i && np_clear && credit_ok[CLASS_NP];
  assign elig_d[CLASS_CPL] = cpl_ready_head && cpl_order_ok && credit_ok[CLASS_CPL];

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      elig_q   <= '0;
      need_q   <= '0;
      shape_q  <= '0;
      mask_q   <= '0;
      flush_q  <= 1'b0;
      settle_q <= 1'b0;
    end else begin
      elig_q   <= restart_i ? '0 : elig_d;
      need_q   <= need;
      shape_q  <= shape;
      mask_q   <= commit ? class_mask_t'(1 << pick) : '0;
      flush_q  <= discard;
      settle_q <= !restart_i;
    end
  end

  // The pick is made from flops alone. Containment, a restart and the settling cycle only gate the
  // commit, because they hold every class at once and cannot change which one is picked.
  logic settled;

  assign eff = elig_q & ~mask_q;
  assign settled = (flush_q == discard) && settle_q && !restart_i;

  // round robin among eligible heads
  credit_class_e last_q;
  logic out_ready, can_go, link_go;

  always_comb begin
    logic [1:0] c;
    pick = CLASS_P;
    for (int k = CLASSES; k >= 1; k--) begin
      c = 2'((int'(last_q) + k) % CLASSES);
      if (eff[c]) begin
        pick = credit_class_e'(c);
      end
    end
  end

  assign link_go = out_ready && (dl_state_i == DL_ACTIVE) && !tx_block_i;
  assign can_go  = !fmt_busy && (discard || link_go);
  assign commit  = can_go && settled && (eff != '0);

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      last_q <= CLASS_CPL;
    end else if (commit) begin
      last_q <= pick;
    end
  end

  // queue pops, tracker and credits
  assign desc_pop = (commit && pick == CLASS_P) || skip_done;
  assign np_ready_o = commit && pick == CLASS_NP;
  assign cpl_ready_o = commit && pick == CLASS_CPL;
  assign np_deq = np_ready_o;
  assign cpl_deq = cpl_ready_o;
  assign retire = (commit && pick == CLASS_P && desc.burst_last) || skip_done;

  // retired bursts, counted from the restart as the host side counts them when published
  logic [STAMP_W-1:0] p_retired_q;

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      p_retired_q <= '0;
    end else if (restart_i) begin
      p_retired_q <= '0;
    end else begin
      p_retired_q <= p_retired_q + STAMP_W'(retire);
    end
  end

  assign p_retire_o  = retire;
  assign p_retired_o = p_retired_q;

  // the credit need of each head is registered with its eligibility, so the commit drives no adder
  assign tx_commit_valid_o = commit && !discard;
  assign tx_commit_cls_o = pick;
  assign tx_commit_data_o = need_q[pick];

  // formatter and output register
  link_beat_t fmt_beat;
  logic [LEN_W:0] fmt_dws;
  logic fmt_valid, fmt_abort;

  onx_ord_ob_fmt u_fmt (
      .clk_i        (link_clk_i),
      .rst_ni       (link_rst_ni),
      .restart_i    (restart_i),
      .start_i      (commit),
      .start_sink_i (discard),
      .start_tlp_i  (head[pick]),
      .start_shape_i(shape_q[pick]),
      .busy_o       (fmt_busy),
      .cls_o        (fmt_cls),
      .p_valid_i    (data_valid_i),
      .p_data_i     (data_i),
      .p_pop_o      (fmt_p_pop),
      .cpl_valid_i  (cpl_data_valid_i),
      .cpl_data_i   (cpl_data_i),
      .cpl_pop_o    (fmt_cpl_pop),
      .out_valid_o  (fmt_valid),
      .out_ready_i  (out_ready),
      .out_beat_o   (fmt_beat),
      .out_dws_o    (fmt_dws),
      .out_abort_o  (fmt_abort)
  );

  assign cpl_data_ready_o = fmt_cpl_pop;

  // the formatter checks its own offer, which a restart of the crossing may change
  onx_skid #(
      .WIDTH(OUT_W),
      .IN_HELD_CHECK(1'b0)
  ) u_out (
      .clk_i      (link_clk_i),
      .rst_ni     (link_rst_ni),
      .in_valid_i (fmt_valid),
      .in_ready_o (out_ready),
      .in_data_i  ({fmt_beat, fmt_dws, fmt_abort}),
      .out_valid_o(tl_tx_valid_o),
      .out_ready_i(tl_tx_ready_i),
      .out_data_o ({tl_tx_beat_o, tl_tx_dws_o, tl_tx_abort_o})
  );

  // stall timer
  class_mask_t waiting, progress;

  assign waiting[CLASS_P] = desc_valid || burst_valid_i;
  assign waiting[CLASS_NP] = np_valid_i;
  assign waiting[CLASS_CPL] = cpl_valid_i;
  assign progress[CLASS_P] = (commit && pick == CLASS_P) || skip_done;
  assign progress[CLASS_NP] = np_ready_o;
  assign progress[CLASS_CPL] = cpl_ready_o;

  onx_ord_ob_stall #(
      .CLASSES  (CLASSES),
      .UNIT_LOG2(STALL_UNIT)
  ) u_stall (
      .clk_i     (link_clk_i),
      .rst_ni    (link_rst_ni),
      .limit_i   (stall_limit_i),
      .waiting_i (waiting & {CLASSES{!discard}}),
      .progress_i(progress),
      .stall_o   (stall_o)
  );

  assign tx_pending_o = (waiting != '0) || strb_valid_i || seg_held || fmt_busy || tl_tx_valid_o;

  // assertions
  logic commit_fits;
  assign commit_fits = (tx_hdr_avail_i[tx_commit_cls_o] != '0) &&
                       (tx_data_avail_i[tx_commit_cls_o] >= tx_commit_data_o);
  `ONX_ASSERT(CommitWithCredits, link_clk_i, link_rst_ni, tx_commit_valid_o |-> commit_fits)
  `ONX_ASSERT(CommitOnlyActive, link_clk_i, link_rst_ni,
              tx_commit_valid_o |-> ((dl_state_i == DL_ACTIVE) && !tx_block_i))
  `ONX_ASSERT(NpOnlyClear, link_clk_i, link_rst_ni, np_ready_o |-> np_clear)
  `ONX_ASSERT(CplOnlyClearOrRelaxed, link_clk_i, link_rst_ni,
              cpl_ready_o |-> (cpl_clear || (cpl_dw0.ro && cpl_visible)))
  `ONX_ASSERT(
      CommitHeadPresent, link_clk_i, link_rst_ni,
      commit |-> ((pick == CLASS_P) ? p_ready : (pick == CLASS_NP) ? np_valid_i : cpl_ready_head))
  `ONX_ASSERT(PostedHeld, link_clk_i, link_rst_ni,
              (p_hold_i && !discard) |=> !(tx_commit_valid_o && (tx_commit_cls_o == CLASS_P)))
  `ONX_ASSERT(SkipOnlyLast, link_clk_i, link_rst_ni, (desc_valid && !desc.tlp) |-> desc.burst_last)
  `ONX_ASSERT(TxHeld, link_clk_i, link_rst_ni,
              (tl_tx_valid_o && !tl_tx_ready_i) |=> (tl_tx_valid_o && $stable(tl_tx_beat_o)))
  `ONX_ASSERT_KNOWN(TxValidKnown, link_clk_i, link_rst_ni, tl_tx_valid_o)
  `ONX_ASSERT(CplOneClass, link_clk_i, link_rst_ni, cpl_valid_i |-> (cpl_i.cls == CLASS_CPL))

endmodule
