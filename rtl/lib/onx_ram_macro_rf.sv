`include "onx_assert.svh"

module onx_ram_macro_rf #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  wclk_i,
    input  logic                  test_mode_i,
    input  logic                  rrst_ni,
    input  logic                  we_i,
    input  logic [ADDR_WIDTH-1:0] waddr_i,
    input  logic [     WIDTH-1:0] wdata_i,
    input  logic                  rclk_i,
    input  logic                  re_i,
    input  logic [ADDR_WIDTH-1:0] raddr_i,
    output logic [     WIDTH-1:0] rdata_o
);

  // register file macros: 32x46, 64x64 and 128x64, areas in square nanometres
  localparam int unsigned NUM_MACROS = 3;
  localparam int unsigned MacroWidth[NUM_MACROS] = '{46, 64, 64};
  localparam int unsigned MacroDepth[NUM_MACROS] = '{32, 64, 128};
  localparam int unsigned MacroArea[NUM_MACROS] = '{82413, 229324, 275188};

  function automatic int unsigned tiles(int unsigned macro_width, int unsigned macro_depth);
    return ((DEPTH + macro_depth - 1) / macro_depth) * ((WIDTH + macro_width - 1) / macro_width);
  endfunction

  // smallest total area, fewer tiles on a tie
  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    longint unsigned best_area = longint'(tiles(MacroWidth[0], MacroDepth[0])) * MacroArea[0];
    for (int unsigned macro = 1; macro < NUM_MACROS; macro++) begin
      int unsigned count = tiles(MacroWidth[macro], MacroDepth[macro]);
      longint unsigned area = longint'(count) * MacroArea[macro];
      if (area < best_area || (area == best_area && count < tiles(
              MacroWidth[best], MacroDepth[best]
          ))) begin
        best = macro;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = pick_macro();
  localparam int unsigned MACRO_WIDTH = MacroWidth[MACRO];
  localparam int unsigned MACRO_DEPTH = MacroDepth[MACRO];
  localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_WIDTH = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int unsigned WIDE = COLUMNS * MACRO_WIDTH;

  logic [ROW_WIDTH-1:0] write_row, read_row, read_row_q;
  logic [MACRO_ADDR_WIDTH-1:0] write_index, read_index;
  logic [WIDE-1:0] wdata_wide;
  logic [ROWS-1:0][WIDE-1:0] row_rdata;
  logic [WIDTH-1:0] fresh, hold_q;
  logic read_q;

  // address split
  assign write_row = ROW_WIDTH'(32'(waddr_i) >> MACRO_ADDR_WIDTH);
  assign read_row = ROW_WIDTH'(32'(raddr_i) >> MACRO_ADDR_WIDTH);
  assign write_index = MACRO_ADDR_WIDTH'(waddr_i);
  assign read_index = MACRO_ADDR_WIDTH'(raddr_i);
  assign wdata_wide = WIDE'(wdata_i);

  // macro array
  for (genvar row = 0; row < ROWS; row++) begin : gen_row
    logic row_write, row_read;

    assign row_write = we_i && write_row == ROW_WIDTH'(row);
    assign row_read  = re_i && read_row == ROW_WIDTH'(row);

    for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
      logic tile_wclk, tile_rclk;

      // Each tile's clocks run only in the cycles its row is accessed, because the macro draws its
      // full clock power on every edge whether enabled or not. A gate per tile sits beside its macro,
      // so the gated clock is not a net spread over the tiles of a row, whose delay puts the macro's
      // clock far behind the ungated flops that feed it.
      onx_clk_gate u_write_gate (
          .clk_i    (wclk_i),
          .en_i     (row_write),
          .test_en_i(test_mode_i),
          .clk_o    (tile_wclk)
      );

      onx_clk_gate u_read_gate (
          .clk_i    (rclk_i),
          .en_i     (row_read),
          .test_en_i(test_mode_i),
          .clk_o    (tile_rclk)
      );

      if (MACRO == 0) begin : gen_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (tile_wclk),
            .wen_in   (row_write),
            .waddr_in (write_index),
            .wdata_in (wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (tile_rclk),
            .ren_in   (row_read),
            .raddr_in (read_index),
            .rdata_out(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO == 1) begin : gen_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (tile_wclk),
            .wen_in   (row_write),
            .waddr_in (write_index),
            .wdata_in (wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (tile_rclk),
            .ren_in   (row_read),
            .raddr_in (read_index),
            .rdata_out(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : gen_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (tile_wclk),
            .wen_in   (row_write),
            .waddr_in (write_index),
            .wdata_in (wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (tile_rclk),
            .ren_in   (row_read),
            .raddr_in (read_index),
            .rdata_out(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  // The macro output is defined only in the cycle after a read, so the word is held here to keep the
  // wrapper's hold-until-next-read behaviour.
  always_ff @(posedge rclk_i or negedge rrst_ni) begin
    if (!rrst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= re_i;
    end
  end

  always_ff @(posedge rclk_i) begin
    if (re_i) begin
      read_row_q <= read_row;
    end
    if (read_q) begin
      hold_q <= fresh;
    end
  end

  assign fresh   = row_rdata[read_row_q][WIDTH-1:0];
  assign rdata_o = read_q ? fresh : hold_q;

  // assertions
  `ONX_ASSERT(ReadRowInRange, rclk_i, 1'b1, re_i |-> (32'(read_row) < ROWS))
  `ONX_ASSERT(WriteRowInRange, wclk_i, 1'b1, we_i |-> (32'(write_row) < ROWS))

endmodule
