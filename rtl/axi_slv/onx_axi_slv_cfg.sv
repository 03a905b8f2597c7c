`include "onx_assert.svh"

module onx_axi_slv_cfg
  import onx_pkg::*;
  import onx_axi_slv_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 2
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  window_cfg_t [NUM_WINDOWS-1:0] window_cfg_i,
    input  size_code_e                    mrrs_i      [  NUM_PORTS],
    output window_t                       window_o    [NUM_WINDOWS],
    output logic        [     PAGE_W-1:0] mrrs_mask_o [  NUM_PORTS]
);

  localparam int unsigned SHIFT_W = $clog2(AXI_PAGE_W + 1);
  localparam logic [5:0] SIZE_LOG2_MIN = 6'(PAGE_W);
  localparam logic [5:0] SIZE_LOG2_MAX = 6'(AXI_ADDR_W);

  window_t window_d[NUM_WINDOWS];
  window_t window_q[NUM_WINDOWS];
  logic [PAGE_W-1:0] mrrs_mask_d[NUM_PORTS];
  logic [PAGE_W-1:0] mrrs_mask_q[NUM_PORTS];

  // window limits and translation offsets
  // base bits below the window size are ignored, so a window is aligned to its size and an axi
  // page maps onto one pcie page
  always_comb begin
    for (int unsigned w = 0; w < NUM_WINDOWS; w++) begin
      logic [5:0] size_log2;
      logic [SHIFT_W-1:0] shift;
      logic [PCIE_PAGE_W-1:0] align_mask;
      logic [AXI_PAGE_W-1:0] base;
      logic [PCIE_PAGE_W-1:0] pcie_base;

      size_log2 = window_cfg_i[w].size_log2;
      if (size_log2 < SIZE_LOG2_MIN) begin
        size_log2 = SIZE_LOG2_MIN;
      end else if (size_log2 > SIZE_LOG2_MAX) begin
        size_log2 = SIZE_LOG2_MAX;
      end
      shift = SHIFT_W'(size_log2 - SIZE_LOG2_MIN);
      align_mask = '1 << shift;
      base = window_cfg_i[w].axi_base[AXI_ADDR_W-1:PAGE_W] & align_mask[AXI_PAGE_W-1:0];
      pcie_base = window_cfg_i[w].pcie_base[PCIE_ADDR_W-1:PAGE_W] & align_mask;

      window_d[w].enable = window_cfg_i[w].enable;
      window_d[w].base = base;
      window_d[w].limit = {1'b0, base} + ((AXI_PAGE_W + 1)'(1) << shift);
      window_d[w].delta = pcie_base - PCIE_PAGE_W'(base);
      window_d[w].port = window_cfg_i[w].port;
      window_d[w].ro = window_cfg_i[w].ro;
      window_d[w].ns = window_cfg_i[w].ns;
    end
  end

  // read request size masks
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      size_code_e mrrs;
      mrrs = mrrs_i[p];
      if (mrrs > SIZE_4096) begin
        mrrs = SIZE_4096;
      end
      mrrs_mask_d[p] = PAGE_W'(size_bytes(mrrs) - 13'd1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < NUM_WINDOWS; w++) begin
        window_q[w] <= '0;
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        mrrs_mask_q[p] <= '0;
      end
    end else begin
      window_q <= window_d;
      mrrs_mask_q <= mrrs_mask_d;
    end
  end

  assign window_o = window_q;
  assign mrrs_mask_o = mrrs_mask_q;

  // bases are taken in whole pages
  logic unused_base;
  always_comb begin
    unused_base = 1'b0;
    for (int unsigned w = 0; w < NUM_WINDOWS; w++) begin
      unused_base ^= ^{window_cfg_i[w].axi_base[PAGE_W-1:0], window_cfg_i[w].pcie_base[PAGE_W-1:0]};
    end
  end

  for (genvar w = 0; w < NUM_WINDOWS; w++) begin : gen_window_assert
    `ONX_ASSERT_KNOWN(window_known_a, clk_i, rst_ni, window_q[w])
    `ONX_ASSERT(window_nonempty_a, clk_i, rst_ni,
                window_q[w].enable |-> window_q[w].limit > {1'b0, window_q[w].base})
    `ONX_ASSERT(window_aligned_a, clk_i, rst_ni,
                window_q[w].enable |-> ({1'b0, window_q[w].base} &
                                        (window_q[w].limit - {1'b0, window_q[w].base} - 1'b1)) == '0)
  end

endmodule
