`include "onx_assert.svh"

module onx_axi_slv_split
  import onx_pkg::*;
  import onx_axi_slv_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  test_mode_i,
    input  logic     [PAGE_W-1:0] mrrs_mask_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  dec_req_t              in_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output tag_req_t              out_o
);

  logic head_valid;
  logic head_pop;
  dec_req_t head;
  logic [$clog2(DEPTH+1)-1:0] unused_count;

  logic first_q;
  logic [PAGE_W-1:0] next_q;
  logic is_cfg;
  logic [PAGE_W-1:0] cur;
  logic [PAGE_W-1:0] boundary;
  logic [PAGE_W-1:0] chunk_end;
  logic last;
  logic single;
  logic [3:0] first_be;
  logic [3:0] end_be;
  logic take;

  onx_fifo #(
      .WIDTH($bits(dec_req_t)),
      .DEPTH(DEPTH),
      .RAM  (0)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (unused_count)
  );

  // chunks end on mrrs-aligned boundaries, which include every 4 KiB boundary
  assign is_cfg = head.route == ROUTE_CFG_PORT;
  assign cur = first_q ? head.addr[PAGE_W-1:0] : next_q;
  assign boundary = cur | mrrs_mask_i;
  assign last = is_cfg || (((cur ^ head.last_byte) & ~mrrs_mask_i) == '0);
  assign chunk_end = last ? head.last_byte : boundary;

  // dword byte enables
  assign single = cur[PAGE_W-1:2] == chunk_end[PAGE_W-1:2];
  assign first_be = 4'hf << cur[1:0];
  assign end_be = 4'hf >> (2'd3 - chunk_end[1:0]);

  always_comb begin
    out_o = '0;
    out_o.axi_id = head.id;
    out_o.first = first_q;
    out_o.last = last;
    out_o.axi_len = head.len;
    out_o.axi_size = head.size;
    out_o.axi_addr_lo = head.addr[4:0];
    out_o.ro = head.ro;
    out_o.ns = head.ns;
    if (is_cfg) begin
      out_o.kind = REQ_CFG_READ;
      out_o.addr = head.addr;
      out_o.byte_count = BYTE_COUNT_W'(4);
      out_o.first_be = head.cfg_be;
      out_o.cfg_type1 = head.cfg_type1;
    end else begin
      out_o.kind = REQ_MEM_READ;
      out_o.addr = {head.addr[PCIE_ADDR_W-1:PAGE_W], cur};
      out_o.byte_count = BYTE_COUNT_W'(chunk_end) - BYTE_COUNT_W'(cur) + BYTE_COUNT_W'(1);
      out_o.first_be = single ? (first_be & end_be) : first_be;
      out_o.last_be = single ? 4'h0 : end_be;
    end
  end

  assign out_valid_o = head_valid;
  assign take = out_valid_o && out_ready_i;
  assign head_pop = take && last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      next_q  <= '0;
    end else if (take) begin
      first_q <= last;
      next_q  <= boundary + PAGE_W'(1);
    end
  end

  // the error response and word count are for the write side
  logic unused_head;
  assign unused_head = ^{head.error_resp, head.byte_count, head.words, head.port, head.park};

  `ONX_ASSERT(head_route_a, clk_i, rst_ni,
              head_valid |-> head.route inside {ROUTE_MEM, ROUTE_CFG_PORT})
  `ONX_ASSERT(chunk_in_burst_a, clk_i, rst_ni, head_valid && !is_cfg |-> cur <= head.last_byte)
  `ONX_ASSERT(chunk_size_a, clk_i, rst_ni,
              head_valid && !is_cfg |-> out_o.byte_count <= BYTE_COUNT_W'(mrrs_mask_i) + 1'b1)

endmodule
