// Squared norm of the clock-tone matrix, clipped entry by entry.
module pdsp_tr_det_norm #(
    parameter int M_W    = 34,
    parameter int NORM_W = 34
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_clear,
    input  logic                              i_valid,
    input  logic signed [       7:0][M_W-1:0] i_matrix,
    output logic                              o_valid,
    output logic        [NORM_W-1:0]          o_norm
);

  localparam int E_W = 16;  // clipped entry
  localparam int SHIFT = 10;

  logic [2:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) valid_r <= '0;
    else valid_r <= {valid_r[1:0], i_valid};
  end

  // CLIPPED SQUARES
  logic [7:0][2*E_W-1:0] square_r;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < 8; e++) begin
      logic signed [M_W-1:0] scaled;
      logic signed [E_W-1:0] clipped;
      scaled = $signed(i_matrix[e]) >>> SHIFT;
      if (scaled > M_W'((1 << (E_W - 1)) - 1)) clipped = E_W'((1 << (E_W - 1)) - 1);
      else if (scaled < -M_W'(1 << (E_W - 1))) clipped = E_W'(-(1 << (E_W - 1)));
      else clipped = scaled[E_W-1:0];
      square_r[e] <= (2 * E_W)'(clipped * clipped);
    end
  end

  // SUM
  logic [1:0][NORM_W-1:0] half_r;
  logic [NORM_W-1:0] norm_r;

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < 2; h++) begin
      logic [NORM_W-1:0] acc;
      acc = '0;
      for (int e = 0; e < 4; e++) acc += NORM_W'(square_r[4*h+e]);
      half_r[h] <= acc;
    end
    norm_r <= half_r[0] + half_r[1];
  end

  assign o_valid = valid_r[2];
  assign o_norm  = norm_r;

endmodule
