// Angle-difference frequency estimator with per-symbol CORDIC angles and a step flag.
module pdsp_foe
  import pdsp_pkg::*;
#(
    parameter int LANES = 80
) (
    input logic i_clk,
    input logic i_rst_n,
    input foe_cfg_t i_cfg,
    input logic i_restart,

    input logic                   i_valid,
    input tag_t                   i_tag,
    input move_t                  i_move,
    input eq_sample_t [LANES-1:0] i_x,
    input eq_sample_t [LANES-1:0] i_y,

    input logic                i_fb_valid,
    input fb_sym_t [LANES-1:0] i_fb_x,
    input fb_sym_t [LANES-1:0] i_fb_y,

    output logic                    o_valid,
    output beat_side_t              o_side,
    output polar_t      [LANES-1:0] o_x,
    output polar_t      [LANES-1:0] o_y,
    output foe_status_t             o_status
);

  localparam int SYMBOLS = 2 * LANES;
  localparam int LATENCY = 6;
  localparam int COARSE_LATENCY = 3;
  localparam int Z_W = 14;
  localparam int CORDIC_W = EQ_W + 4;
  localparam int BEATS_PER_BLOCK = 16;
  localparam int BLOCK_TERMS = BEATS_PER_BLOCK * SYMBOLS;
  localparam int RECIP_SHIFT = 16 + $clog2(BLOCK_TERMS);
  localparam longint RECIP = ((64'd1 << (RECIP_SHIFT + 1)) / 64'(BLOCK_TERMS) + 1) / 2;
  localparam int RECIP_W = 18;
  localparam int DELTA_W = 16;  // delta in 2^-16 turn, a-posteriori range included
  localparam int ABS_W = 15;
  localparam int BEAT_SUM_W = DELTA_W + $clog2(SYMBOLS);
  localparam int SUM_W = DELTA_W + 1 + $clog2(BLOCK_TERMS);
  localparam int PROD_W = SUM_W + RECIP_W;
  localparam int EST_W = 26;  // estimate in 2^-24 turn
  localparam int EST_FRAC_W = 8;
  localparam int COARSE_W = 8;
  localparam int COARSE_DELTA_W = 7;
  localparam int COARSE_SUM_W = COARSE_DELTA_W + $clog2(SYMBOLS);
  localparam int TREE_STAGES = 3;
  localparam int FIFO_DEPTH = 4;
  localparam int STEP_SHIFT = 9;  // innovation step level, 3/32 of the beat level
  localparam int COUNT_W = 8;
  localparam logic signed [EST_W-1:0] EST_LIMIT = EST_W'(FREQ_LIMIT) <<< EST_FRAC_W;

  // CONTROL STATE
  logic aposteriori_r;
  logic [3:0] beat_index_r;
  logic [2:0] block_index_r;
  logic signed [EST_W-1:0] est_r;
  logic [7:0] bound_count_r;

  // MEASUREMENT QUEUE
  logic signed [FIFO_DEPTH-1:0][EST_W-1:0] fifo_r;
  logic [1:0] fifo_rd_r;
  logic [1:0] fifo_wr_r;
  logic [2:0] fifo_count_r;
  logic fifo_push;
  logic signed [EST_W-1:0] fifo_push_value;

  // UPDATE CANDIDATE
  logic signed [EST_W-1:0] cand_est_r;
  logic [7:0] cand_bound_r;
  logic cand_restart_r;
  logic cand_settled_r;
  logic cand_step_r;
  logic cand_far_r;  // the measurement lies beyond follow_level from the episode's base
  logic cand_valid_r;
  logic fifo_push_to_empty;
  logic signed [EST_W:0] follow_limit;

  assign follow_limit = (EST_W + 1)'(i_cfg.follow_level) <<< 10;
  assign fifo_push_to_empty = fifo_push && fifo_count_r == 0;

  // ACCEPT AND COMMIT
  logic commit;
  logic bound_restart;
  logic any_restart;
  logic signed [EST_W-1:0] est_applied;
  freq_t freq_in;
  logic [2:0] commit_blocks;

  assign commit_blocks = aposteriori_r ? 3'd4 : 3'd2;
  assign commit = i_valid && beat_index_r == 0 && block_index_r >= commit_blocks;
  assign bound_restart = commit && cand_restart_r;
  assign any_restart = i_restart || bound_restart;
  assign est_applied = bound_restart ? '0 : (commit ? cand_est_r : est_r);
  assign freq_in = freq_t'(est_applied >>> EST_FRAC_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aposteriori_r <= i_cfg.aposteriori;
      beat_index_r <= '0;
      block_index_r <= '0;
      est_r <= '0;
      bound_count_r <= '0;
    end else if (i_restart) begin
      aposteriori_r <= i_cfg.aposteriori;
      beat_index_r <= '0;
      block_index_r <= '0;
      est_r <= '0;
      bound_count_r <= '0;
    end else if (bound_restart) begin
      aposteriori_r <= i_cfg.aposteriori;
      beat_index_r <= 4'd1;
      block_index_r <= '0;
      est_r <= '0;
      bound_count_r <= '0;
    end else if (i_valid) begin
      beat_index_r <= beat_index_r + 1'b1;
      if (beat_index_r == 4'(BEATS_PER_BLOCK - 1) && block_index_r != 3'd7)
        block_index_r <= block_index_r + 1'b1;
      if (commit) begin
        est_r <= cand_est_r;
        bound_count_r <= cand_bound_r;
      end
    end
  end

  // SETTLING FLAG
  // The beat of an i_restart clock still carries the old estimate, so it stays unflagged.
  // An innovation above the step level means that the estimate lags a step, and the
  // window's tap compensation at that lag slips the receiver, so the estimate is held as
  // settling. It settles at the second update in a row at normal gain, because one update
  // can fall below the level by noise alone while the estimate still lags.
  logic settling_r;
  logic settling_beat;
  logic calm_r;  // the last update was taken at normal gain

  assign settling_beat = bound_restart || commit && cand_step_r
      || settling_r && !(commit && cand_settled_r && calm_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settling_r <= 1'b1;
      calm_r <= 1'b0;
    end else begin
      settling_r <= i_restart || settling_beat;
      if (any_restart) calm_r <= 1'b0;
      else if (commit) calm_r <= cand_settled_r && !cand_step_r;
    end
  end

  // QUIET FOLLOWING
  // With follow_level set, a settling episode flags its beats only once a measurement lies
  // beyond that level from the estimate held before the episode. Reset and restarts always
  // flag, because the estimate then starts from zero.
  logic signed [EST_W-1:0] base_r;  // estimate before the episode
  logic loud_r;
  logic loud_beat;
  logic settle_flag;

  assign loud_beat   = bound_restart || (commit ? (settling_r && loud_r) || cand_far_r : loud_r);
  assign settle_flag = settling_beat && (i_cfg.follow_level == '0 || loud_beat);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loud_r <= 1'b1;
      base_r <= '0;
    end else if (i_restart) begin
      loud_r <= 1'b1;
    end else begin
      loud_r <= loud_beat;
      if (commit && !settling_r) base_r <= est_r;
    end
  end

  // CORDIC BANK
  logic [SYMBOLS-1:0][Z_W-1:0] coarse_angle;
  logic [SYMBOLS-1:0][Z_W-1:0] fine_angle;
  logic [SYMBOLS-1:0][CORDIC_W-1:0] cordic_mag;

  for (genvar s = 0; s < SYMBOLS; s++) begin : g_cordic
    eq_sample_t sample;
    assign sample = s < LANES ? i_x[s%LANES] : i_y[s%LANES];

    pdsp_cordic_vec #(
        .IN_W(EQ_W)
    ) u_cordic (
        .i_clk         (i_clk),
        .i_re          (sample.re),
        .i_im          (sample.im),
        .o_coarse_angle(coarse_angle[s]),
        .o_angle       (fine_angle[s]),
        .o_mag         (cordic_mag[s])
    );
  end

  // BEAT SIDE PIPELINE
  localparam int PIPE = LATENCY - 1;

  logic  [PIPE-1:0] valid_pipe;
  logic  [PIPE-1:0] counted_pipe;
  logic  [PIPE-1:0] first_pipe;
  logic  [PIPE-1:0] last_pipe;
  tag_t  [PIPE-1:0] tag_pipe;
  move_t [PIPE-1:0] move_pipe;
  freq_t [PIPE-1:0] freq_pipe;
  logic  [PIPE-1:0] settling_pipe;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_pipe   <= '0;
      counted_pipe <= '0;
    end else begin
      valid_pipe   <= {valid_pipe[PIPE-2:0], i_valid};
      counted_pipe <= {counted_pipe[PIPE-2:0], i_valid && !i_restart};
      if (any_restart) counted_pipe[PIPE-1:1] <= '0;
    end
    first_pipe <= {first_pipe[PIPE-2:0], bound_restart || beat_index_r == 0};
    last_pipe <= {last_pipe[PIPE-2:0], !bound_restart && beat_index_r == 4'(BEATS_PER_BLOCK - 1)};
    tag_pipe <= {tag_pipe[PIPE-2:0], i_tag};
    move_pipe <= {move_pipe[PIPE-2:0], i_move};
    freq_pipe <= {freq_pipe[PIPE-2:0], freq_in};
    settling_pipe <= {settling_pipe[PIPE-2:0], settle_flag};
  end

  // COARSE DIFFERENCES FOR THE STEP FLAG
  // The step flag works on the angle after six iterations so that it can ride on its own
  // beat. The full angle arrives too late for the sum over the beat within the latency.
  logic [1:0][COARSE_W-1:0] coarse_prev_r;
  logic coarse_has_prev_r;
  logic signed [SYMBOLS-1:0][COARSE_DELTA_W-1:0] coarse_delta;
  logic signed [COARSE_SUM_W-1:0] coarse_sum;
  logic signed [6:0] coarse_freq;
  freq_t coarse_freq_full;
  logic [SYMBOLS-1:0][5:0] coarse_step;  // coarse difference without the estimate

  assign coarse_freq_full = freq_pipe[COARSE_LATENCY-1] + 16'sd128;
  assign coarse_freq = 7'(coarse_freq_full >>> 8);

  always_comb begin
    for (int s = 0; s < SYMBOLS; s++) begin
      logic [COARSE_W-1:0] current;
      logic [COARSE_W-1:0] previous;
      logic [5:0] wrapped;
      current = coarse_angle[s][Z_W-1-:COARSE_W];
      if (s % LANES == 0) previous = coarse_prev_r[s/LANES];
      else previous = coarse_angle[s-1][Z_W-1-:COARSE_W];
      wrapped = 6'(current - previous - COARSE_W'(coarse_freq) + 8'd32);
      coarse_delta[s] = COARSE_DELTA_W'({1'b0, wrapped}) - 7'sd32;
      coarse_step[s] = 6'(current - previous);
      if (s % LANES == 0 && !coarse_has_prev_r) begin
        coarse_delta[s] = '0;
        coarse_step[s]  = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coarse_prev_r <= '0;
      coarse_has_prev_r <= 1'b0;
    end else if (valid_pipe[COARSE_LATENCY-1]) begin
      coarse_prev_r[0]  <= coarse_angle[LANES-1][Z_W-1-:COARSE_W];
      coarse_prev_r[1]  <= coarse_angle[SYMBOLS-1][Z_W-1-:COARSE_W];
      coarse_has_prev_r <= 1'b1;
    end
  end

  pdsp_adder_tree #(
      .N     (SYMBOLS),
      .IN_W  (COARSE_DELTA_W),
      .OUT_W (COARSE_SUM_W),
      .GROUP (26),
      .STAGES(2)
  ) u_coarse_tree (
      .i_clk  (i_clk),
      .i_terms(coarse_delta),
      .o_sum  (coarse_sum)
  );

  logic step;
  logic detect_flag;
  logic [COARSE_SUM_W+1:0] coarse_magnitude;
  logic [ANGLE_W+$clog2(SYMBOLS):0] step_limit;
  logic at_bound;

  assign coarse_magnitude = {coarse_sum[COARSE_SUM_W-1] ? -coarse_sum : coarse_sum, 2'b00};
  assign step_limit = ($bits(step_limit))'(i_cfg.step_thresh) * ($bits(step_limit))'(SYMBOLS);
  assign at_bound = freq_pipe[PIPE-1] == freq_t'(FREQ_LIMIT)
      || freq_pipe[PIPE-1] == -freq_t'(FREQ_LIMIT);
  assign step = (32'(coarse_magnitude) > 32'(step_limit)) || at_bound || settling_pipe[PIPE-1]
      || detect_flag;

  pdsp_foe_step #(
      .LANES(LANES)
  ) u_step (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_step_thresh(i_cfg.step_thresh),
      .i_coarse_step(coarse_step),
      .i_beat       (valid_pipe[PIPE-1]),
      .i_freq       (freq_pipe[PIPE-1]),
      .o_flag       (detect_flag)
  );

  // OUTPUT STAGE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else o_valid <= valid_pipe[PIPE-1];
    o_side.tag  <= tag_pipe[PIPE-1];
    o_side.move <= move_pipe[PIPE-1];
    o_side.freq <= freq_pipe[PIPE-1];
    o_side.step <= step;
    for (int s = 0; s < SYMBOLS; s++) begin
      polar_t symbol;
      symbol.psi = ANGLE_W'((fine_angle[s] + Z_W'(8)) >> 4);
      symbol.mag = mag_t'(cordic_mag[s] >> 3);
      if (s < LANES) o_x[s] <= symbol;
      else o_y[s-LANES] <= symbol;
    end
  end

  // A-PRIORI DIFFERENCES
  logic out_counted_r;
  logic out_first_r;
  logic out_last_r;
  logic [1:0][ANGLE_W-1:0] psi_prev_r;
  logic psi_has_prev_r;
  logic signed [SYMBOLS-1:0][DELTA_W-1:0] delta_r;
  logic [SYMBOLS-1:0][ABS_W-1:0] delta_abs_r;
  logic delta_valid_r;
  logic delta_first_r;
  logic delta_last_r;
  freq_t delta_freq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_counted_r <= 1'b0;
    else out_counted_r <= valid_pipe[PIPE-1] && counted_pipe[PIPE-1] && !any_restart;
    out_first_r <= first_pipe[PIPE-1];
    out_last_r  <= last_pipe[PIPE-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      psi_prev_r <= '0;
      psi_has_prev_r <= 1'b0;
      delta_valid_r <= 1'b0;
    end else begin
      delta_valid_r <= out_counted_r && !any_restart;
      if (o_valid) begin
        psi_prev_r[0]  <= o_x[LANES-1].psi;
        psi_prev_r[1]  <= o_y[LANES-1].psi;
        psi_has_prev_r <= 1'b1;
      end
    end
    delta_first_r <= out_first_r;
    delta_last_r  <= out_last_r;
    delta_freq_r  <= o_side.freq;
    for (int s = 0; s < SYMBOLS; s++) begin
      logic [ANGLE_W-1:0] current;
      logic [ANGLE_W-1:0] previous;
      logic [13:0] wrapped;
      logic signed [DELTA_W-1:0] delta;
      current = s < LANES ? o_x[s%LANES].psi : o_y[s%LANES].psi;
      if (s % LANES == 0) previous = psi_prev_r[s/LANES];
      else previous = s < LANES ? o_x[s%LANES-1].psi : o_y[s%LANES-1].psi;
      wrapped = 14'({current - previous, 6'b0} - o_side.freq + 16'd8192);
      delta   = DELTA_W'({2'b00, wrapped}) - 16'sd8192;
      if (s % LANES == 0 && !psi_has_prev_r) delta = '0;
      delta_r[s] <= delta;
      delta_abs_r[s] <= ABS_W'(delta[DELTA_W-1] ? -delta : delta);
    end
  end

  // A-POSTERIORI DIFFERENCES
  // Feedback of beats accepted before a restart is skipped by counting, because the
  // feedback carries no block position of its own.
  logic [COUNT_W-1:0] outstanding_r;
  logic [COUNT_W-1:0] skip_r;
  logic [3:0] fb_index_r;
  logic fb_counted_r;
  logic fb_first_r;
  logic fb_last_r;
  logic [1:0][ANGLE_W-1:0] theta_prev_r;
  logic theta_has_prev_r;
  fb_sym_t [SYMBOLS-1:0] fb_r;
  logic signed [SYMBOLS-1:0][DELTA_W-1:0] fb_delta_r;
  logic fb_delta_valid_r;
  logic fb_delta_first_r;
  logic fb_delta_last_r;
  logic fb_take;
  logic fb_valid_r;
  logic [COUNT_W-1:0] outstanding_next;

  assign fb_take = i_fb_valid && skip_r == 0;
  assign outstanding_next = outstanding_r + COUNT_W'(i_valid) - COUNT_W'(i_fb_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      skip_r <= '0;
      fb_index_r <= '0;
      fb_valid_r <= 1'b0;
      fb_counted_r <= 1'b0;
      fb_delta_valid_r <= 1'b0;
      theta_prev_r <= '0;
      theta_has_prev_r <= 1'b0;
    end else begin
      outstanding_r <= outstanding_next;
      fb_valid_r <= i_fb_valid;
      fb_counted_r <= fb_take && !any_restart;
      fb_delta_valid_r <= fb_counted_r && !any_restart;
      if (i_restart) begin
        skip_r <= outstanding_next;
        fb_index_r <= '0;
      end else if (bound_restart) begin
        skip_r <= outstanding_next - 1'b1;
        fb_index_r <= '0;
      end else if (i_fb_valid) begin
        if (skip_r != 0) skip_r <= skip_r - 1'b1;
        else fb_index_r <= fb_index_r + 1'b1;
      end
      if (fb_valid_r) begin
        theta_prev_r[0]  <= fb_r[LANES-1].theta;
        theta_prev_r[1]  <= fb_r[SYMBOLS-1].theta;
        theta_has_prev_r <= 1'b1;
      end
    end
    fb_first_r <= fb_index_r == 0;
    fb_last_r <= fb_index_r == 4'(BEATS_PER_BLOCK - 1);
    fb_r <= {i_fb_y, i_fb_x};
    fb_delta_first_r <= fb_first_r;
    fb_delta_last_r <= fb_last_r;
    for (int s = 0; s < SYMBOLS; s++) begin
      logic [ANGLE_W-1:0] step_angle;
      logic [ANGLE_W-1:0] previous;
      previous   = s % LANES == 0 ? theta_prev_r[s/LANES] : fb_r[s-1].theta;
      step_angle = fb_r[s].theta - previous;
      if (s % LANES == 0 && !theta_has_prev_r) step_angle = '0;
      fb_delta_r[s] <= {step_angle, 6'b0};
    end
  end

  // BLOCK SUMS
  logic signed [SYMBOLS-1:0][DELTA_W-1:0] tree_terms;
  logic [TREE_STAGES-1:0] tree_valid_pipe;
  logic [TREE_STAGES-1:0] tree_first_pipe;
  logic [TREE_STAGES-1:0] tree_last_pipe;
  freq_t [TREE_STAGES-1:0] tree_freq_pipe;
  logic signed [BEAT_SUM_W-1:0] beat_sum;

  assign tree_terms = aposteriori_r ? fb_delta_r : delta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || any_restart) begin
      tree_valid_pipe <= '0;
    end else begin
      tree_valid_pipe <= {
        tree_valid_pipe[TREE_STAGES-2:0], aposteriori_r ? fb_delta_valid_r : delta_valid_r
      };
    end
    tree_first_pipe <= {
      tree_first_pipe[TREE_STAGES-2:0], aposteriori_r ? fb_delta_first_r : delta_first_r
    };
    tree_last_pipe <= {
      tree_last_pipe[TREE_STAGES-2:0], aposteriori_r ? fb_delta_last_r : delta_last_r
    };
    tree_freq_pipe <= {tree_freq_pipe[TREE_STAGES-2:0], delta_freq_r};
  end

  pdsp_adder_tree #(
      .N     (SYMBOLS),
      .IN_W  (DELTA_W),
      .OUT_W (BEAT_SUM_W),
      .GROUP (9),
      .STAGES(TREE_STAGES)
  ) u_delta_tree (
      .i_clk  (i_clk),
      .i_terms(tree_terms),
      .o_sum  (beat_sum)
  );

  logic signed [SUM_W-1:0] block_sum_r;
  logic block_done_r;
  freq_t block_freq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) block_done_r <= 1'b0;
    else
      block_done_r <= tree_valid_pipe[TREE_STAGES-1] && tree_last_pipe[TREE_STAGES-1] && !any_restart;
    if (tree_valid_pipe[TREE_STAGES-1]) begin
      if (tree_first_pipe[TREE_STAGES-1]) begin
        block_sum_r  <= SUM_W'(beat_sum);
        block_freq_r <= tree_freq_pipe[TREE_STAGES-1];
      end else begin
        block_sum_r <= block_sum_r + SUM_W'(beat_sum);
      end
    end
  end

  // MEAN BY RECIPROCAL
  logic signed [PROD_W-1:0] product_r;
  logic product_done_r;
  freq_t product_freq_r;
  logic signed [EST_W-1:0] rounded;
  logic signed [EST_W-1:0] measurement;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) product_done_r <= 1'b0;
    else product_done_r <= block_done_r && !any_restart;
    product_r <= PROD_W'(block_sum_r) * PROD_W'(RECIP);
    product_freq_r <= block_freq_r;
  end

  assign rounded = EST_W'((product_r + (PROD_W'(1) <<< (RECIP_SHIFT - 9))) >>> (RECIP_SHIFT - 8));
  assign measurement = aposteriori_r ? rounded : rounded + (EST_W'(product_freq_r) <<< EST_FRAC_W);
  assign fifo_push = product_done_r && !any_restart;
  assign fifo_push_value = measurement;

  // QUEUE OF MEASUREMENTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || any_restart) begin
      fifo_rd_r <= '0;
      fifo_wr_r <= '0;
      fifo_count_r <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wr_r <= fifo_wr_r + 1'b1;
      end
      if (commit) fifo_rd_r <= fifo_rd_r + 1'b1;
      fifo_count_r <= fifo_count_r + 3'(fifo_push) - 3'(commit);
    end
    if (fifo_push) fifo_r[fifo_wr_r] <= fifo_push_value;
  end

  // UPDATE CANDIDATE
  // The next estimate is prepared every clock from the queue head, so a commit only selects
  // a register. Commits are at least 16 beats apart, which leaves the candidate time to settle.
  always_ff @(posedge i_clk) begin
    logic signed [EST_W-1:0] innovation;
    logic signed [EST_W:0] lag;  // from the estimate before the episode
    logic signed [EST_W-1:0] magnitude;
    logic signed [EST_W-1:0] next;
    logic [3:0] shift;
    logic fast;
    logic stepped;
    logic bound;
    innovation = fifo_r[fifo_rd_r] - est_r;
    lag = (EST_W + 1)'($signed(fifo_r[fifo_rd_r])) - (EST_W + 1)'(settling_r ? base_r : est_r);
    magnitude = innovation[EST_W-1] ? -innovation : innovation;
    // A settling estimate keeps the fast gain down to half the threshold, so that the flag
    // falls closer to the carrier and noise about the threshold cannot end it early.
    fast = magnitude > (EST_W'(i_cfg.fast_thresh) <<< 10)
        || settling_r && magnitude > (EST_W'(i_cfg.fast_thresh) <<< 9);
    stepped = magnitude > (EST_W'(i_cfg.step_thresh) * EST_W'(3) <<< STEP_SHIFT);
    shift = fast ? i_cfg.m_fast : i_cfg.m;
    next = est_r + (innovation >>> shift);
    if (next > EST_LIMIT) next = EST_LIMIT;
    if (next < -EST_LIMIT) next = -EST_LIMIT;
    bound = next == EST_LIMIT || next == -EST_LIMIT;
    cand_est_r <= next;
    cand_bound_r <= bound ? (bound_count_r == 8'hFF ? bound_count_r : bound_count_r + 1'b1) : '0;
    cand_restart_r <= bound && i_cfg.bound_updates != 0 && bound_count_r + 9'd1 >= 9'(i_cfg.bound_updates);
    cand_settled_r <= !fast && !bound;
    cand_step_r <= stepped;
    cand_far_r <= lag > follow_limit || lag < -follow_limit;
    if (!i_rst_n) cand_valid_r <= 1'b0;
    else cand_valid_r <= fifo_count_r != 0 && !commit && !any_restart && !fifo_push_to_empty;
  end

  // LOCK DETECTOR
  logic lock;
  logic lock_lost;
  logic bound_restart_r;

  pdsp_foe_lock #(
      .LANES(LANES),
      .ABS_W(ABS_W)
  ) u_lock (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lock_on      (i_cfg.lock_on),
      .i_lock_off     (i_cfg.lock_off),
      .i_restart      (i_restart),
      .i_bound_restart(bound_restart),
      .i_valid        (delta_valid_r),
      .i_first        (delta_first_r),
      .i_last         (delta_last_r),
      .i_abs          (delta_abs_r),
      .o_lock         (lock),
      .o_lock_lost    (lock_lost)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) bound_restart_r <= 1'b0;
    else bound_restart_r <= bound_restart;
  end

  // STATUS
  assign o_status.freq = freq_t'(est_r >>> EST_FRAC_W);
  assign o_status.lock = lock;
  assign o_status.lock_lost = lock_lost;
  assign o_status.bound_restart = bound_restart_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_estimate_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) est_r <= EST_LIMIT && est_r >= -EST_LIMIT);
  a_freq_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_side.freq <= freq_t'(FREQ_LIMIT) && o_side.freq >= -freq_t'(FREQ_LIMIT));
  a_update_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> cand_valid_r);
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> fifo_count_r < 3'(FIFO_DEPTH));
  a_feedback_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fb_valid |-> outstanding_r != 0);
`endif

endmodule
