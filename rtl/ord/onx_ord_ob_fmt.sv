`include "onx_assert.svh"

module onx_ord_ob_fmt
  import onx_pkg::*;
  import onx_ord_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            restart_i,
    // tlp committed by the arbiter, first beat formed in the same cycle
    input  logic                            start_i,
    input  logic                            start_sink_i,
    input  ob_start_t                       start_tlp_i,
    input  ob_shape_t                       start_shape_i,
    output logic                            busy_o,
    output credit_class_e                   cls_o,
    // payload words
    input  logic                            p_valid_i,
    input  logic          [HOST_DATA_W-1:0] p_data_i,
    output logic                            p_pop_o,
    input  logic                            cpl_valid_i,
    input  logic          [HOST_DATA_W-1:0] cpl_data_i,
    output logic                            cpl_pop_o,
    // beats
    output logic                            out_valid_o,
    input  logic                            out_ready_i,
    output link_beat_t                      out_beat_o,
    output logic          [        LEN_W:0] out_dws_o,
    output logic                            out_abort_o
);

  localparam int unsigned HALF_W = LINK_DATA_W;
  localparam int unsigned COUNT_W = LEN_W - 1;

  logic busy_q, sink_q, keep_q, hp_q, abort_q;
  credit_class_e cls_q;
  logic [1:0] rot_q;
  logic [COUNT_W-1:0] beats_left_q, halves_left_q;
  logic [LINK_DWS_W-1:0] last_dws_q;
  logic [LEN_W:0] total_q;
  logic [HALF_W-1:0] lo_q;
  logic [DW_W-1:0] np_data_q;

  logic [LEN_W:0] total;
  logic [COUNT_W-1:0] beats, halves;
  logic [1:0] rot0;
  logic first_consume;
  logic [LINK_DWS_W-1:0] last_dws0;

  logic active, go, sink, keep, hp, consume, last, pop, src_valid, abort_now, cut;
  credit_class_e cls;
  logic [1:0] rot;
  logic [COUNT_W-1:0] halves_now;
  logic [HOST_DATA_W-1:0] src_word;
  logic [HALF_W-1:0] cur;
  logic [LINK_DWS-1:0][DW_W-1:0] cur_dw, lo_dw, payload, lanes;
  logic [LINK_DWS_W-1:0] last_dws;

  // shape of the committed tlp
  assign total = start_shape_i.total;
  assign beats = start_shape_i.beats;
  assign halves = start_shape_i.halves;
  assign rot0 = start_shape_i.rot;
  assign first_consume = start_shape_i.first_consume;
  assign last_dws0 = start_shape_i.last_dws;

  // current beat
  assign active = start_i || busy_q;
  assign sink = start_i ? start_sink_i : sink_q;
  assign cls = start_i ? start_tlp_i.cls : cls_q;
  assign keep = start_i ? start_tlp_i.keep : keep_q;
  assign hp = start_i ? start_tlp_i.lane[2] : hp_q;
  assign rot = start_i ? rot0 : rot_q;
  assign consume = start_i ? first_consume : (halves_left_q != '0);
  assign halves_now = start_i ? halves : halves_left_q;
  assign last = start_i ? (beats == COUNT_W'(1)) : (beats_left_q == COUNT_W'(1));
  assign last_dws = !last ? LINK_DWS_W'(4) : (start_i ? last_dws0 : last_dws_q);
  assign go = active && (sink || out_ready_i);

  // payload source, one 128-bit half a beat
  always_comb begin
    unique case (cls)
      CLASS_P: begin
        src_word  = p_data_i;
        src_valid = p_valid_i;
      end
      CLASS_CPL: begin
        src_word  = cpl_data_i;
        src_valid = cpl_valid_i;
      end
      default: begin
        src_word  = {(HOST_DATA_W - DW_W)'(0), start_i ? start_tlp_i.np_data : np_data_q};
        src_valid = 1'b1;
      end
    endcase
  end

  assign cur = hp ? src_word[HOST_DATA_W-1:HALF_W] : src_word[HALF_W-1:0];
  assign cur_dw = cur;
  assign lo_dw = lo_q;

  // dword rotation, constant over the tlp
  always_comb begin
    for (int j = 0; j < LINK_DWS; j++) begin
      if (rot == 2'd0) begin
        payload[j] = cur_dw[j];
      end else if (j + int'(rot) < LINK_DWS) begin
        payload[j] = lo_dw[j+int'(rot)];
      end else begin
        payload[j] = cur_dw[j+int'(rot)-LINK_DWS];
      end
    end
  end

  // A tlp cut by a restart of the crossing runs on to its length with zero filler and takes no
  // further word, because the words that follow belong to tlps queued after the restart. The
  // offered beat therefore changes in the first cycle of a restart and is stable after it.
  assign cut = restart_i || (abort_q && !start_i);

  // header dwords go out in wire byte order
  always_comb begin
    for (int j = 0; j < LINK_DWS; j++) begin
      if (start_i && (j < 3 || start_tlp_i.hdr4)) begin
        lanes[j] = dw_swap(start_tlp_i.hdr[j]);
      end else if ((j < int'(last_dws)) && !cut) begin
        lanes[j] = payload[j];
      end else begin
        lanes[j] = '0;
      end
    end
  end

  assign abort_now = restart_i || (consume && !src_valid);

  assign out_valid_o = active && !sink;
  assign out_beat_o.sop = start_i;
  assign out_beat_o.eop = last;
  assign out_beat_o.last_dws = last_dws;
  assign out_beat_o.data = lanes;
  assign out_dws_o = start_i ? total : total_q;
  assign out_abort_o = last && ((abort_q && !start_i) || abort_now);

  // a word leaves once its upper half is used, except one the next tlp starts in
  assign pop = go && consume && !cut && (cls != CLASS_NP) &&
               (hp || (halves_now == COUNT_W'(1))) && !((halves_now == COUNT_W'(1)) && keep);
  assign p_pop_o = pop && (cls == CLASS_P) && p_valid_i;
  assign cpl_pop_o = pop && (cls == CLASS_CPL) && cpl_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      sink_q        <= 1'b0;
      keep_q        <= 1'b0;
      hp_q          <= 1'b0;
      abort_q       <= 1'b0;
      cls_q         <= CLASS_P;
      rot_q         <= '0;
      beats_left_q  <= '0;
      halves_left_q <= '0;
      last_dws_q    <= '0;
      total_q       <= '0;
    end else if (go) begin
      busy_q <= !last;
      if (start_i) begin
        sink_q       <= start_sink_i;
        keep_q       <= start_tlp_i.keep;
        cls_q        <= start_tlp_i.cls;
        rot_q        <= rot0;
        last_dws_q   <= last_dws0;
        total_q      <= total;
        beats_left_q <= beats - COUNT_W'(1);
        abort_q      <= abort_now;
      end else begin
        beats_left_q <= beats_left_q - COUNT_W'(1);
        abort_q      <= abort_q || abort_now;
      end
      if (consume) begin
        hp_q          <= !hp;
        halves_left_q <= halves_now - COUNT_W'(1);
      end else if (start_i) begin
        hp_q          <= hp;
        halves_left_q <= halves;
      end
    end else if (busy_q && restart_i) begin
      abort_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go && consume) begin
      lo_q <= cur;
    end
    if (start_i) begin
      np_data_q <= start_tlp_i.np_data;
    end
  end

  assign busy_o = busy_q;
  assign cls_o  = cls_q;

  // assertions
  `ONX_ASSERT(StartWhenIdle, clk_i, rst_ni, start_i |-> !busy_q)
  `ONX_ASSERT(StartGoes, clk_i, rst_ni, start_i |-> go)
  `ONX_ASSERT(PayloadPresent, clk_i, rst_ni, (go && consume && !cut) |-> src_valid)
  `ONX_ASSERT(BeatHeld, clk_i, rst_ni,
              (out_valid_o && !out_ready_i) |=>
              (out_valid_o && ($stable({out_beat_o, out_dws_o, out_abort_o}) || $rose(restart_i))))
  `ONX_ASSERT(ShapeMatches, clk_i, rst_ni, start_i |-> (start_shape_i == tlp_shape(
                                           start_tlp_i.hdr4, start_tlp_i.len, start_tlp_i.lane)))
  `ONX_ASSERT(NpSingleDword, clk_i, rst_ni,
              (start_i && start_tlp_i.cls == CLASS_NP) |-> (start_tlp_i.len <= LEN_W'(1)))
  `ONX_ASSERT(HalvesDoneAtEnd, clk_i, rst_ni,
              (go && last && !start_i) |-> (halves_now <= COUNT_W'(1)))

endmodule
