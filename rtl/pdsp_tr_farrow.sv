// Cubic Farrow interpolator for one sample component.
module pdsp_tr_farrow
  import pdsp_pkg::*;
#(
    parameter int MU_W = 10
) (
    input  logic                                     i_clk,
    input  logic signed [         3:0][SAMPLE_W-1:0] i_taps,   // x(b-1), x(b), x(b+1), x(b+2)
    input  logic        [    MU_W-1:0]               i_mu,
    output logic signed [SAMPLE_W-1:0]               o_sample
);

  localparam int C_W = SAMPLE_W + 4;
  localparam int H3_W = C_W;
  localparam int H2_W = C_W + 1;
  localparam int H1_W = C_W + 2;
  localparam int SIXTH = 10923;  // round(2^16 / 6)
  localparam int SIXTH_W = 16;
  localparam int SIXTH_FRAC = 16;
  localparam int Q_W = H1_W + SIXTH_W;
  localparam int Y_W = SAMPLE_W + 4;
  localparam int STAGES = 5;

  function automatic logic signed [C_W-1:0] tap(input int index);
    return C_W'($signed(i_taps[index]));
  endfunction

  // POLYNOMIAL COEFFICIENTS, SIX TIMES SCALED
  logic signed [C_W-1:0] c3_r;
  logic signed [C_W-1:0] c2_r;
  logic signed [C_W-1:0] c1_r;
  logic signed [STAGES-1:0][SAMPLE_W-1:0] centre_r;
  logic [2:0][MU_W-1:0] mu_r;

  always_ff @(posedge i_clk) begin
    c3_r <= -tap(0) + 3 * tap(1) - 3 * tap(2) + tap(3);
    c2_r <= 3 * tap(0) - 6 * tap(1) + 3 * tap(2);
    c1_r <= -2 * tap(0) - 3 * tap(1) + 6 * tap(2) - tap(3);
    centre_r <= {centre_r[STAGES-2:0], i_taps[1]};
    mu_r <= {mu_r[1:0], i_mu};
  end

  // HORNER STEPS
  function automatic logic signed [H1_W+MU_W:0] times_mu(input logic signed [H1_W-1:0] value,
                                                         input logic [MU_W-1:0] mu);
    logic signed [H1_W+MU_W:0] product;
    product = (H1_W + MU_W + 1)'(value) * $signed({1'b0, mu});
    return (product + (H1_W + MU_W + 1)'(1 << (MU_W - 1))) >>> MU_W;
  endfunction

  logic signed [H3_W-1:0] h3_r;
  logic signed [H2_W-1:0] h2_r;
  logic signed [H1_W-1:0] h1_r;
  logic signed [C_W-1:0] c2_d_r;
  logic signed [1:0][C_W-1:0] c1_d_r;

  always_ff @(posedge i_clk) begin
    h3_r <= H3_W'(times_mu(H1_W'(c3_r), mu_r[0]));
    c2_d_r <= c2_r;
    c1_d_r[0] <= c1_r;
    h2_r <= H2_W'(times_mu(H1_W'(h3_r) + H1_W'(c2_d_r), mu_r[1]));
    c1_d_r[1] <= c1_d_r[0];
    h1_r <= H1_W'(times_mu(H1_W'(h2_r) + H1_W'($signed(c1_d_r[1])), mu_r[2]));
  end

  // DIVIDE BY SIX AND ADD THE CENTRE TAP
  logic signed [Q_W-1:0] sixth_product;
  logic signed [Y_W-1:0] q_r;
  logic signed [Y_W-1:0] y_sum;
  logic signed [SAMPLE_W-1:0] y_r;

  assign sixth_product = Q_W'(h1_r) * Q_W'(SIXTH);
  assign y_sum = Y_W'($signed(centre_r[4])) + q_r;

  always_ff @(posedge i_clk) begin
    q_r <= Y_W'((sixth_product + Q_W'(1 << (SIXTH_FRAC - 1))) >>> SIXTH_FRAC);
    if (y_sum > Y_W'((1 << (SAMPLE_W - 1)) - 1)) y_r <= SAMPLE_W'((1 << (SAMPLE_W - 1)) - 1);
    else if (y_sum < -Y_W'(1 << (SAMPLE_W - 1))) y_r <= SAMPLE_W'(-(1 << (SAMPLE_W - 1)));
    else y_r <= y_sum[SAMPLE_W-1:0];
  end

  assign o_sample = y_r;

endmodule
