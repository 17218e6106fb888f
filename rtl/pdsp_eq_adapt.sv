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
  localparam int REF_W = 10;
  localparam int ESQ_W = 2 * ERR_W + 1;
  localparam int ESUM_W = ESQ_W + 4;
  localparam int EACC_W = ESUM_W + 15;
  localparam int LANE_LOG = (UPDATE_LANES > 1) ? $clog2(UPDATE_LANES) : 0;
  localparam int CENTRE_TAP = TAPS / 2;
  localparam logic signed [W_W-1:0] W_ONE = W_W'(1 << (W_W - 2));
  localparam int W_MAX = (1 << (W_W - 1)) - 1;
  localparam logic [15:0] CALM_POWER = 16'd16384;  // an SNR of 9 dB
  localparam logic [15:0] HIGH_POWER = 16'd20480;  // an SNR of 8 dB
  localparam logic [15:0] MODULUS_POWER = 16'd8192;  // CMA error of a garbled modulus
  // Longer blocks are cut to this length. With the step per beat fixed, the step per block
  // grows with the block, and past it the late update makes a clean link unstable.
  localparam logic [3:0] BLOCK_SHIFT_MAX = 4'd4;
  localparam int BALANCE_W = TAP_W + 8;

  // RE-SEED REQUESTS
  logic restart;
  logic singular;
  logic move;
  logic diverge;
  logic reseed;

  // INPUT WINDOW STORE
  logic [WIN_W-1:0] win_rd;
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
  eq_sample_t [2:0][UPDATE_LANES-1:0][1:0] out_delay_r;
  logic [UPDATE_LANES-1:0][1:0][STORE_W-1:0] store_wr;
  logic [OUT_W-1:0] store_rd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_valid_r <= '0;
    else out_valid_r <= {out_valid_r[1:0], i_out_valid};
    out_tag_r   <= {out_tag_r[1:0], i_out_tag};
    out_delay_r <= {out_delay_r[1:0], i_out};
    radius_r    <= i_cfg.cma_radius;
  end

  for (genvar u = 0; u < UPDATE_LANES; u++) begin : g_cma_lane
    for (genvar p = 0; p < 2; p++) begin : g_cma_pol
      logic signed [ERR_W-1:0] cma_re;
      logic signed [ERR_W-1:0] cma_im;

      pdsp_eq_cma u_cma (
          .i_clk   (i_clk),
          .i_y     (i_out[u][p]),
          .i_radius(radius_r),
          .o_err_re(cma_re),
          .o_err_im(cma_im)
      );

      assign store_wr[u][p] = {out_delay_r[2][u][p], cma_re, cma_im};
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

  // FEEDBACK
  // Feedback of beats filtered before the last re-seed is skipped by waiting for the
  // tag of the first beat that entered after it.
  logic waiting_r;
  tag_t start_tag_r;
  logic dd_r;

  assign rd_en = i_fb_valid && !reseed && (!waiting_r || i_fb_tag == start_tag_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r   <= 1'b1;
      start_tag_r <= '0;
    end else if (reseed) begin
      waiting_r   <= 1'b1;
      start_tag_r <= i_seed_tag;
    end else if (rd_en) begin
      waiting_r <= 1'b0;
    end
  end

  logic signed [REF_W-1:0] ref_re  [UPDATE_LANES][2];
  logic signed [REF_W-1:0] ref_im  [UPDATE_LANES][2];
  logic signed [REF_W-1:0] ref_re_r[UPDATE_LANES][2];
  logic signed [REF_W-1:0] ref_im_r[UPDATE_LANES][2];

  for (genvar u = 0; u < UPDATE_LANES; u++) begin : g_ref_lane
    for (genvar p = 0; p < 2; p++) begin : g_ref_pol
      fb_sym_t fb;
      angle_t  angle;

      assign fb = (p == 0) ? i_fb_x[u*STRIDE] : i_fb_y[u*STRIDE];
      assign angle = fb.theta + angle_t'(ANGLE_QUARTER_PI)
          + {fb.dec[1], fb.dec[1] ^ fb.dec[0], {(ANGLE_W - 2) {1'b0}}};

      pdsp_eq_ref_rom u_rom (
          .i_angle(angle),
          .o_re   (ref_re[u][p]),
          .o_im   (ref_im[u][p])
      );
    end
  end

  logic v1_r;
  logic dd1_r;
  tag_t tag1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) v1_r <= 1'b0;
    else v1_r <= rd_en;
    dd1_r <= dd_r;
    tag1_r <= i_fb_tag;
    ref_re_r <= ref_re;
    ref_im_r <= ref_im;
  end

  // ERRORS
  logic v2_r;
  tag_t tag2_r;
  logic signed [ERR_W-1:0] err_re_r[UPDATE_LANES][2];
  logic signed [ERR_W-1:0] err_im_r[UPDATE_LANES][2];
  logic signed [ERR_W-1:0] mod_re_r[UPDATE_LANES][2];  // CMA error in either mode
  logic signed [ERR_W-1:0] mod_im_r[UPDATE_LANES][2];
  sample_t win_r[UPDATE_LANES][2][TAPS];

  for (genvar u = 0; u < UPDATE_LANES; u++) begin : g_err_lane
    for (genvar p = 0; p < 2; p++) begin : g_err_pol
      logic [STORE_W-1:0] stored;
      eq_sample_t y;
      logic signed [ERR_W-1:0] cma_re;
      logic signed [ERR_W-1:0] cma_im;

      assign stored = store_rd[(u*2+p)*STORE_W+:STORE_W];
      assign {y, cma_re, cma_im} = stored;

      always_ff @(posedge i_clk) begin
        err_re_r[u][p] <= dd1_r ? ERR_W'(y.re) - ERR_W'($signed(ref_re_r[u][p])) : cma_re;
        err_im_r[u][p] <= dd1_r ? ERR_W'(y.im) - ERR_W'($signed(ref_im_r[u][p])) : cma_im;
        mod_re_r[u][p] <= cma_re;
        mod_im_r[u][p] <= cma_im;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) v2_r <= 1'b0;
    else v2_r <= v1_r && !reseed;
    tag2_r <= tag1_r;
  end

  for (genvar u = 0; u < UPDATE_LANES; u++) begin : g_win_lane
    for (genvar p = 0; p < 2; p++) begin : g_win_pol
      for (genvar n = 0; n < TAPS; n++) begin : g_win_tap
        localparam int LSB = ((u * 2 + p) * TAPS + n) * $bits(sample_t);
        always_ff @(posedge i_clk) win_r[u][p][n] <= win_rd[LSB+:$bits(sample_t)];
      end
    end
  end

  // GRADIENT PIPELINE CONTROL
  logic v3_r, v4_r, v5_r;
  tag_t tag3_r, tag4_r, tag5_r;
  logic dd2_r, dd3_r, dd4_r, dd5_r;  // mode of each beat's errors

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v3_r <= 1'b0;
      v4_r <= 1'b0;
      v5_r <= 1'b0;
    end else begin
      v3_r <= v2_r && !reseed;
      v4_r <= v3_r && !reseed;
      v5_r <= v4_r && !reseed;
    end
    tag3_r <= tag2_r;
    tag4_r <= tag3_r;
    tag5_r <= tag4_r;
    dd2_r  <= dd1_r;
    dd3_r  <= dd2_r;
    dd4_r  <= dd3_r;
    dd5_r  <= dd4_r;
  end

  // ERROR POWER
  // The CMA error's power is kept in DD mode too, for the move rule.
  logic [2*UPDATE_LANES-1:0][ESQ_W-1:0] err_sq_r;
  logic [2*UPDATE_LANES-1:0][ESQ_W-1:0] mod_sq_r;
  logic signed [ESUM_W-1:0] err_sum;
  logic signed [ESUM_W-1:0] mod_sum;

  for (genvar u = 0; u < UPDATE_LANES; u++) begin : g_esq_lane
    for (genvar p = 0; p < 2; p++) begin : g_esq_pol
      logic signed [ERR_W-1:0] re;
      logic signed [ERR_W-1:0] im;
      logic signed [ERR_W-1:0] mod_re;
      logic signed [ERR_W-1:0] mod_im;
      assign re = err_re_r[u][p];
      assign im = err_im_r[u][p];
      assign mod_re = mod_re_r[u][p];
      assign mod_im = mod_im_r[u][p];

      always_ff @(posedge i_clk) begin
        err_sq_r[2*u+p] <= ESQ_W'(re * re) + ESQ_W'(im * im);
        mod_sq_r[2*u+p] <= ESQ_W'(mod_re * mod_re) + ESQ_W'(mod_im * mod_im);
      end
    end
  end

  pdsp_adder_tree #(
      .N     (2 * UPDATE_LANES),
      .IN_W  (ESQ_W),
      .OUT_W (ESUM_W),
      .GROUP (4),
      .STAGES(2)
  ) u_mod_sum (
      .i_clk  (i_clk),
      .i_terms(mod_sq_r),
      .o_sum  (mod_sum)
  );

  pdsp_adder_tree #(
      .N     (2 * UPDATE_LANES),
      .IN_W  (ESQ_W),
      .OUT_W (ESUM_W),
      .GROUP (4),
      .STAGES(2)
  ) u_err_sum (
      .i_clk  (i_clk),
      .i_terms(err_sq_r),
      .o_sum  (err_sum)
  );

  // BLOCK
  logic [14:0] count_r;
  logic [3:0] block_shift_r;
  logic [3:0] block_shift;
  logic [3:0] block_shift_cfg;
  logic first;
  logic last;
  logic [EACC_W-1:0] err_acc_r;
  logic [EACC_W-1:0] mod_acc_r;
  logic block_dd_r;  // every beat of the block so far had DD errors

  assign first = (count_r == '0);
  assign block_shift_cfg = (i_cfg.block_shift > BLOCK_SHIFT_MAX) ? BLOCK_SHIFT_MAX
      : i_cfg.block_shift;
  assign block_shift = first ? block_shift_cfg : block_shift_r;
  assign last = ({1'b0, count_r} == (16'(1) << block_shift) - 16'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || reseed) begin
      count_r <= '0;
    end else if (v5_r) begin
      count_r <= last ? '0 : count_r + 15'(1);
    end
    if (v5_r && first) block_shift_r <= block_shift_cfg;
    if (v5_r) err_acc_r <= first ? EACC_W'(err_sum) : err_acc_r + EACC_W'(err_sum);
    if (v5_r) mod_acc_r <= first ? EACC_W'(mod_sum) : mod_acc_r + EACC_W'(mod_sum);
    if (v5_r) block_dd_r <= (first || block_dd_r) && dd5_r;
  end

  // STEP
  logic last6_r;
  logic [3:0] shift6_r;
  tag_t tag6_r;
  logic [4:0] step_cma_r;
  logic [4:0] step_dd_r;
  logic [4:0] step_shift;
  logic [EACC_W-1:0] err_mean;
  logic [EACC_W-1:0] mod_mean;

  // G sums the block, so a shift that leaves out block_shift keeps the step per beat fixed.
  function automatic logic [4:0] step_of(input logic [4:0] mu);
    return (mu > 5'd7) ? mu - 5'd7 : 5'd0;
  endfunction

  // Both steps are registered a clock ahead, so that the configuration port and the mode
  // reach the wide shift of the taps through a 6-bit mux only.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last6_r <= 1'b0;
    else last6_r <= v5_r && last && !reseed;
    shift6_r   <= block_shift;
    tag6_r     <= tag5_r;
    step_cma_r <= step_of(i_cfg.mu_cma_shift);
    step_dd_r  <= step_of(i_cfg.mu_dd_shift);
  end

  assign step_shift = dd_r ? step_dd_r : step_cma_r;
  assign err_mean   = err_acc_r >> (5'(shift6_r) + 5'(LANE_LOG) + 5'd1);
  assign mod_mean   = mod_acc_r >> (5'(shift6_r) + 5'(LANE_LOG) + 5'd1);

  logic last7_r;
  logic dd7_r;
  tag_t tag7_r;
  logic [15:0] err_power7_r;
  logic [15:0] mod_power7_r;
  logic [4:0] leak_shift_r;
  logic write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last7_r <= 1'b0;
    else last7_r <= last6_r && !reseed;
    tag7_r <= tag6_r;
    dd7_r <= block_dd_r;
    err_power7_r <= (err_mean > EACC_W'(16'hFFFF)) ? 16'hFFFF : 16'(err_mean);
    mod_power7_r <= (mod_mean > EACC_W'(16'hFFFF)) ? 16'hFFFF : 16'(mod_mean);
    leak_shift_r <= i_cfg.leak_shift;
  end

  assign write = last7_r && !i_freeze && !reseed;

  // TAPS
  logic signed [W_W-1:0] w_re[4][TAPS];
  logic signed [W_W-1:0] w_im[4][TAPS];
  logic signed [W_W-1:0] seed_re[4][TAPS];
  logic signed [W_W-1:0] seed_im[4][TAPS];
  logic [3:0] seed_en;

  function automatic logic signed [W_W-1:0] negate(input logic signed [W_W-1:0] value);
    return (value == W_W'(-W_MAX - 1)) ? W_W'(W_MAX) : -value;
  endfunction

  assign seed_en[FILTER_XX] = restart || move;
  assign seed_en[FILTER_XY] = restart || move;
  assign seed_en[FILTER_YX] = reseed;
  assign seed_en[FILTER_YY] = reseed;

  // A move takes every filter's taps from move_by positions earlier, with zeros
  // shifted in at the edge.
  logic signed [2:0] move_by;

  function automatic logic signed [W_W-1:0] moved(input logic signed [W_W-1:0] taps[TAPS],
                                                  input int n, input logic signed [2:0] by);
    int from;
    from = n - int'(by);
    return (from >= 0 && from < TAPS) ? taps[from] : '0;
  endfunction

  for (genvar f = 0; f < 4; f++) begin : g_filter
    for (genvar n = 0; n < TAPS; n++) begin : g_tap
      localparam bit CENTRE = (f == FILTER_XX || f == FILTER_YY) && n == CENTRE_TAP;
      logic signed [ERR_W-1:0] err_re[UPDATE_LANES];
      logic signed [ERR_W-1:0] err_im[UPDATE_LANES];
      sample_t sample[UPDATE_LANES];

      for (genvar u = 0; u < UPDATE_LANES; u++) begin : g_lane
        assign err_re[u] = err_re_r[u][f/2];
        assign err_im[u] = err_im_r[u][f/2];
        assign sample[u] = win_r[u][f%2][n];
      end

      // Singularity: w_yy(n) = conj(w_xx(N-1-n)) and w_yx(n) = -conj(w_xy(N-1-n))
      if (f == FILTER_YY) begin : g_seed_yy
        assign seed_re[f][n] = restart ? W_W'(CENTRE ? W_ONE : '0) : move ? moved(
            w_re[f], n, move_by
        ) : w_re[FILTER_XX][TAPS-1-n];
        assign seed_im[f][n] = restart ? '0 : move ? moved(
            w_im[f], n, move_by
        ) : negate(
            w_im[FILTER_XX][TAPS-1-n]
        );
      end else if (f == FILTER_YX) begin : g_seed_yx
        assign seed_re[f][n] = restart ? '0 : move ? moved(
            w_re[f], n, move_by
        ) : negate(
            w_re[FILTER_XY][TAPS-1-n]
        );
        assign seed_im[f][n] = restart ? '0 : move ? moved(
            w_im[f], n, move_by
        ) : w_im[FILTER_XY][TAPS-1-n];
      end else begin : g_seed_x
        assign seed_re[f][n] = restart ? W_W'(CENTRE ? W_ONE : '0) : moved(w_re[f], n, move_by);
        assign seed_im[f][n] = restart ? '0 : moved(w_im[f], n, move_by);
      end

      pdsp_eq_tap #(
          .UPDATE_LANES(UPDATE_LANES),
          .CENTRE      (CENTRE)
      ) u_tap (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_err_re    (err_re),
          .i_err_im    (err_im),
          .i_sample    (sample),
          .i_acc_en    (v5_r),
          .i_acc_first (first),
          .i_shift     (step_shift),
          .i_write     (write),
          .i_leak_shift(leak_shift_r),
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
  logic check_in_r;
  logic [15:0] err_power8_r;
  logic check_valid;
  logic over;
  logic dc_singular;
  logic [15:0] tap_energy;
  logic [15:0] err_power;
  logic dd8_r;
  logic [15:0] mod_power8_r;
  logic check_dd;
  logic [15:0] mod_power;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) check_in_r <= 1'b0;
    else check_in_r <= last7_r && !reseed;
    err_power8_r <= err_power7_r;
    dd8_r <= dd7_r;
    mod_power8_r <= mod_power7_r;
  end

  pdsp_eq_check #(
      .TAPS(TAPS)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (reseed),
      .i_valid      (check_in_r),
      .i_taps       (o_taps),
      .i_err_power  (err_power8_r),
      .i_dd         (dd8_r),
      .i_mod_power  (mod_power8_r),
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

  // TAP BALANCE
  // Sum of |re| + |im| over the taps after the centre minus those before it, in all four
  // filters. It settles within four clocks of a tap write, well before the rules read it.
  localparam int SIDE_TERMS = 4 * (TAPS - 1);

  logic signed [SIDE_TERMS-1:0][TAP_W+1:0] side_terms;
  logic signed [BALANCE_W-1:0] balance;

  function automatic logic [TAP_W:0] magnitude(input logic signed [TAP_W-1:0] value);
    return value[TAP_W-1] ? (TAP_W + 1)'(-(TAP_W + 1)'(value)) : (TAP_W + 1)'(value);
  endfunction

  always_comb begin
    for (int f = 0; f < 4; f++) begin
      for (int n = 0; n < TAPS - 1; n++) begin
        int tap;
        logic signed [TAP_W+1:0] size;
        tap = (n < CENTRE_TAP) ? n : n + 1;
        size = (TAP_W + 2)'(magnitude(o_taps[f][tap].re)) +
            (TAP_W + 2)'(magnitude(o_taps[f][tap].im));
        side_terms[f*(TAPS-1)+n] = (tap < CENTRE_TAP) ? -size : size;
      end
    end
  end

  pdsp_adder_tree #(
      .N     (SIDE_TERMS),
      .IN_W  (TAP_W + 2),
      .OUT_W (BALANCE_W),
      .GROUP (4),
      .STAGES(3)
  ) u_balance (
      .i_clk  (i_clk),
      .i_terms(side_terms),
      .o_sum  (balance)
  );

  // MOVE
  // Once DD has given 16 calm blocks in a row, a block of DD errors far above the noise,
  // with a CMA error showing that the modulus is garbled too, means that the symbols sit
  // a half symbol away from where the taps expect them, which an oscillator step through
  // dispersion causes. A carrier fault leaves the modulus alone and moves nothing. Two
  // such blocks in a row move the taps by one position towards the lighter side, then
  // by two the other way, then back, one trial per two blocks of new beats, and the
  // cycle repeats while the error stays high. Before the calm blocks DD may still be
  // pulling in the phase, so nothing moves.
  // The high level is 2.5 times the noise of calm blocks and at least HIGH_POWER. A fixed
  // level that is safe on a 10 dB link misses many garbled blocks of a clean link, which
  // can read as low as 22,000 after an oscillator step.
  logic [3:0] move_calm_r;
  logic move_ready_r;
  logic move_armed_r;
  logic [1:0] move_trial_r;
  logic move_right_r;
  logic move_high;
  logic [15:0] move_noise_r;  // smoothed err_power of calm DD blocks
  logic [16:0] move_noise_diff;
  logic [17:0] move_level;
  logic move_calm;

  assign move_calm = check_dd && err_power < CALM_POWER;
  assign move_noise_diff = {1'b0, err_power} - {1'b0, move_noise_r};
  assign move_level = {1'b0, move_noise_r, 1'b0} + 18'(move_noise_r >> 1);
  assign move_high = 18'(err_power) > move_level && err_power > HIGH_POWER
      && mod_power > MODULUS_POWER;
  assign move = check_valid && !i_freeze && !diverge && !i_restart && check_dd && move_high
      && move_ready_r && move_armed_r;

  always_comb begin
    logic right;
    right = (move_trial_r == 2'd0) ? balance <= 0 : move_right_r;
    case (move_trial_r)
      2'd1: move_by = right ? -3'sd2 : 3'sd2;
      default: move_by = right ? 3'sd1 : -3'sd1;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart) begin
      move_calm_r  <= '0;
      move_ready_r <= 1'b0;
      move_armed_r <= 1'b0;
      move_trial_r <= '0;
      move_right_r <= 1'b0;
      move_noise_r <= CALM_POWER;
    end else if (check_valid && !i_freeze) begin
      if (move_calm) begin
        move_noise_r <= 16'($signed({1'b0, move_noise_r}) + ($signed(move_noise_diff) >>> 4));
      end
      if (!move_calm) move_calm_r <= '0;
      else if (move_calm_r != '1) move_calm_r <= move_calm_r + 4'd1;
      if (!check_dd) move_ready_r <= 1'b0;
      else if (move_calm_r == '1 && err_power < CALM_POWER) move_ready_r <= 1'b1;
      if (!check_dd || !move_high) begin
        move_armed_r <= 1'b0;
        move_trial_r <= '0;
      end else if (move) begin
        move_armed_r <= 1'b0;
        move_trial_r <= (move_trial_r == 2'd2) ? 2'd0 : move_trial_r + 2'd1;
        if (move_trial_r == 2'd0) move_right_r <= balance <= 0;
      end else begin
        move_armed_r <= 1'b1;
      end
    end
  end

  // MODE, DIVERGENCE AND SINGULARITY
  logic [3:0] over_count_r;
  logic [4:0] blocks_r;
  logic [4:0] blocks_next;
  logic pol_same_r;
  logic converged_r;
  logic diverged_r;
  logic singular_r;
  logic [15:0] tap_energy_r;
  logic [15:0] err_power_r;

  assign diverge = check_valid && !i_freeze && over && i_cfg.div_blocks != '0
      && ({1'b0, over_count_r} + 5'd1 >= {1'b0, i_cfg.div_blocks});
  assign singular = check_valid && !i_freeze && !diverge && !i_restart && !move
      && (dc_singular || pol_same_r);
  assign restart = i_restart || diverge;
  assign reseed = restart || singular || move;
  assign blocks_next = (blocks_r == 5'd31) ? blocks_r : blocks_r + 5'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      over_count_r <= '0;
      blocks_r <= '0;
      dd_r <= 1'b0;
      converged_r <= 1'b0;
      pol_same_r <= 1'b0;
      diverged_r <= 1'b0;
      singular_r <= 1'b0;
      tap_energy_r <= '0;
      err_power_r <= '0;
    end else begin
      diverged_r <= diverge;
      singular_r <= singular;

      if (i_pol_same) pol_same_r <= 1'b1;
      else if (singular || restart) pol_same_r <= 1'b0;

      if (check_valid) begin
        tap_energy_r <= tap_energy;
        err_power_r  <= err_power;
      end

      if (restart) begin
        over_count_r <= '0;
        blocks_r <= '0;
        dd_r <= 1'b0;
        converged_r <= 1'b0;
      end else if (check_valid) begin
        blocks_r <= blocks_next;
        dd_r <= i_dd && blocks_next >= {1'b0, i_cfg.cma_blocks};
        converged_r <= blocks_next >= {1'b0, i_cfg.cma_blocks} && !over;
        if (!i_freeze) over_count_r <= over ? over_count_r + 4'd1 : '0;
      end
    end
  end

  assign o_status.dd = dd_r;
  assign o_status.converged = converged_r;
  assign o_status.diverged = diverged_r;
  assign o_status.singular = singular_r;
  assign o_status.tap_energy = tap_energy_r;
  assign o_status.err_power = err_power_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Update latency, from the output beat that closes a block to the first clock its taps
  // are multiplied with.
  longint unsigned cycle_r;
  longint unsigned out_time_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cycle_r <= 0;
    else cycle_r <= cycle_r + 1;
    if (i_out_valid) out_time_r[i_out_tag] <= cycle_r;
  end

  a_update_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write |-> cycle_r + 1 - out_time_r[tag7_r] <= 32)
  else $error("eq update latency %0d clocks", cycle_r + 1 - out_time_r[tag7_r]);

  a_reseed_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({diverge, singular, move}));

  a_write_after_seed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reseed |=> !v2_r);
`endif

endmodule
