// Equalizer tap adaptation by CMA and decision-directed LMS, block averaged.
module pdsp_eq_adapt
  import pdsp_pkg::*;
#(
    parameter int LANES = 80,
    parameter int TAPS = 15,
    parameter int UPDATE_LANES = 8,
    localparam int ERR_W = 13,
    localparam int W_W = 24
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input eq_cfg_t i_cfg,
    input logic    i_restart,
    input logic    i_dd,
    input logic    i_freeze,
    input logic    i_pol_same,

    // input windows of the update lanes, [lane][input polarization][tap]
    input logic                                      i_win_valid,
    input tag_t                                      i_win_tag,
    input sample_t [UPDATE_LANES-1:0][1:0][TAPS-1:0] i_win,
    input tag_t                                      i_seed_tag,   // tag of the next input beat

    // filter output of the update lanes, [lane][output polarization]
    input logic                               i_out_valid,
    input tag_t                               i_out_tag,
    input eq_sample_t [UPDATE_LANES-1:0][1:0] i_out,

    // feedback
    input logic                i_fb_valid,
    input tag_t                i_fb_tag,
    input fb_sym_t [LANES-1:0] i_fb_x,
    input fb_sym_t [LANES-1:0] i_fb_y,

    output tap_t       o_taps  [4][TAPS],
    output eq_status_t o_status
);

  localparam int STRIDE = LANES / UPDATE_LANES;
  localparam int DEPTH = 1 << TAG_W;
  localparam int WIN_W = UPDATE_LANES * 2 * TAPS * $bits(sample_t);
  localparam int STORE_W = 2 * EQ_W + 2 * ERR_W;
  localparam int OUT_W = UPDATE_LANES * 2 * STORE_W;
  localparam int ESQ_W = 2 * ERR_W + 1;
  localparam int BALANCE_W = TAP_W + 8;

  // RE-SEEDS
  logic reseed;
  logic dd;

  // INPUT WINDOW STORE
  sample_t [UPDATE_LANES-1:0][1:0][TAPS-1:0] win_rd;
  logic rd_en;

  pdsp_ram_1r1w #(
      .WIDTH(WIN_W),
      .DEPTH(DEPTH)
  ) u_win_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_win_valid),
      .i_wr_addr(i_win_tag),
      .i_wr_data(i_win),
      .i_rd_en  (rd_en),
      .i_rd_addr(i_fb_tag),
      .o_rd_data(win_rd)
  );

  // CMA ERRORS AND OUTPUT STORE
  logic [15:0] radius_r;
  logic [2:0] out_valid_r;
  logic [2:0][TAG_W-1:0] out_tag_r;
  logic [UPDATE_LANES-1:0][1:0][STORE_W-1:0] store_wr;
  logic [UPDATE_LANES-1:0][1:0][STORE_W-1:0] store_rd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= '0;
    else out_valid_r <= {out_valid_r[1:0], i_out_valid};
    out_tag_r <= {out_tag_r[1:0], i_out_tag};
    radius_r  <= i_cfg.cma_radius;
  end

  for (genvar u = 0; u < UPDATE_LANES; u++) begin : g_cma_lane
    for (genvar p = 0; p < 2; p++) begin : g_cma_pol
      logic signed [ERR_W-1:0] cma_re;
      logic signed [ERR_W-1:0] cma_im;
      eq_sample_t y;

      pdsp_eq_cma u_cma (
          .i_clk   (i_clk),
          .i_y     (i_out[u][p]),
          .i_radius(radius_r),
          .o_err_re(cma_re),
          .o_err_im(cma_im),
          .o_y     (y)
      );

      assign store_wr[u][p] = {y, cma_re, cma_im};
    end
  end

  pdsp_ram_1r1w #(
      .WIDTH(OUT_W),
      .DEPTH(DEPTH)
  ) u_out_ram (
      .i_clk    (i_clk),
      .i_wr_en  (out_valid_r[2]),
      .i_wr_addr(out_tag_r[2]),
      .i_wr_data(store_wr),
      .i_rd_en  (rd_en),
      .i_rd_addr(i_fb_tag),
      .o_rd_data(store_rd)
  );

  // ERRORS
  logic dd1;
  logic signed [ERR_W-1:0] err_re[UPDATE_LANES][2];
  logic signed [ERR_W-1:0] err_im[UPDATE_LANES][2];
  sample_t window[UPDATE_LANES][2][TAPS];
  logic [2*UPDATE_LANES-1:0][ESQ_W-1:0] err_sq;
  logic [2*UPDATE_LANES-1:0][ESQ_W-1:0] mod_sq;

  for (genvar u = 0; u < UPDATE_LANES; u++) begin : g_update_lane
    fb_sym_t fb[2];

    assign fb[0] = i_fb_x[u*STRIDE];
    assign fb[1] = i_fb_y[u*STRIDE];

    pdsp_eq_update_lane #(
        .TAPS(TAPS)
    ) u_lane (
        .i_clk   (i_clk),
        .i_fb    (fb),
        .i_dd    (dd1),
        .i_stored(store_rd[u]),
        .i_window(win_rd[u]),
        .o_err_re(err_re[u]),
        .o_err_im(err_im[u]),
        .o_window(window[u]),
        .o_err_sq(err_sq[2*u+:2]),
        .o_mod_sq(mod_sq[2*u+:2])
    );
  end

  // BLOCK
  logic acc_en;
  logic acc_first;
  logic [4:0] step_shift;
  logic write;
  logic [4:0] leak_shift;
  logic end_valid;
  logic [15:0] end_err_power;
  logic [15:0] end_mod_power;
  logic end_dd;

  pdsp_eq_block #(
      .UPDATE_LANES(UPDATE_LANES)
  ) u_block (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_mu_cma_shift (i_cfg.mu_cma_shift),
      .i_mu_dd_shift  (i_cfg.mu_dd_shift),
      .i_block_shift  (i_cfg.block_shift),
      .i_leak_shift   (i_cfg.leak_shift),
      .i_reseed       (reseed),
      .i_dd           (dd),
      .i_freeze       (i_freeze),
      .i_fb_valid     (i_fb_valid),
      .i_fb_tag       (i_fb_tag),
      .i_seed_tag     (i_seed_tag),
      .o_rd_en        (rd_en),
      .o_dd           (dd1),
      .i_err_sq       (err_sq),
      .i_mod_sq       (mod_sq),
      .o_acc_en       (acc_en),
      .o_acc_first    (acc_first),
      .o_shift        (step_shift),
      .o_write        (write),
      .o_leak_shift   (leak_shift),
      .o_end_valid    (end_valid),
      .o_end_err_power(end_err_power),
      .o_end_mod_power(end_mod_power),
      .o_end_dd       (end_dd)
  );

  // TAPS
  logic signed [W_W-1:0] w_re[4][TAPS];
  logic signed [W_W-1:0] w_im[4][TAPS];
  logic signed [W_W-1:0] seed_re[4][TAPS];
  logic signed [W_W-1:0] seed_im[4][TAPS];
  logic [3:0] seed_en;

  for (genvar f = 0; f < 4; f++) begin : g_filter
    for (genvar n = 0; n < TAPS; n++) begin : g_tap
      localparam bit CENTRE = (f == FILTER_XX || f == FILTER_YY) && n == TAPS / 2;
      logic signed [ERR_W-1:0] tap_err_re[UPDATE_LANES];
      logic signed [ERR_W-1:0] tap_err_im[UPDATE_LANES];
      sample_t sample[UPDATE_LANES];

      for (genvar u = 0; u < UPDATE_LANES; u++) begin : g_lane
        assign tap_err_re[u] = err_re[u][f/2];
        assign tap_err_im[u] = err_im[u][f/2];
        assign sample[u] = window[u][f%2][n];
      end

      pdsp_eq_tap #(
          .UPDATE_LANES(UPDATE_LANES),
          .CENTRE      (CENTRE)
      ) u_tap (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_err_re    (tap_err_re),
          .i_err_im    (tap_err_im),
          .i_sample    (sample),
          .i_acc_en    (acc_en),
          .i_acc_first (acc_first),
          .i_shift     (step_shift),
          .i_write     (write),
          .i_leak_shift(leak_shift),
          .i_seed      (seed_en[f]),
          .i_seed_re   (seed_re[f][n]),
          .i_seed_im   (seed_im[f][n]),
          .o_w_re      (w_re[f][n]),
          .o_w_im      (w_im[f][n])
      );

      assign o_taps[f][n].re = TAP_W'(w_re[f][n] >>> (W_W - TAP_W));
      assign o_taps[f][n].im = TAP_W'(w_im[f][n] >>> (W_W - TAP_W));
    end
  end

  // CHECKS
  logic check_valid;
  logic over;
  logic dc_singular;
  logic [15:0] tap_energy;
  logic [15:0] err_power;
  logic check_dd;
  logic [15:0] mod_power;

  pdsp_eq_check #(
      .TAPS(TAPS)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (reseed),
      .i_valid      (end_valid),
      .i_taps       (o_taps),
      .i_err_power  (end_err_power),
      .i_dd         (end_dd),
      .i_mod_power  (end_mod_power),
      .i_tap_limit  (i_cfg.tap_limit),
      .i_err_limit  (i_cfg.err_limit),
      .i_sing_thresh(i_cfg.sing_thresh),
      .o_valid      (check_valid),
      .o_over       (over),
      .o_singular   (dc_singular),
      .o_tap_energy (tap_energy),
      .o_err_power  (err_power),
      .o_dd         (check_dd),
      .o_mod_power  (mod_power)
  );

  // RULES
  logic signed [BALANCE_W-1:0] balance;

  pdsp_eq_balance #(
      .TAPS(TAPS)
  ) u_balance (
      .i_clk    (i_clk),
      .i_taps   (o_taps),
      .o_balance(balance)
  );

  pdsp_eq_rules #(
      .TAPS(TAPS)
  ) u_rules (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_div_blocks (i_cfg.div_blocks),
      .i_cma_blocks (i_cfg.cma_blocks),
      .i_restart    (i_restart),
      .i_dd         (i_dd),
      .i_freeze     (i_freeze),
      .i_pol_same   (i_pol_same),
      .i_w_re       (w_re),
      .i_w_im       (w_im),
      .i_balance    (balance),
      .i_check_valid(check_valid),
      .i_over       (over),
      .i_dc_singular(dc_singular),
      .i_tap_energy (tap_energy),
      .i_err_power  (err_power),
      .i_check_dd   (check_dd),
      .i_mod_power  (mod_power),
      .o_reseed     (reseed),
      .o_seed       (seed_en),
      .o_seed_re    (seed_re),
      .o_seed_im    (seed_im),
      .o_dd         (dd),
      .o_status     (o_status)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Update latency, from the output beat that closes a block to the first clock its taps
  // are multiplied with. The write comes seven clocks after the feedback of that beat.
  localparam int WRITE_DELAY = 7;

  longint unsigned cycle_r;
  longint unsigned out_time_r[DEPTH];
  tag_t fb_tag_r[WRITE_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cycle_r <= 0;
    else cycle_r <= cycle_r + 1;
    if (i_out_valid) out_time_r[i_out_tag] <= cycle_r;
    fb_tag_r[0] <= i_fb_tag;
    for (int k = 1; k < WRITE_DELAY; k++) fb_tag_r[k] <= fb_tag_r[k-1];
  end

  a_update_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write |-> cycle_r + 1 - out_time_r[fb_tag_r[WRITE_DELAY-1]] <= 32)
  else $error("eq update latency %0d clocks", cycle_r + 1 - out_time_r[fb_tag_r[WRITE_DELAY-1]]);
`endif

endmodule
