module onx_tag_read #(
    parameter  type         entry_t = logic,
    parameter  int unsigned DEPTH   = 256,
    localparam int unsigned INDEX_W = $clog2(DEPTH)
) (
    input  entry_t               entries_i[DEPTH],
    input  logic   [INDEX_W-1:0] index_i,
    output entry_t               entry_o
);

  assign entry_o = entries_i[index_i];

endmodule
