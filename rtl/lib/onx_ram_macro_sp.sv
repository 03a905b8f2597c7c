`include "onx_assert.svh"

module onx_ram_macro_sp #(
    parameter int unsigned WIDTH = 128,
    parameter int unsigned DEPTH = 512,
    localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk_i,
    input  logic                  test_mode_i,
    input  logic                  rst_ni,
    input  logic                  en_i,
    input  logic                  we_i,
    input  logic [ADDR_WIDTH-1:0] addr_i,
    input  logic [     WIDTH-1:0] wdata_i,
    output logic [     WIDTH-1:0] rdata_o
);

  // single-port macros 256x64 and 256x128, the narrower one for words of 64 bits or less
  localparam int unsigned MACRO_WIDTH = WIDTH > 64 ? 128 : 64;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_WIDTH = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int unsigned WIDE = COLUMNS * MACRO_WIDTH;

  logic [ROW_WIDTH-1:0] row, read_row_q;
  logic [MACRO_ADDR_WIDTH-1:0] index;
  logic [WIDE-1:0] wdata_wide;
  logic [ROWS-1:0][WIDE-1:0] row_rdata;
  logic [WIDTH-1:0] fresh, hold_q;
  logic read, read_q;

  // address split
  assign row = ROW_WIDTH'(32'(addr_i) >> MACRO_ADDR_WIDTH);
  assign index = MACRO_ADDR_WIDTH'(addr_i);
  assign wdata_wide = WIDE'(wdata_i);
  assign read = en_i && !we_i;

  // macro array
  for (genvar r = 0; r < ROWS; r++) begin : gen_row
    logic row_enable;

    assign row_enable = en_i && row == ROW_WIDTH'(r);

    for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
      logic tile_clk;

      // Each tile's clock runs only in the cycles its row is accessed, because the macro draws its full
      // clock power on every edge whether enabled or not. A gate per tile sits beside its macro, so the
      // gated clock is not a net spread over the tiles of a row, whose delay puts the macro's clock far
      // behind the ungated flops that feed it.
      onx_clk_gate u_gate (
          .clk_i    (clk_i),
          .en_i     (row_enable),
          .test_en_i(test_mode_i),
          .clk_o    (tile_clk)
      );

      if (MACRO_WIDTH == 64) begin : gen_256x64
        fakeram_256x64 u_macro (
            .clk    (tile_clk),
            .ce_in  (row_enable),
            .we_in  (we_i),
            .addr_in(index),
            .wd_in  (wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : gen_256x128
        fakeram_256x128 u_macro (
            .clk    (tile_clk),
            .ce_in  (row_enable),
            .we_in  (we_i),
            .addr_in(index),
            .wd_in  (wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  // The macro output is defined only in the cycle after a read, and a write disturbs it, so the word is
  // held here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      read_row_q <= row;
    end
    if (read_q) begin
      hold_q <= fresh;
    end
  end

  assign fresh   = row_rdata[read_row_q][WIDTH-1:0];
  assign rdata_o = read_q ? fresh : hold_q;

  // assertions
  `ONX_ASSERT(RowInRange, clk_i, 1'b1, en_i |-> (32'(row) < ROWS))

endmodule
