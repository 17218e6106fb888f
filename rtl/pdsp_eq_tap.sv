// Gradient, block sum and update of one complex equalizer tap.
module pdsp_eq_tap
  import pdsp_pkg::*;
#(
    parameter int UPDATE_LANES = 8,
    parameter bit CENTRE = 1'b0,  // reset value 1.0, else 0
    localparam int ERR_W = 13,
    localparam int W_W = 24
) (
    input logic i_clk,
    input logic i_rst_n,

    // gradient stage, errors and samples of the update lanes
    input logic signed [ERR_W-1:0] i_err_re[UPDATE_LANES],
    input logic signed [ERR_W-1:0] i_err_im[UPDATE_LANES],
    input sample_t i_sample[UPDATE_LANES],

    // block sum, three clocks later
    input logic i_acc_en,
    input logic i_acc_first,

    // step, one clock later
    input logic [4:0] i_shift,

    // write, one clock later
    input  logic                  i_write,
    input  logic        [    4:0] i_leak_shift,
    input  logic                  i_seed,
    input  logic signed [W_W-1:0] i_seed_re,
    input  logic signed [W_W-1:0] i_seed_im,
    output logic signed [W_W-1:0] o_w_re,
    output logic signed [W_W-1:0] o_w_im
);

  localparam int PROD_W = ERR_W + SAMPLE_W;
  localparam int PAIR_W = PROD_W + 1;
  localparam int GRAD_W = PROD_W + 4;
  localparam int BLOCK_LOG = 4;  // a block is at most 16 beats
  localparam int ACC_W = GRAD_W + BLOCK_LOG;
  localparam int W_MAX = (1 << (W_W - 1)) - 1;
  localparam logic signed [W_W-1:0] W_ONE = W_W'(1 << (W_W - 2));

  // PRODUCTS WITH THE CONJUGATE SAMPLE
  // Both products of a component are summed in one expression, so that synthesis
  // compresses their partial products together and keeps a single carry adder.
  logic [UPDATE_LANES-1:0][PAIR_W-1:0] pairs_re_r;
  logic [UPDATE_LANES-1:0][PAIR_W-1:0] pairs_im_r;

  for (genvar u = 0; u < UPDATE_LANES; u++) begin : g_lane
    always_ff @(posedge i_clk) begin
      pairs_re_r[u] <= PAIR_W'(i_err_re[u] * i_sample[u].re) + PAIR_W'(i_err_im[u] * i_sample[u].im);
      pairs_im_r[u] <= PAIR_W'(i_err_im[u] * i_sample[u].re) - PAIR_W'(i_err_re[u] * i_sample[u].im);
    end
  end

  // LANE SUM
  logic signed [GRAD_W-1:0] grad_re;
  logic signed [GRAD_W-1:0] grad_im;

  pdsp_adder_tree #(
      .N     (UPDATE_LANES),
      .IN_W  (PAIR_W),
      .OUT_W (GRAD_W),
      .GROUP (4),
      .STAGES(2)
  ) u_sum_re (
      .i_clk  (i_clk),
      .i_terms(pairs_re_r),
      .o_sum  (grad_re)
  );

  pdsp_adder_tree #(
      .N     (UPDATE_LANES),
      .IN_W  (PAIR_W),
      .OUT_W (GRAD_W),
      .GROUP (4),
      .STAGES(2)
  ) u_sum_im (
      .i_clk  (i_clk),
      .i_terms(pairs_im_r),
      .o_sum  (grad_im)
  );

  // BLOCK SUM
  logic signed [ACC_W-1:0] acc_re_r;
  logic signed [ACC_W-1:0] acc_im_r;

  always_ff @(posedge i_clk) begin
    if (i_acc_en) begin
      acc_re_r <= i_acc_first ? ACC_W'(grad_re) : acc_re_r + ACC_W'(grad_re);
      acc_im_r <= i_acc_first ? ACC_W'(grad_im) : acc_im_r + ACC_W'(grad_im);
    end
  end

  // STEP
  // Rounding adds the last bit shifted out to the floor, which equals adding half of
  // the last kept bit before the shift and needs one shifter only.
  function automatic logic signed [W_W-1:0] step(input logic signed [ACC_W-1:0] acc,
                                                 input logic [4:0] shift);
    logic signed [  ACC_W:0] shifted;
    logic signed [ACC_W-1:0] rounded;
    logic signed [  W_W-1:0] result;
    shifted = $signed({acc, 1'b0}) >>> shift;
    rounded = shifted[ACC_W:1] + ACC_W'(shifted[0]);
    if (rounded > ACC_W'(W_MAX)) result = W_W'(W_MAX);
    else if (rounded < -ACC_W'(W_MAX) - 1) result = W_W'(-W_MAX - 1);
    else result = W_W'(rounded);
    return result;
  endfunction

  logic signed [W_W-1:0] delta_re_r;
  logic signed [W_W-1:0] delta_im_r;

  always_ff @(posedge i_clk) begin
    delta_re_r <= step(acc_re_r, i_shift);
    delta_im_r <= step(acc_im_r, i_shift);
  end

  // WRITE
  function automatic logic signed [W_W-1:0] update(input logic signed [W_W-1:0] w,
                                                   input logic signed [W_W-1:0] delta,
                                                   input logic [4:0] leak_shift);
    logic signed [W_W+1:0] sum;
    logic signed [W_W-1:0] leak;
    logic signed [W_W-1:0] result;
    // Kept out of a conditional with '0, which would make the shift logical.
    leak = '0;
    if (leak_shift != 5'd0) leak = w >>> leak_shift;
    sum = (W_W + 2)'(w) - (W_W + 2)'(delta) - (W_W + 2)'(leak);
    if (sum > (W_W + 2)'(W_MAX)) result = W_W'(W_MAX);
    else if (sum < -(W_W + 2)'(W_MAX) - 1) result = W_W'(-W_MAX - 1);
    else result = W_W'(sum);
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_w_re <= CENTRE ? W_ONE : '0;
      o_w_im <= '0;
    end else if (i_seed) begin
      o_w_re <= i_seed_re;
      o_w_im <= i_seed_im;
    end else if (i_write) begin
      o_w_re <= update(o_w_re, delta_re_r, i_leak_shift);
      o_w_im <= update(o_w_im, delta_im_r, i_leak_shift);
    end
  end

endmodule
