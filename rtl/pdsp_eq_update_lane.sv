// Errors, error powers and input window of one equalizer update lane.
module pdsp_eq_update_lane
  import pdsp_pkg::*;
#(
    parameter int TAPS = 15,
    localparam int ERR_W = 13,
    localparam int STORE_W = 2 * EQ_W + 2 * ERR_W,
    localparam int ESQ_W = 2 * ERR_W + 1
) (
    input logic i_clk,

    // feedback of the lane's symbol on each output polarization
    input fb_sym_t i_fb[2],

    // stores of the same beat and the mode of its errors, one clock later
    input logic                       i_dd,
    input logic    [1:0][STORE_W-1:0] i_stored,  // output and CMA error, [polarization]
    input sample_t [1:0][   TAPS-1:0] i_window,  // [input polarization][tap]

    // gradient inputs, two clocks after i_fb
    output logic signed [ERR_W-1:0] o_err_re[2],
    output logic signed [ERR_W-1:0] o_err_im[2],
    output sample_t                 o_window[2][TAPS],

    // error powers, three clocks after i_fb
    output logic [1:0][ESQ_W-1:0] o_err_sq,
    output logic [1:0][ESQ_W-1:0] o_mod_sq   // of the CMA error in either mode
);

  localparam int REF_W = 10;

  for (genvar p = 0; p < 2; p++) begin : g_pol
    // DECIDED SYMBOL ROTATED BY THE PHASE
    angle_t angle;
    logic signed [REF_W-1:0] ref_re;
    logic signed [REF_W-1:0] ref_im;
    logic signed [REF_W-1:0] ref_re_r;
    logic signed [REF_W-1:0] ref_im_r;

    assign angle = i_fb[p].theta + angle_t'(ANGLE_QUARTER_PI)
        + {i_fb[p].dec[1], i_fb[p].dec[1] ^ i_fb[p].dec[0], {(ANGLE_W - 2) {1'b0}}};

    pdsp_eq_ref_rom u_rom (
        .i_angle(angle),
        .o_re   (ref_re),
        .o_im   (ref_im)
    );

    always_ff @(posedge i_clk) begin
      ref_re_r <= ref_re;
      ref_im_r <= ref_im;
    end

    // ERRORS
    eq_sample_t y;
    logic signed [ERR_W-1:0] cma_re;
    logic signed [ERR_W-1:0] cma_im;
    logic signed [ERR_W-1:0] mod_re_r;
    logic signed [ERR_W-1:0] mod_im_r;

    assign {y, cma_re, cma_im} = i_stored[p];

    always_ff @(posedge i_clk) begin
      o_err_re[p] <= i_dd ? ERR_W'(y.re) - ERR_W'($signed(ref_re_r)) : cma_re;
      o_err_im[p] <= i_dd ? ERR_W'(y.im) - ERR_W'($signed(ref_im_r)) : cma_im;
      mod_re_r <= cma_re;
      mod_im_r <= cma_im;
      for (int n = 0; n < TAPS; n++) o_window[p][n] <= i_window[p][n];
    end

    // ERROR POWER
    always_ff @(posedge i_clk) begin
      o_err_sq[p] <= ESQ_W'(o_err_re[p] * o_err_re[p]) + ESQ_W'(o_err_im[p] * o_err_im[p]);
      o_mod_sq[p] <= ESQ_W'(mod_re_r * mod_re_r) + ESQ_W'(mod_im_r * mod_im_r);
    end
  end

endmodule
