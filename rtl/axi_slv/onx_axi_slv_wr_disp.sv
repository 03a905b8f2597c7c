`include "onx_assert.svh"

module onx_axi_slv_wr_disp
  import onx_pkg::*;
  import onx_axi_slv_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = 2,
    parameter int unsigned CMD_DEPTH  = 4,
    parameter int unsigned CFG_DEPTH  = 4,
    parameter int unsigned ROOT_DEPTH = 2
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           test_mode_i,
    input  logic           dec_valid_i,
    output logic           dec_ready_o,
    input  dec_req_t       dec_i,
    input  logic           port_ready_i  [NUM_PORTS],
    input  logic           err_okay_i    [NUM_PORTS],
    input  logic           refuse_i      [NUM_PORTS],
    input  logic     [7:0] words_free_i  [NUM_PORTS],
    input  logic     [5:0] hdrs_free_i   [NUM_PORTS],
    input  logic           word_release_i[NUM_PORTS],
    input  logic           hdr_release_i [NUM_PORTS],
    input  logic           cfg_release_i [NUM_PORTS],
    input  logic           root_release_i,
    output target_t        check_target_o,
    input  logic           blocked_i,
    input  logic           full_i,
    output logic           issue_o,
    input  logic           drained_i,
    input  logic [S_AXI_ID_W-1:0] drained_id_i,
    output logic           claim_o,
    output logic [S_AXI_ID_W-1:0] claim_id_o,
    output target_t        claim_target_o,
    output logic           park_release_o,
    input  logic           park_done_i,
    output logic           cmd_valid_o,
    input  logic           cmd_ready_i,
    output dec_req_t       cmd_o
);

  localparam int unsigned FREE_W = 8;
  localparam int unsigned HDRS_W = 6;
  localparam int unsigned CFG_W = $clog2(CFG_DEPTH + 1);
  localparam int unsigned ROOT_W = $clog2(ROOT_DEPTH + 1);

  // reserved space not yet written, per port
  logic [FREE_W-1:0] words_pending_q[NUM_PORTS];
  logic [HDRS_W-1:0] hdrs_pending_q[NUM_PORTS];
  logic [FREE_W-1:0] words_avail_q[NUM_PORTS];
  logic [HDRS_W-1:0] hdrs_avail_q[NUM_PORTS];
  logic [FREE_W-1:0] words_last_q[NUM_PORTS];
  logic hdrs_last_q[NUM_PORTS];
  // configuration writes count until their b is in the port's response stream
  logic [CFG_W-1:0] cfg_pending_q[NUM_PORTS];
  logic [ROOT_W-1:0] root_pending_q;

  route_e route;
  logic [1:0] resp;
  logic port_ok;
  logic port_err_okay;
  logic posted_fits;
  logic cfg_fits;
  logic space;
  logic cmd_ready;
  logic go;
  logic [$clog2(CMD_DEPTH+1)-1:0] unused_count;

  // final route and resources at dispatch time
  always_comb begin
    port_ok = 1'b0;
    port_err_okay = 1'b0;
    posted_fits = 1'b0;
    cfg_fits = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (dec_i.port == PORT_W'(p)) begin
        port_ok = port_ready_i[p];
        port_err_okay = err_okay_i[p];
        // the avail registers lag one cycle, so the last cycle's reservation is taken off again
        posted_fits = ({1'b0, dec_i.words} + {1'b0, words_last_q[p]} <=
                       {1'b0, words_avail_q[p]}) &&
            ({1'b0, hdrs_avail_q[p]} > {{HDRS_W{1'b0}}, hdrs_last_q[p]});
        cfg_fits = cfg_pending_q[p] < CFG_W'(CFG_DEPTH);
      end
    end

    route = dec_i.route;
    resp  = dec_i.error_resp;
    if ((route inside {ROUTE_MEM, ROUTE_CFG_PORT}) && !port_ok) begin
      route = ROUTE_ERROR;
      resp  = port_err_okay ? AXI_OKAY : AXI_SLVERR;
    end

    unique case (route)
      ROUTE_MEM: begin
        check_target_o = TARGET_POSTED;
        space = posted_fits;
      end
      ROUTE_CFG_PORT: begin
        check_target_o = target_t'(dec_i.port);
        space = cfg_fits;
      end
      ROUTE_CFG_ROOT: begin
        check_target_o = TARGET_ROOT;
        space = root_pending_q < ROOT_W'(ROOT_DEPTH);
      end
      default: begin
        check_target_o = TARGET_ERROR;
        space = 1'b1;
      end
    endcase
  end

  // The request is accepted on the channel only when it goes, so it never waits here with beats owed.
  // One whose id is owed by another target goes with park set: its beats are held beside the w stage
  // until the id drains, and a later request to the same queue waits behind it.
  logic park_busy_q;
  logic park_wait_q;
  logic park_released_q;
  logic [S_AXI_ID_W-1:0] park_id_q;
  target_t park_target_q;
  route_e park_route_q;
  logic [PORT_W-1:0] park_port_q;
  logic contested;
  logic same_queue;
  logic park_fits;
  logic allowed;
  logic park_take;

  assign contested = (blocked_i && !full_i) || (park_busy_q && (dec_i.id == park_id_q));
  assign same_queue = park_busy_q && (route == park_route_q) &&
      ((route == ROUTE_CFG_ROOT) || ((route inside {ROUTE_MEM, ROUTE_CFG_PORT}) &&
                                     (dec_i.port == park_port_q)));
  assign park_fits = (route == ROUTE_ERROR) || (32'(dec_i.len) < PARK_BEATS);
  assign allowed = !full_i && (contested ? (!park_busy_q && park_fits) : !same_queue);

  assign go = dec_valid_i && space && cmd_ready && allowed;
  assign dec_ready_o = go;
  assign issue_o = go && !contested;
  assign park_take = go && contested;

  // parked request
  assign claim_o = park_busy_q && !park_wait_q && !park_released_q;
  assign claim_id_o = park_id_q;
  assign claim_target_o = park_target_q;
  assign park_release_o = claim_o || park_released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_busy_q <= 1'b0;
      park_wait_q <= 1'b0;
      park_released_q <= 1'b0;
      park_id_q <= '0;
      park_target_q <= '0;
      park_route_q <= ROUTE_MEM;
      park_port_q <= '0;
    end else begin
      if (park_take) begin
        park_busy_q <= 1'b1;
        park_wait_q <= !(drained_i && (drained_id_i == dec_i.id));
        park_released_q <= 1'b0;
        park_id_q <= dec_i.id;
        park_target_q <= check_target_o;
        park_route_q <= route;
        park_port_q <= dec_i.port;
      end else begin
        if (drained_i && (drained_id_i == park_id_q)) begin
          park_wait_q <= 1'b0;
        end
        if (claim_o) begin
          park_released_q <= 1'b1;
        end
        if (park_done_i) begin
          park_busy_q <= 1'b0;
          park_released_q <= 1'b0;
        end
      end
    end
  end

  // reservations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        words_pending_q[p] <= '0;
        hdrs_pending_q[p] <= '0;
        words_avail_q[p] <= '0;
        hdrs_avail_q[p] <= '0;
        words_last_q[p] <= '0;
        hdrs_last_q[p] <= 1'b0;
        cfg_pending_q[p] <= '0;
      end
      root_pending_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        logic posted;
        logic cfg;
        logic [FREE_W-1:0] words;

        posted = go && (route == ROUTE_MEM) && (dec_i.port == PORT_W'(p));
        cfg = go && (route == ROUTE_CFG_PORT) && (dec_i.port == PORT_W'(p));
        words = posted ? FREE_W'(dec_i.words) : '0;

        words_pending_q[p] <= words_pending_q[p] + words - FREE_W'(word_release_i[p]);
        hdrs_pending_q[p] <= hdrs_pending_q[p] + HDRS_W'(posted) - HDRS_W'(hdr_release_i[p]);
        words_avail_q[p] <= (words_free_i[p] > words_pending_q[p]) ?
            words_free_i[p] - words_pending_q[p] : '0;
        hdrs_avail_q[p] <= (hdrs_free_i[p] > hdrs_pending_q[p]) ?
            hdrs_free_i[p] - hdrs_pending_q[p] : '0;
        words_last_q[p] <= words;
        hdrs_last_q[p] <= posted;
        cfg_pending_q[p] <= cfg_pending_q[p] + CFG_W'(cfg) - CFG_W'(cfg_release_i[p]);
      end
      root_pending_q <= root_pending_q + ROOT_W'(go && (route == ROUTE_CFG_ROOT)) -
          ROOT_W'(root_release_i);
    end
  end

  // commands for the w channel, in aw order
  dec_req_t cmd_in;
  always_comb begin
    cmd_in = dec_i;
    cmd_in.route = route;
    cmd_in.error_resp = resp;
    cmd_in.park = contested;
  end

  onx_fifo #(
      .WIDTH($bits(dec_req_t)),
      .DEPTH(CMD_DEPTH),
      .RAM  (0)
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .in_valid_i (go),
      .in_ready_o (cmd_ready),
      .in_data_i  (cmd_in),
      .out_valid_o(cmd_valid_o),
      .out_ready_i(cmd_ready_i),
      .out_data_o (cmd_o),
      .count_o    (unused_count)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_port_assert
    `ONX_ASSERT(words_reserved_a, clk_i, rst_ni,
                !refuse_i[p] |-> words_pending_q[p] <= words_free_i[p])
    `ONX_ASSERT(hdrs_reserved_a, clk_i, rst_ni,
                !refuse_i[p] |-> hdrs_pending_q[p] <= hdrs_free_i[p])
    `ONX_ASSERT(words_release_a, clk_i, rst_ni, word_release_i[p] |-> words_pending_q[p] != '0)
    `ONX_ASSERT(hdrs_release_a, clk_i, rst_ni, hdr_release_i[p] |-> hdrs_pending_q[p] != '0)
    `ONX_ASSERT(cfg_release_a, clk_i, rst_ni, cfg_release_i[p] |-> cfg_pending_q[p] != '0)
    `ONX_ASSERT(cfg_limit_a, clk_i, rst_ni, cfg_pending_q[p] <= CFG_W'(CFG_DEPTH))
  end
  `ONX_ASSERT(park_done_a, clk_i, rst_ni, park_done_i |-> park_release_o)
  `ONX_ASSERT(park_single_a, clk_i, rst_ni, park_take |-> !park_busy_q)
  `ONX_ASSERT(root_release_a, clk_i, rst_ni, root_release_i |-> root_pending_q != '0)
  `ONX_ASSERT(root_limit_a, clk_i, rst_ni, root_pending_q <= ROOT_W'(ROOT_DEPTH))
  `ONX_ASSERT(posted_size_a, clk_i, rst_ni,
              dec_valid_i && (dec_i.route == ROUTE_MEM) |-> dec_i.words <= WORDS_W'(OB_P_WORDS))

endmodule
