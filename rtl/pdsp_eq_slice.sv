// One output lane of the butterfly, both polarizations.
module pdsp_eq_slice
  import pdsp_pkg::*;
#(
    parameter int TAPS = 15
) (
    input  logic       i_clk,
    input  sample_t    i_win_x[TAPS],        // index n multiplies tap n
    input  sample_t    i_win_y[TAPS],
    input  tap_t       i_taps [   4][TAPS],
    output eq_sample_t o_x,
    output eq_sample_t o_y
);

  localparam int PROD_W = TAP_W + SAMPLE_W;
  localparam int TERMS = 4 * TAPS;
  localparam int ACC_W = PROD_W + 6;
  localparam int OUT_MAX = (1 << (EQ_W - 1)) - 1;
  localparam int OUT_MIN = -(1 << (EQ_W - 1));

  // PRODUCTS
  logic signed [PROD_W-1:0] prod_rr_r[4][TAPS];
  logic signed [PROD_W-1:0] prod_ii_r[4][TAPS];
  logic signed [PROD_W-1:0] prod_ri_r[4][TAPS];
  logic signed [PROD_W-1:0] prod_ir_r[4][TAPS];

  for (genvar f = 0; f < 4; f++) begin : g_filter
    for (genvar n = 0; n < TAPS; n++) begin : g_tap
      sample_t sample;
      assign sample = (f == FILTER_XX || f == FILTER_YX) ? i_win_x[n] : i_win_y[n];

      pdsp_eq_slice_product u_product (
          .i_clk   (i_clk),
          .i_tap   (i_taps[f][n]),
          .i_sample(sample),
          .o_rr    (prod_rr_r[f][n]),
          .o_ii    (prod_ii_r[f][n]),
          .o_ri    (prod_ri_r[f][n]),
          .o_ir    (prod_ir_r[f][n])
      );
    end
  end

  // TERMS PER OUTPUT COMPONENT
  logic [TERMS-1:0][PROD_W-1:0] terms_xr;
  logic [TERMS-1:0][PROD_W-1:0] terms_xi;
  logic [TERMS-1:0][PROD_W-1:0] terms_yr;
  logic [TERMS-1:0][PROD_W-1:0] terms_yi;

  for (genvar n = 0; n < TAPS; n++) begin : g_terms
    assign terms_xr[4*n+0] = prod_rr_r[FILTER_XX][n];
    assign terms_xr[4*n+1] = -prod_ii_r[FILTER_XX][n];
    assign terms_xr[4*n+2] = prod_rr_r[FILTER_XY][n];
    assign terms_xr[4*n+3] = -prod_ii_r[FILTER_XY][n];
    assign terms_xi[4*n+0] = prod_ri_r[FILTER_XX][n];
    assign terms_xi[4*n+1] = prod_ir_r[FILTER_XX][n];
    assign terms_xi[4*n+2] = prod_ri_r[FILTER_XY][n];
    assign terms_xi[4*n+3] = prod_ir_r[FILTER_XY][n];
    assign terms_yr[4*n+0] = prod_rr_r[FILTER_YX][n];
    assign terms_yr[4*n+1] = -prod_ii_r[FILTER_YX][n];
    assign terms_yr[4*n+2] = prod_rr_r[FILTER_YY][n];
    assign terms_yr[4*n+3] = -prod_ii_r[FILTER_YY][n];
    assign terms_yi[4*n+0] = prod_ri_r[FILTER_YX][n];
    assign terms_yi[4*n+1] = prod_ir_r[FILTER_YX][n];
    assign terms_yi[4*n+2] = prod_ri_r[FILTER_YY][n];
    assign terms_yi[4*n+3] = prod_ir_r[FILTER_YY][n];
  end

  // ADDER TREES
  logic signed [ACC_W-1:0] acc_xr;
  logic signed [ACC_W-1:0] acc_xi;
  logic signed [ACC_W-1:0] acc_yr;
  logic signed [ACC_W-1:0] acc_yi;

  pdsp_adder_tree #(
      .N     (TERMS),
      .IN_W  (PROD_W),
      .OUT_W (ACC_W),
      .GROUP (4),
      .STAGES(3)
  ) u_sum_xr (
      .i_clk  (i_clk),
      .i_terms(terms_xr),
      .o_sum  (acc_xr)
  );

  pdsp_adder_tree #(
      .N     (TERMS),
      .IN_W  (PROD_W),
      .OUT_W (ACC_W),
      .GROUP (4),
      .STAGES(3)
  ) u_sum_xi (
      .i_clk  (i_clk),
      .i_terms(terms_xi),
      .o_sum  (acc_xi)
  );

  pdsp_adder_tree #(
      .N     (TERMS),
      .IN_W  (PROD_W),
      .OUT_W (ACC_W),
      .GROUP (4),
      .STAGES(3)
  ) u_sum_yr (
      .i_clk  (i_clk),
      .i_terms(terms_yr),
      .o_sum  (acc_yr)
  );

  pdsp_adder_tree #(
      .N     (TERMS),
      .IN_W  (PROD_W),
      .OUT_W (ACC_W),
      .GROUP (4),
      .STAGES(3)
  ) u_sum_yi (
      .i_clk  (i_clk),
      .i_terms(terms_yi),
      .o_sum  (acc_yi)
  );

  // ROUND AND SATURATE
  function automatic logic signed [EQ_W-1:0] scale(input logic signed [ACC_W-1:0] acc);
    logic signed [ACC_W-1:0] rounded;
    logic signed [ EQ_W-1:0] result;
    rounded = (acc + ACC_W'(2048)) >>> 12;
    if (rounded > ACC_W'(OUT_MAX)) result = EQ_W'(OUT_MAX);
    else if (rounded < ACC_W'(OUT_MIN)) result = EQ_W'(OUT_MIN);
    else result = EQ_W'(rounded);
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    o_x.re <= scale(acc_xr);
    o_x.im <= scale(acc_xi);
    o_y.re <= scale(acc_yr);
    o_y.im <= scale(acc_yi);
  end

endmodule
