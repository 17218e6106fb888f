// Gram-Schmidt orthogonalization and lane gains for one complex sample.
module pdsp_ingress_orth #(
    parameter int IN_W   = 12,
    parameter int RHO_W  = 16,
    parameter int GAIN_W = 16,
    parameter int OUT_W  = 10
) (
    input  logic                     i_clk,
    input  logic signed [  IN_W-1:0] i_i,
    input  logic signed [  IN_W-1:0] i_q,
    input  logic signed [ RHO_W-1:0] i_rho,     // 15 fraction bits
    input  logic        [GAIN_W-1:0] i_gain_i,  // 12 fraction bits
    input  logic        [GAIN_W-1:0] i_gain_q,
    output logic signed [ OUT_W-1:0] o_i,
    output logic signed [ OUT_W-1:0] o_q
);

  localparam int RHO_FRAC = RHO_W - 1;
  localparam int GAIN_FRAC = 12;
  localparam int IN_FRAC = 2;
  localparam int PROD_W = IN_W + RHO_W;
  localparam int SCALED_W = IN_W + GAIN_W + 1;
  localparam int SCALE_SHIFT = GAIN_FRAC + IN_FRAC;

  function automatic logic signed [IN_W-1:0] sat_in(input logic signed [IN_W+1:0] value);
    logic signed [IN_W-1:0] result;
    if (value > (IN_W + 2)'((1 << (IN_W - 1)) - 1)) result = IN_W'((1 << (IN_W - 1)) - 1);
    else if (value < -(IN_W + 2)'(1 << (IN_W - 1))) result = IN_W'(-(1 << (IN_W - 1)));
    else result = value[IN_W-1:0];
    return result;
  endfunction

  function automatic logic signed [OUT_W-1:0] scale_out(input logic signed [SCALED_W-1:0] value);
    logic signed [SCALED_W-1:0] rounded;
    logic signed [OUT_W-1:0] result;
    rounded = (value + SCALED_W'(1 << (SCALE_SHIFT - 1))) >>> SCALE_SHIFT;
    if (rounded > SCALED_W'((1 << (OUT_W - 1)) - 1)) result = OUT_W'((1 << (OUT_W - 1)) - 1);
    else if (rounded < -SCALED_W'(1 << (OUT_W - 1))) result = OUT_W'(-(1 << (OUT_W - 1)));
    else result = rounded[OUT_W-1:0];
    return result;
  endfunction

  // CORRELATION PRODUCT
  logic signed [PROD_W-1:0] cross_r;
  logic signed [  IN_W-1:0] i_d1_r;
  logic signed [  IN_W-1:0] q_d1_r;

  always_ff @(posedge i_clk) begin
    cross_r <= PROD_W'(i_i * i_rho);
    i_d1_r  <= i_i;
    q_d1_r  <= i_q;
  end

  // ORTHOGONAL PART
  logic signed [PROD_W-RHO_FRAC-1:0] cross_short;
  logic signed [IN_W-1:0] i_d2_r;
  logic signed [IN_W-1:0] q_orth_r;

  assign cross_short = (PROD_W - RHO_FRAC)'((cross_r + PROD_W'(1 << (RHO_FRAC - 1))) >>> RHO_FRAC);

  always_ff @(posedge i_clk) begin
    i_d2_r   <= i_d1_r;
    q_orth_r <= sat_in((IN_W + 2)'(q_d1_r) - (IN_W + 2)'(cross_short));
  end

  // GAINS
  logic signed [SCALED_W-1:0] i_scaled_r;
  logic signed [SCALED_W-1:0] q_scaled_r;

  always_ff @(posedge i_clk) begin
    i_scaled_r <= SCALED_W'(i_d2_r * $signed({1'b0, i_gain_i}));
    q_scaled_r <= SCALED_W'(q_orth_r * $signed({1'b0, i_gain_q}));
  end

  // ROUND AND SATURATE
  logic signed [OUT_W-1:0] i_out_r;
  logic signed [OUT_W-1:0] q_out_r;

  always_ff @(posedge i_clk) begin
    i_out_r <= scale_out(i_scaled_r);
    q_out_r <= scale_out(q_scaled_r);
  end

  assign o_i = i_out_r;
  assign o_q = q_out_r;

endmodule
