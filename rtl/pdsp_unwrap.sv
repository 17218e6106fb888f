// Biased quadrant unwrap, angle decisions and SNR-scaled LLRs, with feedback to eq and foe.
module pdsp_unwrap
  import pdsp_pkg::*;
#(
    parameter int LANES = 80
) (
    input logic i_clk,
    input logic i_rst_n,
    input unwrap_cfg_t i_cfg,

    input logic                   i_valid,
    input beat_side_t             i_side,
    input cpe_sym_t   [LANES-1:0] i_x,
    input cpe_sym_t   [LANES-1:0] i_y,

    output logic                   o_valid,
    output beat_side_t             o_side,
    output soft_sym_t  [LANES-1:0] o_x,
    output soft_sym_t  [LANES-1:0] o_y,

    output logic                o_fb_valid,
    output tag_t                o_fb_tag,
    output fb_sym_t [LANES-1:0] o_fb_x,
    output fb_sym_t [LANES-1:0] o_fb_y,

    output unwrap_status_t o_status
);

  localparam int DIFF_W = 17;
  localparam int QUARTER = 8192;  // pi/4 in 2^-16 turn
  localparam int TRIG_W = 9;
  localparam int SOFT_W = 13;
  localparam int MAG2_W = 12;
  localparam int SCALE_W = 16;
  localparam int STAT_W = 16;  // mu and nu, 1/16 units
  localparam int VALUES = 4 * LANES;  // soft values per beat
  localparam int BLOCK_VALUES = 16 * VALUES;
  localparam int RECIP_SHIFT = 16 + $clog2(BLOCK_VALUES);
  localparam longint RECIP = ((64'd1 << (RECIP_SHIFT + 1)) / 64'(BLOCK_VALUES) + 1) / 2;
  localparam int TREE_STAGES = 3;
  localparam int ABS_BEAT_W = MAG2_W + 1 + $clog2(VALUES);
  localparam int DEV_BEAT_W = STAT_W + 2 + $clog2(VALUES);
  localparam int ABS_BLOCK_W = ABS_BEAT_W + 4;
  localparam int DEV_BLOCK_W = DEV_BEAT_W + 4;
  localparam logic [SCALE_W-1:0] SCALE_RESET = 16'd4096;

  // JUMP NUMBERS
  logic s1_valid_r;
  beat_side_t s1_side_r;
  cpe_sym_t [1:0][LANES-1:0] s1_sym_r;
  logic [1:0][LANES-1:0][1:0] s1_jump_r;
  logic [1:0][LANES-1:0] s1_flag_r;
  rel_t [1:0][LANES-1:0] s1_rel_r;
  qangle_t [1:0] phi_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      phi_prev_r <= '0;
    end else begin
      s1_valid_r <= i_valid;
      if (i_valid) begin
        phi_prev_r[0] <= i_x[LANES-1].phi;
        phi_prev_r[1] <= i_y[LANES-1].phi;
      end
    end
    s1_side_r <= i_side;
    s1_sym_r  <= {i_y, i_x};
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < LANES; l++) begin
        logic [QANGLE_W-1:0] current;
        logic [QANGLE_W-1:0] previous;
        logic signed [DIFF_W-1:0] diff;
        logic [DIFF_W-1:0] distance;
        logic [DIFF_W-1:0] margin;
        current = p == 0 ? i_x[l].phi : i_y[l].phi;
        if (l == 0) previous = phi_prev_r[p];
        else previous = p == 0 ? i_x[l-1].phi : i_y[l-1].phi;
        diff = ((DIFF_W'({1'b0, current}) - DIFF_W'({1'b0, previous})) <<< 6)
            - DIFF_W'(i_side.freq);
        distance = diff[DIFF_W-1] ? -diff : diff;
        margin = distance >= DIFF_W'(QUARTER) ? distance - DIFF_W'(QUARTER)
            : DIFF_W'(QUARTER) - distance;
        if (diff < -DIFF_W'(QUARTER)) s1_jump_r[p][l] <= 2'd1;
        else if (diff > DIFF_W'(QUARTER)) s1_jump_r[p][l] <= 2'd3;
        else s1_jump_r[p][l] <= 2'd0;
        s1_flag_r[p][l] <= diff < -DIFF_W'(QUARTER) || diff > DIFF_W'(QUARTER);
        s1_rel_r[p][l]  <= (margin >> 6) > 255 ? 8'd255 : rel_t'(margin >> 6);
      end
    end
  end

  // QUADRANTS
  logic [1:0][LANES-1:0][1:0] quadrant;

  for (genvar p = 0; p < 2; p++) begin : g_prefix
    pdsp_unwrap_prefix #(
        .LANES(LANES)
    ) u_prefix (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (s1_valid_r),
        .i_jump    (s1_jump_r[p]),
        .o_quadrant(quadrant[p])
    );
  end

  logic s2_valid_r;
  beat_side_t s2_side_r;
  cpe_sym_t [1:0][LANES-1:0] s2_sym_r;
  angle_t [1:0][LANES-1:0] s2_theta_r;
  logic [1:0][LANES-1:0] s2_flag_r;
  rel_t [1:0][LANES-1:0] s2_rel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r;
    s2_side_r <= s1_side_r;
    s2_sym_r  <= s1_sym_r;
    s2_flag_r <= s1_flag_r;
    s2_rel_r  <= s1_rel_r;
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < LANES; l++) begin
        s2_theta_r[p][l] <= {quadrant[p][l], s1_sym_r[p][l].phi};
      end
    end
  end

  // DECISIONS AND FEEDBACK
  logic signed [1:0][LANES-1:0][TRIG_W-1:0] cos_e;
  logic signed [1:0][LANES-1:0][TRIG_W-1:0] sin_e;
  angle_t [1:0][LANES-1:0] error_angle;

  for (genvar p = 0; p < 2; p++) begin : g_trig_pol
    for (genvar l = 0; l < LANES; l++) begin : g_trig_lane
      assign error_angle[p][l] = s2_sym_r[p][l].psi - s2_theta_r[p][l];

      pdsp_sincos u_sincos (
          .i_angle(error_angle[p][l]),
          .o_cos  (cos_e[p][l]),
          .o_sin  (sin_e[p][l])
      );
    end
  end

  logic s3_valid_r;
  beat_side_t s3_side_r;
  logic [1:0][LANES-1:0][1:0] s3_dec_r;
  mag_t [1:0][LANES-1:0] s3_mag_r;
  logic signed [1:0][LANES-1:0][TRIG_W-1:0] s3_cos_r;
  logic signed [1:0][LANES-1:0][TRIG_W-1:0] s3_sin_r;
  logic [1:0][LANES-1:0] s3_flag_r;
  rel_t [1:0][LANES-1:0] s3_rel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      o_fb_valid <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      o_fb_valid <= s2_valid_r;
    end
    s3_side_r <= s2_side_r;
    s3_flag_r <= s2_flag_r;
    s3_rel_r  <= s2_rel_r;
    s3_cos_r  <= cos_e;
    s3_sin_r  <= sin_e;
    o_fb_tag  <= s2_side_r.tag;
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < LANES; l++) begin
        logic [1:0] dec;
        dec = {error_angle[p][l][9], error_angle[p][l][9] ^ error_angle[p][l][8]};
        s3_dec_r[p][l] <= dec;
        s3_mag_r[p][l] <= s2_sym_r[p][l].mag;
        if (p == 0) begin
          o_fb_x[l].theta <= s2_theta_r[p][l];
          o_fb_x[l].dec   <= dec;
        end else begin
          o_fb_y[l].theta <= s2_theta_r[p][l];
          o_fb_y[l].dec   <= dec;
        end
      end
    end
  end

  // SOFT VALUES
  logic s4_valid_r;
  beat_side_t s4_side_r;
  logic [1:0][LANES-1:0][1:0] s4_dec_r;
  logic signed [1:0][LANES-1:0][1:0][SOFT_W-1:0] s4_soft_r;
  logic [1:0][LANES-1:0] s4_flag_r;
  rel_t [1:0][LANES-1:0] s4_rel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s4_valid_r <= 1'b0;
    else s4_valid_r <= s3_valid_r;
    s4_side_r <= s3_side_r;
    s4_dec_r  <= s3_dec_r;
    s4_flag_r <= s3_flag_r;
    s4_rel_r  <= s3_rel_r;
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < LANES; l++) begin
        logic signed [MAG_W+TRIG_W:0] product_cos;
        logic signed [MAG_W+TRIG_W:0] product_sin;
        product_cos = $signed({1'b0, s3_mag_r[p][l]}) * $signed(s3_cos_r[p][l]);
        product_sin = $signed({1'b0, s3_mag_r[p][l]}) * $signed(s3_sin_r[p][l]);
        s4_soft_r[p][l][0] <= SOFT_W'(product_cos >>> 8);
        s4_soft_r[p][l][1] <= SOFT_W'(product_sin >>> 8);
      end
    end
  end

  // SCALE BLOCKS
  logic [3:0] beat_index_r;
  logic [1:0] block_index_r;
  logic commit;
  logic [STAT_W-1:0] mean_r;  // mu
  logic [STAT_W-1:0] spread_r;  // nu
  logic [SCALE_W-1:0] scale_r;  // G
  logic [STAT_W-1:0] cand_mean_r;
  logic [STAT_W-1:0] cand_spread_r;
  logic [SCALE_W-1:0] cand_scale_r;
  logic [2:0] cand_age_r;
  logic [STAT_W-1:0] mean_used;
  logic [SCALE_W-1:0] scale_used;

  assign commit = s4_valid_r && beat_index_r == 0 && block_index_r == 2'd2;
  assign mean_used = commit ? cand_mean_r : mean_r;
  assign scale_used = commit ? cand_scale_r : scale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_index_r <= '0;
      block_index_r <= '0;
      mean_r <= '0;
      spread_r <= '0;
      scale_r <= SCALE_RESET;
    end else if (s4_valid_r) begin
      beat_index_r <= beat_index_r + 1'b1;
      if (beat_index_r == 4'd15 && block_index_r != 2'd2) block_index_r <= block_index_r + 1'b1;
      if (commit) begin
        mean_r   <= cand_mean_r;
        spread_r <= cand_spread_r;
        scale_r  <= cand_scale_r;
      end
    end
  end

  // LLR OUTPUT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_valid <= 1'b0;
    else o_valid <= s4_valid_r;
    o_side <= s4_side_r;
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < LANES; l++) begin
        soft_sym_t symbol;
        logic signed [LLR_W-1:0] llr[2];
        for (int axis = 0; axis < 2; axis++) begin
          logic signed [SOFT_W+SCALE_W:0] scaled;
          scaled = (SOFT_W + SCALE_W + 1)'($signed(s4_soft_r[p][l][axis])) *
              $signed({1'b0, scale_used});
          scaled = (scaled + (SOFT_W + SCALE_W + 1)'(32768)) >>> 16;
          if (scaled > 127) llr[axis] = 8'sd127;
          else if (scaled < -127) llr[axis] = -8'sd127;
          else llr[axis] = LLR_W'(scaled);
        end
        symbol.dec  = s4_dec_r[p][l];
        symbol.llr0 = llr[0];
        symbol.llr1 = llr[1];
        symbol.rel  = s4_rel_r[p][l];
        symbol.jump = s4_flag_r[p][l];
        if (p == 0) o_x[l] <= symbol;
        else o_y[l] <= symbol;
      end
    end
  end

  // BLOCK STATISTICS
  logic signed [VALUES-1:0][MAG2_W:0] abs_terms;
  logic signed [VALUES-1:0][STAT_W+1:0] dev_terms;
  logic signed [ABS_BEAT_W-1:0] abs_beat;
  logic signed [DEV_BEAT_W-1:0] dev_beat;
  logic [TREE_STAGES-1:0] tree_valid_pipe;
  logic [TREE_STAGES-1:0] tree_first_pipe;
  logic [TREE_STAGES-1:0] tree_last_pipe;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int l = 0; l < LANES; l++) begin
        for (int axis = 0; axis < 2; axis++) begin
          logic signed [SOFT_W-1:0] value;
          logic [MAG2_W-1:0] magnitude;
          logic signed [STAT_W+1:0] deviation;
          value = s4_soft_r[p][l][axis];
          magnitude = MAG2_W'(value[SOFT_W-1] ? -value : value);
          deviation = (STAT_W + 2)'({magnitude, 4'b0000}) - (STAT_W + 2)'(mean_used);
          abs_terms[4*l+2*p+axis] = {1'b0, magnitude};
          dev_terms[4*l+2*p+axis] = deviation[STAT_W+1] ? -deviation : deviation;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tree_valid_pipe <= '0;
    else tree_valid_pipe <= {tree_valid_pipe[TREE_STAGES-2:0], s4_valid_r};
    tree_first_pipe <= {tree_first_pipe[TREE_STAGES-2:0], beat_index_r == 0};
    tree_last_pipe  <= {tree_last_pipe[TREE_STAGES-2:0], beat_index_r == 4'd15};
  end

  pdsp_adder_tree #(
      .N     (VALUES),
      .IN_W  (MAG2_W + 1),
      .OUT_W (ABS_BEAT_W),
      .GROUP (11),
      .STAGES(TREE_STAGES)
  ) u_abs_sum (
      .i_clk  (i_clk),
      .i_terms(abs_terms),
      .o_sum  (abs_beat)
  );

  pdsp_adder_tree #(
      .N     (VALUES),
      .IN_W  (STAT_W + 2),
      .OUT_W (DEV_BEAT_W),
      .GROUP (11),
      .STAGES(TREE_STAGES)
  ) u_dev_sum (
      .i_clk  (i_clk),
      .i_terms(dev_terms),
      .o_sum  (dev_beat)
  );

  logic [ABS_BLOCK_W-1:0] abs_block_r;
  logic [DEV_BLOCK_W-1:0] dev_block_r;
  logic block_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) block_done_r <= 1'b0;
    else block_done_r <= tree_valid_pipe[TREE_STAGES-1] && tree_last_pipe[TREE_STAGES-1];
    if (tree_valid_pipe[TREE_STAGES-1]) begin
      if (tree_first_pipe[TREE_STAGES-1]) begin
        abs_block_r <= ABS_BLOCK_W'(abs_beat);
        dev_block_r <= DEV_BLOCK_W'(dev_beat);
      end else begin
        abs_block_r <= abs_block_r + ABS_BLOCK_W'(abs_beat);
        dev_block_r <= dev_block_r + DEV_BLOCK_W'(dev_beat);
      end
    end
  end

  // BLOCK MEANS
  function automatic logic [STAT_W-1:0] limit(input logic [63:0] value);
    return value > 64'hFFFF ? 16'hFFFF : STAT_W'(value);
  endfunction

  logic [63:0] abs_product_r;
  logic [63:0] dev_product_r;
  logic product_done_r;
  logic [1:0][STAT_W-1:0] queue_mean_r;
  logic [1:0][STAT_W-1:0] queue_spread_r;
  logic [1:0] queue_count_r;
  logic push;

  assign push = product_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) product_done_r <= 1'b0;
    else product_done_r <= block_done_r;
    abs_product_r <= 64'(abs_block_r) * 64'(RECIP);
    dev_product_r <= 64'(dev_block_r) * 64'(RECIP);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
    end else begin
      queue_count_r <= queue_count_r + 2'(push) - 2'(commit);
      if (commit) begin
        queue_mean_r[0]   <= queue_mean_r[1];
        queue_spread_r[0] <= queue_spread_r[1];
      end
      if (push) begin
        logic [1:0] slot;
        slot = queue_count_r - 2'(commit);
        queue_mean_r[slot] <= limit(
            (abs_product_r + (64'd1 << (RECIP_SHIFT - 5))) >> (RECIP_SHIFT - 4)
        );
        queue_spread_r[slot] <= limit(
            (dev_product_r + (64'd1 << (RECIP_SHIFT - 1))) >> RECIP_SHIFT
        );
      end
    end
  end

  // SCALE CANDIDATE
  logic [2*STAT_W-1:0] spread_square_r;
  logic [2*STAT_W+SCALE_W-1:0] power_r;
  logic [2*STAT_W+SCALE_W-1:0] target_r;

  always_ff @(posedge i_clk) begin
    logic signed [STAT_W+1:0] mean_base;
    logic signed [STAT_W+1:0] spread_base;
    logic signed [STAT_W+1:0] mean_step;
    logic signed [STAT_W+1:0] spread_step;
    logic [SCALE_W-1:0] step;
    logic [SCALE_W:0] raised;
    // Both operands of each sum are signed, so the shifts stay arithmetic for a falling mean
    mean_base   = $signed({2'b00, mean_r});
    spread_base = $signed({2'b00, spread_r});
    mean_step   = $signed({2'b00, queue_mean_r[0]}) - mean_base;
    spread_step = $signed({2'b00, queue_spread_r[0]}) - spread_base;
    cand_mean_r <= STAT_W'(mean_base + (mean_step >>> i_cfg.snr_shift));
    cand_spread_r <= STAT_W'(spread_base + (spread_step >>> i_cfg.snr_shift));

    spread_square_r <= spread_r * spread_r;
    power_r <= (2 * STAT_W + SCALE_W)'(scale_r) * (2 * STAT_W + SCALE_W)'(spread_square_r);
    target_r <= ((2 * STAT_W + SCALE_W)'(mean_r) * (2 * STAT_W + SCALE_W)'(i_cfg.llr_target)) << 16;
    step = scale_r >> i_cfg.snr_shift;
    if (step == 0) step = 1;
    raised = (SCALE_W + 1)'(scale_r) + (SCALE_W + 1)'(step);
    if (power_r < target_r) cand_scale_r <= raised > 17'hFFFF ? 16'hFFFF : SCALE_W'(raised);
    else if (power_r > target_r) cand_scale_r <= scale_r > step ? scale_r - step : 16'd1;
    else cand_scale_r <= scale_r;

    if (!i_rst_n || commit) cand_age_r <= '0;
    else if (cand_age_r != 3'd7) cand_age_r <= cand_age_r + 1'b1;
  end

  assign o_status.snr_scale = scale_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_scale_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit |-> queue_count_r != 0 && cand_age_r >= 3'd5);
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> queue_count_r != 2'd2 || commit);
`endif

endmodule
