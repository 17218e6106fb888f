// Square of an unsigned value from the upper half of the partial products.
module pdsp_square #(
    parameter int W = 16
) (
    input  logic [  W-1:0] i_value,
    output logic [2*W-1:0] o_square
);

  // Row i holds x_i * 2^(2i) and the cross terms x_i * x_j * 2^(i+j+1) for j > i, so each
  // cross term is taken once instead of twice.
  logic [W-1:0][2*W-1:0] rows;

  for (genvar i = 0; i < W - 1; i++) begin : g_row
    assign rows[i] = i_value[i] ? ((2 * W)'({i_value[W-1:i+1], 2'b01}) << (2 * i)) : '0;
  end

  assign rows[W-1] = i_value[W-1] ? (2 * W)'(1) << (2 * W - 2) : '0;

  always_comb begin
    o_square = '0;
    for (int i = 0; i < W; i++) o_square = o_square + rows[i];
  end

endmodule
