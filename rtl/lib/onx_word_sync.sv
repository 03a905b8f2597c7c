`include "onx_assert.svh"

module onx_word_sync #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             src_clk_i,
    input  logic             src_rst_ni,
    input  logic             src_valid_i,
    output logic             src_busy_o,
    input  logic [WIDTH-1:0] src_data_i,
    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    output logic             dst_valid_o,
    output logic [WIDTH-1:0] dst_data_o
);

  logic capture;
  logic [WIDTH-1:0] hold_q;
  logic [WIDTH-1:0] dst_data_q;
  logic dst_valid_q;

  // The held word has no reset, because a source reset must not change it while the destination may
  // sample it. The destination word is qualified by dst_valid_o.
  always_ff @(posedge src_clk_i) begin
    if (src_valid_i) begin
      hold_q <= src_data_i;
    end
  end

  // handshake
  onx_pulse_sync u_handshake (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_pulse_i(src_valid_i),
      .src_busy_o (src_busy_o),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_pulse_o(capture)
  );

  // destination word
  always_ff @(posedge dst_clk_i) begin
    if (capture) begin
      dst_data_q <= hold_q;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_valid_q <= 1'b0;
    end else begin
      dst_valid_q <= capture;
    end
  end

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

  // assertions
  `ONX_ASSERT(ValidWhenIdle, src_clk_i, src_rst_ni, src_valid_i |-> !src_busy_o)
  `ONX_ASSERT(HoldStableWhileBusy, src_clk_i, src_rst_ni, src_busy_o |=> $stable(hold_q))
  `ONX_ASSERT_KNOWN(DstDataKnown, dst_clk_i, dst_rst_ni, dst_valid_o ? dst_data_o : '0)

endmodule
