`include "onx_assert.svh"

module onx_axi_slv_wr_data
  import onx_pkg::*;
  import onx_axi_slv_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 2,
    parameter int unsigned CFG_DEPTH = 4,
    parameter int unsigned B_DEPTH   = 4
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       test_mode_i,
    input  logic       accept_i,
    input  logic       w_valid_i,
    output logic       w_ready_o,
    input  w_beat_t    w_i,
    output logic       beat_o,
    input  logic       cmd_valid_i,
    output logic       cmd_ready_o,
    input  dec_req_t   cmd_i,
    input  logic       park_release_i,
    output logic       park_done_o,
    input  logic       refuse_i         [NUM_PORTS],
    input  logic       ob_restart_i     [NUM_PORTS],
    input  logic       err_okay_i       [NUM_PORTS],
    output logic       ob_p_data_valid_o[NUM_PORTS],
    input  logic       ob_p_data_ready_i[NUM_PORTS],
    output ob_word_t   ob_p_data_o      [NUM_PORTS],
    output logic       ob_p_hdr_valid_o [NUM_PORTS],
    input  logic       ob_p_hdr_ready_i [NUM_PORTS],
    output ob_burst_t  ob_p_hdr_o       [NUM_PORTS],
    output logic       word_release_o   [NUM_PORTS],
    output logic       hdr_release_o    [NUM_PORTS],
    output logic       post_b_valid_o,
    input  logic       post_b_ready_i,
    output post_b_t    post_b_o,
    output logic       cfg_valid_o      [NUM_PORTS],
    input  logic       cfg_ready_i      [NUM_PORTS],
    output tag_req_t   cfg_o            [NUM_PORTS],
    output logic       cfg_order_valid_o[NUM_PORTS],
    input  logic       cfg_order_pop_i  [NUM_PORTS],
    output cfg_order_t cfg_order_o      [NUM_PORTS],
    output logic       cfg_release_o    [NUM_PORTS],
    output logic       root_valid_o,
    input  logic       root_ready_i,
    output root_req_t  root_o,
    output logic       err_valid_o,
    input  logic       err_ready_i,
    output axi_b_t     err_o
);

  localparam int unsigned HDR_W = $bits(ob_burst_t);
  localparam int unsigned PARK_W = $clog2(PARK_BEATS);

  typedef struct packed {
    logic [HOST_DATA_W-1:0] data;
    logic [HOST_STRB_W-1:0] strb;
  } park_beat_t;

  logic cmd_valid;
  dec_req_t cmd;
  logic capture;
  logic done;
  logic replay_q;
  logic replay_start;
  logic replaying;
  logic park_full_q;
  dec_req_t park_cmd_q;
  park_beat_t park_beat_q[PARK_BEATS];
  logic skid_valid;
  w_beat_t skid_beat;

  logic skid_ready;
  logic w_valid;
  w_beat_t w;

  logic [7:0] beat_q;
  logic [PAGE_W-1:0] addr_q;
  logic [HOST_DATA_W-1:0] acc_data_q;
  logic [HOST_STRB_W-1:0] acc_strb_q;
  logic abort_q;
  logic hdr_pending_q;

  logic first;
  logic last;
  logic [PAGE_W-1:0] addr;
  logic [PAGE_W-1:0] mask;
  logic [HOST_STRB_W-1:0] strobe;
  logic closes;
  logic refused;
  logic aborting;
  logic [HOST_DATA_W-1:0] merged_data;
  logic [2:0] lane;
  logic [DW_W-1:0] cfg_data;
  logic [3:0] cfg_be;

  logic post_in_ready;
  logic post_in_valid;
  post_entry_t post_in;
  logic post_valid;
  logic post_ready;
  post_entry_t post;
  ob_burst_t hdr;

  logic take;
  logic hdr_push;
  logic post_b_in_ready;
  logic post_b_push;
  post_b_t post_b_in;
  logic post_drop;
  logic out_abort_q;
  logic [7:0] sent_q[NUM_PORTS];
  logic [7:0] post_sent;
  logic [7:0] cancel_words;
  logic cancel;
  logic post_err_okay;
  logic post_port_ready;
  logic post_restart;
  logic [$clog2(B_DEPTH+1)-1:0] unused_b_count;

  // w input register
  assign w_ready_o = skid_ready && accept_i;

  onx_skid #(
      .WIDTH($bits(w_beat_t))
  ) u_w_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_valid_i && accept_i),
      .in_ready_o (skid_ready),
      .in_data_i  (w_i),
      .out_valid_o(skid_valid),
      .out_ready_i(take && !replaying),
      .out_data_o (skid_beat)
  );

  // A parked write's beats are taken into the park as they come, so later writes are not held up. Once
  // its id is free it is replayed from there, between two bursts, as if its beats came again.
  assign replay_start = park_full_q && park_release_i && !replay_q && (beat_q == '0) &&
      !hdr_pending_q && !abort_q;
  assign replaying = replay_q || replay_start;
  assign cmd_valid = replaying || cmd_valid_i;
  assign capture = !replaying && cmd_i.park;

  always_comb begin
    cmd = replaying ? park_cmd_q : cmd_i;
    w_valid = replaying || skid_valid;
    w = skid_beat;
    if (replaying) begin
      w.data = park_beat_q[beat_q[PARK_W-1:0]].data;
      w.strb = park_beat_q[beat_q[PARK_W-1:0]].strb;
      w.last = beat_q == park_cmd_q.len;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_q <= 1'b0;
      park_full_q <= 1'b0;
      park_cmd_q <= '0;
    end else begin
      replay_q <= replaying && !done;
      if (replaying && done) begin
        park_full_q <= 1'b0;
      end
      if (done && capture) begin
        park_full_q <= 1'b1;
        park_cmd_q <= cmd_i;
        park_cmd_q.park <= 1'b0;
        // an error write's beats are not kept, so its replay is one empty beat
        if (cmd_i.route == ROUTE_ERROR) begin
          park_cmd_q.len <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && capture && (cmd_i.route != ROUTE_ERROR)) begin
      park_beat_q[beat_q[PARK_W-1:0]] <= '{data: skid_beat.data, strb: skid_beat.strb};
    end
  end

  assign park_done_o = done && replaying;

  // beat position
  assign first  = beat_q == '0;
  assign last   = beat_q == cmd.len;
  assign addr   = first ? cmd.addr[PAGE_W-1:0] : addr_q;
  assign mask   = size_mask(cmd.size);
  assign strobe = w.strb & beat_lanes(addr[LANE_W-1:0], cmd.size);
  assign closes = last || ((addr[LANE_W-1:0] | mask[LANE_W-1:0]) == '1);

  always_comb begin
    refused = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (cmd.port == PORT_W'(p)) begin
        refused = refuse_i[p];
      end
    end
  end
  assign aborting = abort_q || refused;

  // narrow beats merge into one aligned word
  always_comb begin
    for (int unsigned b = 0; b < HOST_STRB_W; b++) begin
      merged_data[8*b+:8] = strobe[b] ? w.data[8*b+:8] : acc_data_q[8*b+:8];
    end
  end

  // a posted burst takes one cycle more than its beats, for the header
  always_comb begin
    take = 1'b0;
    hdr_push = 1'b0;
    if (cmd_valid) begin
      if (hdr_pending_q) begin
        hdr_push = post_in_ready;
      end else if (capture) begin
        take = w_valid;
      end else begin
        unique case (cmd.route)
          ROUTE_MEM: take = w_valid && post_in_ready;
          ROUTE_ERROR: take = w_valid && (!last || err_ready_i);
          default: take = w_valid;
        endcase
      end
    end
  end

  assign beat_o = take && !replaying;
  assign done = hdr_push || (take && last && (capture || (cmd.route != ROUTE_MEM)));
  assign cmd_ready_o = done && !replaying;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      addr_q <= '0;
      acc_strb_q <= '0;
      abort_q <= 1'b0;
      hdr_pending_q <= 1'b0;
    end else begin
      if (take) begin
        beat_q <= last ? '0 : beat_q + 8'd1;
        addr_q <= (addr | mask) + PAGE_W'(1);
        acc_strb_q <= closes ? '0 : (acc_strb_q | strobe);
      end
      if (done) begin
        abort_q <= 1'b0;
      end else if (cmd_valid && !capture && (cmd.route == ROUTE_MEM)) begin
        abort_q <= aborting;
      end
      if (hdr_push) begin
        hdr_pending_q <= 1'b0;
      end else if (take && last && !capture && (cmd.route == ROUTE_MEM)) begin
        hdr_pending_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      acc_data_q <= merged_data;
    end
  end

  // posted stream: data words, then the burst header
  assign hdr = '{
          addr: cmd.addr,
          byte_count: cmd.byte_count,
          words: cmd.words,
          ro: cmd.ro,
          ns: cmd.ns
      };

  always_comb begin
    post_in = '0;
    post_in.drop = aborting;
    post_in.port = cmd.port;
    post_in.id = cmd.id;
    if (hdr_pending_q) begin
      post_in.is_hdr = 1'b1;
      post_in.word.data[HDR_W-1:0] = hdr;
    end else begin
      post_in.word.strb = acc_strb_q | strobe;
      post_in.word.data = merged_data;
    end
  end
  assign post_in_valid = hdr_push || (take && closes && !capture && (cmd.route == ROUTE_MEM));

  onx_skid #(
      .WIDTH($bits(post_entry_t))
  ) u_post_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (post_in_valid),
      .in_ready_o (post_in_ready),
      .in_data_i  (post_in),
      .out_valid_o(post_valid),
      .out_ready_i(post_ready),
      .out_data_o (post)
  );

  // entries of a refusing port are dropped here, and their burst gets an error response
  // once one word of a burst is dropped the rest of it goes too, however short the refusal
  always_comb begin
    post_drop = post.drop || out_abort_q;
    post_err_okay = 1'b0;
    post_port_ready = 1'b0;
    post_restart = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (post.port == PORT_W'(p)) begin
        post_drop = post.drop || out_abort_q || refuse_i[p];
        post_err_okay = err_okay_i[p];
        post_port_ready = post.is_hdr ? ob_p_hdr_ready_i[p] : ob_p_data_ready_i[p];
        post_restart = ob_restart_i[p];
      end
    end
  end

  // A dropped burst whose first words already reached its port's queue still sends a header, with a
  // word count that differs from the words sent, which the queue takes as an abort of those words.
  // Left there, they would be counted into the next burst and lose it. A restart of the queue drops
  // them by itself, and the count restarts with it. A cancel is withdrawn in the first cycle of the
  // restart rather than the next, so the queue sees its offer change only while it restarts.
  always_comb begin
    post_sent = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (post.port == PORT_W'(p)) begin
        post_sent = sent_q[p];
      end
    end
  end

  assign cancel = post.is_hdr && post_drop && (post_sent != '0) && !post_restart;
  assign cancel_words = (post_sent == 8'd1) ? 8'd2 : post_sent - 8'd1;
  assign post_ready = post.is_hdr ?
      (post_b_in_ready && ((post_drop && !cancel) || post_port_ready)) :
      (post_drop || post_port_ready);
  assign post_b_push = post_valid && post_ready && post.is_hdr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_abort_q <= 1'b0;
    end else if (post_valid && post_ready) begin
      out_abort_q <= !post.is_hdr && post_drop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        sent_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (ob_restart_i[p]) begin
          sent_q[p] <= '0;
        end else if (post_valid && post_ready && (post.port == PORT_W'(p))) begin
          if (post.is_hdr) begin
            sent_q[p] <= '0;
          end else if (!post_drop) begin
            sent_q[p] <= sent_q[p] + 8'd1;
          end
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_port
    logic here;

    assign here = post_valid && (post.port == PORT_W'(p));
    assign ob_p_data_valid_o[p] = here && !post.is_hdr && !post_drop;
    assign ob_p_data_o[p] = post.word;
    assign ob_p_hdr_valid_o[p] = here && post.is_hdr && (!post_drop || cancel) && post_b_in_ready;
    always_comb begin
      ob_p_hdr_o[p] = ob_burst_t'(post.word.data[HDR_W-1:0]);
      if (cancel) begin
        ob_p_hdr_o[p].words = cancel_words;
      end
    end
    assign word_release_o[p] = here && post_ready && !post.is_hdr;
    assign hdr_release_o[p] = here && post_ready && post.is_hdr;

    // an offer stays until taken, unless the port's refusal or queue restart discards it
    ob_word_t  data_offer;
    ob_burst_t hdr_offer;
    assign data_offer = ob_p_data_o[p];
    assign hdr_offer  = ob_p_hdr_o[p];

    `ONX_ASSERT(data_held_a, clk_i, rst_ni,
                ob_p_data_valid_o[p] && !ob_p_data_ready_i[p] |=>
                refuse_i[p] || (ob_p_data_valid_o[p] && $stable(data_offer)))
    `ONX_ASSERT(hdr_held_a, clk_i, rst_ni,
                ob_p_hdr_valid_o[p] && !ob_p_hdr_ready_i[p] |=>
                refuse_i[p] || ob_restart_i[p] || (ob_p_hdr_valid_o[p] && $stable(hdr_offer)))
  end

  // posted write responses, once the header is in its queue
  assign post_b_in = '{
          urgent: post_drop,
          b: '{id: post.id, resp: (post_drop && !post_err_okay) ? AXI_SLVERR : AXI_OKAY}
      };

  onx_fifo #(
      .WIDTH($bits(post_b_t)),
      .DEPTH(B_DEPTH),
      .RAM  (0)
  ) u_post_b_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .in_valid_i (post_b_push),
      .in_ready_o (post_b_in_ready),
      .in_data_i  (post_b_in),
      .out_valid_o(post_b_valid_o),
      .out_ready_i(post_b_ready_i),
      .out_data_o (post_b_o),
      .count_o    (unused_b_count)
  );

  // configuration writes carry the dword their address selects
  assign lane = addr[LANE_W-1:2];
  assign cfg_data = w.data[DW_W*lane+:DW_W];
  assign cfg_be = w.strb[4*lane+:4] & cmd.cfg_be;

  tag_req_t cfg_in;
  always_comb begin
    cfg_in = '0;
    cfg_in.kind = REQ_CFG_WRITE;
    cfg_in.axi_id = cmd.id;
    cfg_in.first = 1'b1;
    cfg_in.last = 1'b1;
    cfg_in.axi_size = cmd.size;
    cfg_in.axi_addr_lo = cmd.addr[4:0];
    cfg_in.addr = cmd.addr;
    cfg_in.byte_count = BYTE_COUNT_W'(4);
    cfg_in.first_be = cfg_be;
    cfg_in.cfg_type1 = cmd.cfg_type1;
    cfg_in.wdata = cfg_data;
  end

  // a write with no enabled byte skips the port but keeps its place in the port's b order
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_cfg
    logic cfg_in_ready;
    logic order_in_ready;
    logic order_push;
    cfg_order_t order_in;
    logic cfg_push;
    logic [$clog2(CFG_DEPTH+1)-1:0] unused_count;
    logic [$clog2(CFG_DEPTH+1)-1:0] unused_order_count;

    assign order_push = take && !capture && (cmd.route == ROUTE_CFG_PORT) &&
        (cmd.port == PORT_W'(p));
    assign cfg_push   = order_push && (cfg_be != '0);
    assign order_in   = '{empty: cfg_be == '0, id: cmd.id};

    onx_fifo #(
        .WIDTH($bits(tag_req_t)),
        .DEPTH(CFG_DEPTH),
        .RAM  (0)
    ) u_cfg_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .test_mode_i(test_mode_i),
        .in_valid_i (cfg_push),
        .in_ready_o (cfg_in_ready),
        .in_data_i  (cfg_in),
        .out_valid_o(cfg_valid_o[p]),
        .out_ready_i(cfg_ready_i[p]),
        .out_data_o (cfg_o[p]),
        .count_o    (unused_count)
    );

    onx_fifo #(
        .WIDTH($bits(cfg_order_t)),
        .DEPTH(CFG_DEPTH),
        .RAM  (0)
    ) u_order_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .test_mode_i(test_mode_i),
        .in_valid_i (order_push),
        .in_ready_o (order_in_ready),
        .in_data_i  (order_in),
        .out_valid_o(cfg_order_valid_o[p]),
        .out_ready_i(cfg_order_pop_i[p]),
        .out_data_o (cfg_order_o[p]),
        .count_o    (unused_order_count)
    );

    assign cfg_release_o[p] = cfg_order_pop_i[p];

    `ONX_ASSERT(cfg_reserved_a, clk_i, rst_ni, cfg_push |-> cfg_in_ready)
    `ONX_ASSERT(order_reserved_a, clk_i, rst_ni, order_push |-> order_in_ready)
    `ONX_ASSERT(order_pop_a, clk_i, rst_ni, cfg_order_pop_i[p] |-> cfg_order_valid_o[p])
  end

  assign root_valid_o = take && !capture && (cmd.route == ROUTE_CFG_ROOT);
  assign root_o = '{
          write: 1'b1,
          device: cmd.addr[19:15],
          func: cmd.addr[14:12],
          dword: cmd.addr[11:2],
          be: cfg_be,
          wdata: cfg_data,
          id: cmd.id
      };

  // error bursts are answered after their last beat is discarded
  assign err_valid_o = take && last && !capture && (cmd.route == ROUTE_ERROR);
  assign err_o = '{id: cmd.id, resp: cmd.error_resp};

  // the page offset of the last byte is used by reads only
  logic unused_cmd;
  assign unused_cmd = ^{cmd.last_byte, cmd.park};

  `ONX_ASSUME(w_stable_a, clk_i, rst_ni, w_valid_i && !w_ready_o |=> w_valid_i && $stable(w_i))
  `ONX_ASSUME(w_last_a, clk_i, rst_ni, take |-> w.last == last)
  `ONX_ASSERT(
      cfg_single_a, clk_i, rst_ni,
      cmd_valid && (cmd.route inside {ROUTE_CFG_PORT, ROUTE_CFG_ROOT}) |-> cmd.len == '0)
  `ONX_ASSERT(park_fits_a, clk_i, rst_ni,
              cmd_valid_i && cmd_i.park && (cmd_i.route != ROUTE_ERROR) |->
              32'(cmd_i.len) < PARK_BEATS)
  `ONX_ASSERT(park_empty_a, clk_i, rst_ni, done && capture |-> !park_full_q)
  `ONX_ASSERT(root_reserved_a, clk_i, rst_ni, root_valid_o |-> root_ready_i)
  `ONX_ASSERT(post_port_a, clk_i, rst_ni, post_valid |-> 32'(post.port) < NUM_PORTS)
  `ONX_ASSERT(cancel_dropped_a, clk_i, rst_ni, cancel |-> post_drop && post.is_hdr)
  `ONX_ASSERT(hdr_after_words_a, clk_i, rst_ni, hdr_pending_q |-> acc_strb_q == '0)
  `ONX_ASSERT_KNOWN(post_valid_known_a, clk_i, rst_ni, post_valid)

endmodule
