`include "onx_assert.svh"

module onx_skid #(
    parameter int unsigned WIDTH = 32,
    parameter bit IN_HELD_CHECK = 1'b1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  logic push, main_load;
  logic main_valid_q, skid_valid_q;
  logic [WIDTH-1:0] main_data_q, skid_data_q;

  assign push      = in_valid_i && !skid_valid_q;
  assign main_load = !main_valid_q || out_ready_i;

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (main_load) begin
      main_valid_q <= skid_valid_q || push;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      skid_valid_q <= 1'b1;
    end
  end

  // data
  always_ff @(posedge clk_i) begin
    if (main_load && (skid_valid_q || push)) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end else if (push) begin
      skid_data_q <= in_data_i;
    end
  end

  assign in_ready_o  = !skid_valid_q;
  assign out_valid_o = main_valid_q;
  assign out_data_o  = main_data_q;

  // assertions
  `ONX_ASSERT_KNOWN(InValidKnown, clk_i, rst_ni, in_valid_i)
  `ONX_ASSERT_KNOWN(OutReadyKnown, clk_i, rst_ni, out_ready_i)
  `ONX_ASSERT(SkidOnlyWhenMainFull, clk_i, rst_ni, skid_valid_q |-> main_valid_q)
  `ONX_ASSERT_STABLE(OutHeld, clk_i, rst_ni, out_valid_o, out_ready_i, out_data_o)

  // a source whose offer may change on an event this cell cannot see checks its own offer
  if (IN_HELD_CHECK) begin : gen_in_held
    `ONX_ASSERT_STABLE(InHeld, clk_i, rst_ni, in_valid_i, in_ready_o, in_data_i)
  end

endmodule
