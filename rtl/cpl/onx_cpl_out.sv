`include "onx_assert.svh"

module onx_cpl_out
  import onx_pkg::*;
  import onx_dma_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned DATA_DEPTH = 4,
    parameter int unsigned HDR_DEPTH = 4,
    localparam int unsigned DATA_COUNT_W = $clog2(DATA_DEPTH + 1),
    localparam int unsigned HDR_COUNT_W = $clog2(HDR_DEPTH + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            test_mode_i,
    input  logic                            cmd_valid_i,
    input  dma_cpl_cmd_t                    cmd_i,
    input  logic         [ HOST_DATA_W-1:0] rdata_i,
    input  logic         [            15:0] completer_id_i,
    input  logic                            ido_enable_i,
    input  logic                            drop_i,
    output logic         [DATA_COUNT_W-1:0] data_count_o,
    output logic         [ HDR_COUNT_W-1:0] hdr_count_o,
    output logic                            ob_cpl_hdr_valid_o,
    input  logic                            ob_cpl_hdr_ready_i,
    output tlp_desc_t                       ob_cpl_hdr_o,
    output logic                            ob_cpl_data_valid_o,
    input  logic                            ob_cpl_data_ready_i,
    output host_beat_t                      ob_cpl_data_o
);

  // headers pushed before a first beat; that beat leaves only once they have all left
  localparam int unsigned ORDER_W = $clog2(HDR_DEPTH + DATA_DEPTH + 4) + 1;

  typedef struct packed {
    logic [ORDER_W-1:0] seq;
    host_beat_t         beat;
  } data_entry_t;

  logic [HOST_DATA_W-1:0] carry_q;
  logic [BANK_ADDR_W-1:0] addr_unused;
  data_entry_t data_in, data_head;
  tlp_desc_t hdr_in, hdr_head;
  logic data_push, hdr_push, data_in_ready, hdr_in_ready;
  logic data_valid, hdr_valid, data_fire, hdr_fire, hdr_has_data;
  logic [ORDER_W-1:0] hdr_pushed_q, hdr_sent_q;
  logic token_q;
  logic beat_clear;
  logic hdr_out, beat_out, hdr_drop, beat_drop, drop_beats_q;

  assign addr_unused = cmd_i.addr;

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_i.read) begin
      carry_q <= rdata_i;
    end
  end

  always_comb begin
    data_in.seq = hdr_pushed_q;
    data_in.beat.sop = cmd_i.sop;
    data_in.beat.eop = cmd_i.eop;
    data_in.beat.dws = cmd_i.dws;
    if (cmd_i.shift != '0) begin
      // realign a completion whose first dword is not in lane 0
      data_in.beat.data = HOST_DATA_W'({rdata_i, carry_q} >> {cmd_i.shift, 5'b0});
    end else if (cmd_i.read) begin
      data_in.beat.data = rdata_i;
    end else begin
      data_in.beat.data = '0;
    end
  end

  // header in specification layout
  always_comb begin
    tlp_dw0_t dw0;
    cpl_dw1_t dw1;
    cpl_dw2_t dw2;
    dw0 = '0;
    dw0.fmt = (cmd_i.hdr.len_dw != '0) ? FMT_3DW_DATA : FMT_3DW;
    dw0.tlp_type = TYPE_CPL;
    dw0.tag9 = cmd_i.hdr.tag[9];
    dw0.tc = cmd_i.hdr.tc;
    dw0.tag8 = cmd_i.hdr.tag[8];
    dw0.ido = cmd_i.hdr.ido && ido_enable_i;
    dw0.ro = cmd_i.hdr.ro;
    dw0.ns = cmd_i.hdr.ns;
    dw0.length = cmd_i.hdr.len_dw[9:0];
    dw1 = '{
        completer_id: completer_id_i,
        status: cmd_i.hdr.status,
        bcm: 1'b0,
        byte_count: cmd_i.hdr.byte_count[11:0]
    };
    dw2 = '{
        requester_id: cmd_i.hdr.requester_id,
        tag: cmd_i.hdr.tag[7:0],
        reserved: 1'b0,
        lower_addr: cmd_i.hdr.lower_addr
    };
    hdr_in.port = PORT_W'(PORT);
    hdr_in.cls = CLASS_CPL;
    hdr_in.len_dw = cmd_i.hdr.len_dw;
    hdr_in.hdr = {32'b0, dw2, dw1, dw0};
  end

  assign data_push = cmd_valid_i && cmd_i.emit;
  assign hdr_push  = cmd_valid_i && cmd_i.hdr_valid;

  onx_fifo #(
      .WIDTH($bits(data_entry_t)),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .in_valid_i (data_push),
      .in_ready_o (data_in_ready),
      .in_data_i  (data_in),
      .out_valid_o(data_valid),
      .out_ready_i(data_fire),
      .out_data_o (data_head),
      .count_o    (data_count_o)
  );

  onx_fifo #(
      .WIDTH($bits(tlp_desc_t)),
      .DEPTH(HDR_DEPTH)
  ) u_hdr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .in_valid_i (hdr_push),
      .in_ready_o (hdr_in_ready),
      .in_data_i  (hdr_in),
      .out_valid_o(hdr_valid),
      .out_ready_i(hdr_fire),
      .out_data_o (hdr_head),
      .count_o    (hdr_count_o)
  );

  // a header follows its last beat; the next first beat may leave with that header
  assign hdr_has_data = hdr_head.len_dw != '0;
  assign hdr_out = hdr_valid && (!hdr_has_data || token_q);
  assign ob_cpl_hdr_valid_o = hdr_out && !hdr_drop;
  assign hdr_fire = hdr_out && (hdr_drop || ob_cpl_hdr_ready_i);
  assign ob_cpl_hdr_o = hdr_head;

  assign beat_clear = !data_head.beat.sop || (data_head.seq == hdr_sent_q) ||
                      (hdr_fire && (data_head.seq == hdr_sent_q + ORDER_W'(1)));
  assign beat_out = data_valid && beat_clear;
  assign ob_cpl_data_valid_o = beat_out && !beat_drop;
  assign data_fire = beat_out && (beat_drop || ob_cpl_data_ready_i);
  assign ob_cpl_data_o = data_head.beat;

  // a completion is dropped or sent whole, as decided at its first beat
  assign beat_drop = data_head.beat.sop ? drop_i : drop_beats_q;
  assign hdr_drop  = hdr_has_data ? drop_beats_q : drop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_beats_q <= 1'b0;
    end else if (data_fire && data_head.beat.sop) begin
      drop_beats_q <= drop_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_pushed_q <= '0;
      hdr_sent_q   <= '0;
      token_q      <= 1'b0;
    end else begin
      hdr_pushed_q <= hdr_pushed_q + ORDER_W'(hdr_push);
      hdr_sent_q   <= hdr_sent_q + ORDER_W'(hdr_fire);
      token_q      <= (token_q && !(hdr_fire && hdr_has_data)) || (data_fire && data_head.beat.eop);
    end
  end

  // assertions
  `ONX_ASSERT(DataPushFits, clk_i, rst_ni, data_push |-> data_in_ready)
  `ONX_ASSERT(HdrPushFits, clk_i, rst_ni, hdr_push |-> hdr_in_ready)
  `ONX_ASSERT(OneTokenAtATime, clk_i, rst_ni,
              (data_fire && data_head.beat.eop) |-> (!token_q || (hdr_fire && hdr_has_data)))
  `ONX_ASSERT(HdrWithDataNeedsToken, clk_i, rst_ni, (hdr_fire && hdr_has_data) |-> token_q)
  `ONX_ASSERT(BeatDwords, clk_i, rst_ni,
              data_push |-> (data_in.beat.dws != '0 && data_in.beat.dws <= HOST_DWS_W'(HOST_DWS)))
  `ONX_ASSERT(HdrWithEop, clk_i, rst_ni,
              (hdr_push && cmd_i.hdr.len_dw != '0) |-> (data_push && cmd_i.eop))
  `ONX_ASSERT(HdrHeld, clk_i, rst_ni,
              (ob_cpl_hdr_valid_o && !ob_cpl_hdr_ready_i) |=>
              (ob_cpl_hdr_valid_o && $stable(ob_cpl_hdr_o)) || hdr_drop)
  `ONX_ASSERT(DataHeld, clk_i, rst_ni,
              (ob_cpl_data_valid_o && !ob_cpl_data_ready_i) |=>
              (ob_cpl_data_valid_o && $stable(ob_cpl_data_o)) || beat_drop)

endmodule
