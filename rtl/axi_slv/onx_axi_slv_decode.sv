`include "onx_assert.svh"

module onx_axi_slv_decode
  import onx_pkg::*;
  import onx_axi_slv_pkg::*;
#(
    parameter int unsigned NUM_PORTS   = 2,
    // accept a request only when the consumer takes it from the last stage
    parameter bit          LATE_ACCEPT = 1'b0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             accept_i,
    input  logic                             ax_valid_i,
    output logic                             ax_ready_o,
    input  ax_req_t                          ax_i,
    input  window_t                          window_i         [NUM_WINDOWS],
    input  logic                             ecam_enable_i,
    input  logic     [AXI_ADDR_W-ECAM_W-1:0] ecam_base_i,
    input  logic     [                  7:0] root_bus_i,
    input  logic     [                  7:0] secondary_bus_i  [  NUM_PORTS],
    input  logic     [                  7:0] subordinate_bus_i[  NUM_PORTS],
    output logic                             out_valid_o,
    input  logic                             out_ready_i,
    output dec_req_t                         out_o
);

  logic skid_ready;
  logic in_valid;
  logic in_ready;
  ax_req_t in_ax;

  logic cmp_valid_q;
  logic route_valid_q;
  logic out_valid_q;
  logic cmp_en;
  logic route_en;
  logic out_en;

  addr_cmp_t cmp_d;
  addr_cmp_t cmp_q;
  addr_route_t route_d;
  addr_route_t route_q;
  dec_req_t out_d;
  dec_req_t out_q;

  // input register
  logic capture;

  if (LATE_ACCEPT) begin : gen_late
    // The request stays on the channel until the consumer takes it, so one request at a time is
    // decoded from a copy and the channel handshake follows a cycle after the take.
    logic ready_q;
    logic busy;

    assign busy = in_valid || cmp_valid_q || route_valid_q || out_valid_q || ready_q;
    assign capture = ax_valid_i && accept_i && !busy;
    assign ax_ready_o = ready_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q <= 1'b0;
      end else begin
        ready_q <= out_valid_q && out_ready_i;
      end
    end

    logic unused_skid_ready;
    assign unused_skid_ready = skid_ready;

    `ONX_ASSERT(late_held_a, clk_i, rst_ni, ready_q |-> ax_valid_i)
  end else begin : gen_early
    assign capture = ax_valid_i && accept_i;
    assign ax_ready_o = skid_ready && accept_i;
  end

  onx_skid #(
      .WIDTH($bits(ax_req_t))
  ) u_in_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (capture),
      .in_ready_o (skid_ready),
      .in_data_i  (ax_i),
      .out_valid_o(in_valid),
      .out_ready_i(in_ready),
      .out_data_o (in_ax)
  );

  // stage enables
  assign out_en   = !out_valid_q || out_ready_i;
  assign route_en = !route_valid_q || out_en;
  assign cmp_en   = !cmp_valid_q || route_en;
  assign in_ready = cmp_en;

  // compare stage
  always_comb begin
    logic [AXI_PAGE_W-1:0] page;
    logic [7:0] bus;
    logic [4:0] device;
    logic [PAGE_W-1:0] mask;
    logic [PAGE_W-1:0] start;
    logic [SPAN_W-1:0] span_m1;

    page = in_ax.addr[AXI_ADDR_W-1:PAGE_W];
    bus = in_ax.addr[27:20];
    device = in_ax.addr[19:15];

    cmp_d = '0;
    cmp_d.ax = in_ax;

    for (int unsigned w = 0; w < NUM_WINDOWS; w++) begin
      cmp_d.window_hit[w] = window_i[w].enable && (page >= window_i[w].base) &&
          ({1'b0, page} < window_i[w].limit);
    end

    cmp_d.ecam_hit = ecam_enable_i && (in_ax.addr[AXI_ADDR_W-1:ECAM_W] == ecam_base_i);
    cmp_d.root_bus = bus == root_bus_i;
    cmp_d.root_device = 32'(device) < NUM_PORTS;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      cmp_d.secondary_bus[p]   = bus == secondary_bus_i[p];
      cmp_d.subordinate_bus[p] = (bus > secondary_bus_i[p]) && (bus <= subordinate_bus_i[p]);
    end
    cmp_d.device_zero = device == '0;

    cmp_d.burst_ok = (in_ax.burst == BURST_INCR) && (in_ax.size <= SIZE_BUS);
    cmp_d.cfg_ok = (in_ax.burst == BURST_INCR) && (in_ax.size <= SIZE_DWORD) && (in_ax.len == '0);

    // page offset of the last byte, past 4095 when the burst leaves its page
    mask = size_mask(in_ax.size);
    start = in_ax.addr[PAGE_W-1:0] & ~mask;
    span_m1 = (SPAN_W'(in_ax.len) << in_ax.size) | SPAN_W'(mask);
    cmp_d.last_byte = SPAN_W'(start) + span_m1;

    for (int unsigned lane = 0; lane < 4; lane++) begin
      cmp_d.cfg_be[lane] = (2'(lane) >= in_ax.addr[1:0]) &&
          (((2'(lane) ^ in_ax.addr[1:0]) & ~mask[1:0]) == '0);
    end
  end

  // routing stage
  always_comb begin
    logic [WINDOW_W-1:0] window;
    logic window_any;
    logic [PORT_W-1:0] port;
    logic port_any;

    window = '0;
    window_any = 1'b0;
    for (int w = NUM_WINDOWS - 1; w >= 0; w--) begin
      if (cmp_q.window_hit[w]) begin
        window = WINDOW_W'(w);
        window_any = 1'b1;
      end
    end

    port = '0;
    port_any = 1'b0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (cmp_q.secondary_bus[p] || cmp_q.subordinate_bus[p]) begin
        port = PORT_W'(p);
        port_any = 1'b1;
      end
    end

    route_d.id = cmp_q.ax.id;
    route_d.len = cmp_q.ax.len;
    route_d.size = cmp_q.ax.size;
    route_d.addr = cmp_q.ax.addr;
    route_d.port = window_i[window].port;
    route_d.ro = window_i[window].ro;
    route_d.ns = window_i[window].ns;
    route_d.delta = window_i[window].delta;
    route_d.cfg_type1 = 1'b0;
    route_d.cfg_be = cmp_q.cfg_be;
    route_d.last_byte = cmp_q.last_byte[PAGE_W-1:0];
    route_d.byte_count = BYTE_COUNT_W'(cmp_q.last_byte - SPAN_W'(cmp_q.ax.addr[PAGE_W-1:0]) +
                                       SPAN_W'(1));
    route_d.words = WORDS_W'(cmp_q.last_byte[SPAN_W-1:LANE_W] -
                             (SPAN_W - LANE_W)'(cmp_q.ax.addr[PAGE_W-1:LANE_W]) +
                             (SPAN_W - LANE_W)'(1));
    route_d.route = ROUTE_ERROR;
    route_d.error_resp = AXI_SLVERR;

    if (cmp_q.ecam_hit) begin
      route_d.ro   = 1'b0;
      route_d.ns   = 1'b0;
      route_d.port = port;
      // buses nobody claims, and absent devices, read as all-ones
      if (!cmp_q.cfg_ok) begin
        route_d.route = ROUTE_ERROR;
      end else if (cmp_q.root_bus) begin
        route_d.route = cmp_q.root_device ? ROUTE_CFG_ROOT : ROUTE_ERROR;
        route_d.error_resp = AXI_OKAY;
      end else if (port_any && cmp_q.subordinate_bus[port]) begin
        route_d.route = ROUTE_CFG_PORT;
        route_d.cfg_type1 = 1'b1;
      end else if (port_any && cmp_q.device_zero) begin
        route_d.route = ROUTE_CFG_PORT;
      end else begin
        route_d.error_resp = AXI_OKAY;
      end
    end else if (!window_any || (32'(window_i[window].port) >= NUM_PORTS)) begin
      route_d.error_resp = AXI_DECERR;
    end else if (cmp_q.burst_ok && (cmp_q.last_byte[SPAN_W-1:PAGE_W] == '0)) begin
      route_d.route = ROUTE_MEM;
    end
  end

  // translation stage
  always_comb begin
    out_d.id = route_q.id;
    out_d.len = route_q.len;
    out_d.size = route_q.size;
    out_d.route = route_q.route;
    out_d.error_resp = route_q.error_resp;
    out_d.port = route_q.port;
    out_d.ro = route_q.ro;
    out_d.ns = route_q.ns;
    out_d.cfg_type1 = route_q.cfg_type1;
    out_d.last_byte = route_q.last_byte;
    out_d.byte_count = route_q.byte_count;
    out_d.words = route_q.words;
    out_d.cfg_be = route_q.cfg_be;
    out_d.park = 1'b0;
    if (route_q.route == ROUTE_MEM) begin
      out_d.addr = {
        PCIE_PAGE_W'(route_q.addr[AXI_ADDR_W-1:PAGE_W]) + route_q.delta, route_q.addr[PAGE_W-1:0]
      };
    end else begin
      out_d.addr = PCIE_ADDR_W'(route_q.addr[ECAM_W-1:0]);
    end
  end

  // The stage words carry the route, port and sizes that the dispatcher decodes ahead of its valid
  // qualifier, so they are reset with the valids.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q   <= 1'b0;
      route_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
      cmp_q         <= '0;
      route_q       <= '0;
      out_q         <= '0;
    end else begin
      if (cmp_en) begin
        cmp_valid_q <= in_valid;
        cmp_q       <= cmp_d;
      end
      if (route_en) begin
        route_valid_q <= cmp_valid_q;
        route_q       <= route_d;
      end
      if (out_en) begin
        out_valid_q <= route_valid_q;
        out_q       <= out_d;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  `ONX_ASSUME(ax_stable_a, clk_i, rst_ni, ax_valid_i && !ax_ready_o |=> ax_valid_i && $stable(ax_i))
  `ONX_ASSERT_STABLE(out_stable_a, clk_i, rst_ni, out_valid_o, out_ready_i, out_o)
  `ONX_ASSERT_KNOWN(out_valid_known_a, clk_i, rst_ni, out_valid_o)
  `ONX_ASSERT_KNOWN(out_known_a, clk_i, rst_ni, out_valid_o ? out_o : '0)
  `ONX_ASSERT(
      out_route_a, clk_i, rst_ni,
      out_valid_o && (out_o.route inside {ROUTE_MEM, ROUTE_CFG_PORT}) |-> 32'(out_o.port) < NUM_PORTS)

endmodule
