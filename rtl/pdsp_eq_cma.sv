// CMA error of one equalizer output symbol.
module pdsp_eq_cma
  import pdsp_pkg::*;
#(
    localparam int ERR_W = 13
) (
    input  logic                    i_clk,
    input  eq_sample_t              i_y,
    input  logic        [     15:0] i_radius,
    output logic signed [ERR_W-1:0] o_err_re,  // three clocks after i_y
    output logic signed [ERR_W-1:0] o_err_im,
    output eq_sample_t              o_y        // i_y delayed to match the errors
);

  localparam int SQ_W = 2 * EQ_W;
  localparam int DIFF_W = SQ_W + 2;
  localparam int P_W = 16;
  localparam int PROD_W = EQ_W + P_W;
  localparam int P_MAX = (1 << (P_W - 1)) - 1;
  localparam int ERR_MAX = (1 << (ERR_W - 1)) - 1;

  // MODULUS
  logic signed [SQ_W-1:0] sq_re_r;
  logic signed [SQ_W-1:0] sq_im_r;
  eq_sample_t y1_r;

  always_ff @(posedge i_clk) begin
    sq_re_r <= SQ_W'(i_y.re * i_y.re);
    sq_im_r <= SQ_W'(i_y.im * i_y.im);
    y1_r <= i_y;
  end

  // DISTANCE FROM THE RADIUS
  logic signed [DIFF_W-1:0] diff;
  logic signed [DIFF_W-1:0] diff_shifted;
  logic signed [P_W-1:0] p_r;
  eq_sample_t y2_r;

  assign diff = DIFF_W'(sq_re_r) + DIFF_W'(sq_im_r) - DIFF_W'({i_radius, 4'b0000});
  assign diff_shifted = diff >>> 9;

  always_ff @(posedge i_clk) begin
    if (diff_shifted > DIFF_W'(P_MAX)) p_r <= P_W'(P_MAX);
    else if (diff_shifted < -DIFF_W'(P_MAX) - 1) p_r <= P_W'(-P_MAX - 1);
    else p_r <= P_W'(diff_shifted);
    y2_r <= y1_r;
  end

  // ERROR
  logic signed [PROD_W-1:0] prod_re_r;
  logic signed [PROD_W-1:0] prod_im_r;

  always_ff @(posedge i_clk) begin
    prod_re_r <= PROD_W'(y2_r.re * p_r);
    prod_im_r <= PROD_W'(y2_r.im * p_r);
    o_y <= y2_r;
  end

  function automatic logic signed [ERR_W-1:0] scale(input logic signed [PROD_W-1:0] prod);
    logic signed [PROD_W-1:0] rounded;
    logic signed [ ERR_W-1:0] result;
    rounded = (prod + PROD_W'(256)) >>> 9;
    if (rounded > PROD_W'(ERR_MAX)) result = ERR_W'(ERR_MAX);
    else if (rounded < -PROD_W'(ERR_MAX) - 1) result = ERR_W'(-ERR_MAX - 1);
    else result = ERR_W'(rounded);
    return result;
  endfunction

  assign o_err_re = scale(prod_re_r);
  assign o_err_im = scale(prod_im_r);

endmodule
