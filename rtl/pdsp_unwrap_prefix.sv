// Quadrant prefix sum modulo 4 across the lanes, with the carry between valid beats.
module pdsp_unwrap_prefix #(
    parameter int LANES = 4
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic [LANES-1:0][1:0] i_jump,     // jump number modulo 4
    output logic [LANES-1:0][1:0] o_quadrant
);

  localparam int LEVELS = $clog2(LANES);

  // KOGGE-STONE PREFIX
  logic [LEVELS:0][LANES-1:0][1:0] level;

  assign level[0] = i_jump;

  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    for (genvar k = 0; k < LANES; k++) begin : g_lane
      if (k >= (1 << l)) begin : g_add
        assign level[l+1][k] = level[l][k] + level[l][k-(1<<l)];
      end else begin : g_pass
        assign level[l+1][k] = level[l][k];
      end
    end
  end

  // CARRY IN
  logic [1:0] carry_r;

  always_comb begin
    for (int k = 0; k < LANES; k++) o_quadrant[k] = carry_r + level[LEVELS][k];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) carry_r <= '0;
    else if (i_valid) carry_r <= o_quadrant[LANES-1];
  end

endmodule
