// Timing recovery: NCO, Farrow interpolator, gearbox and clock-tone loop.
module pdsp_tr
  import pdsp_pkg::*;
#(
    parameter int LANES = 80
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  tr_cfg_t                  i_cfg,
    input  logic                     i_restart,
    input  logic                     i_hold,
    input  logic                     i_valid,
    input  sample_t    [2*LANES-1:0] i_x,
    input  sample_t    [2*LANES-1:0] i_y,
    input  move_t                    i_move,
    output logic                     o_valid,
    output sample_t    [2*LANES-1:0] o_x,
    output sample_t    [2*LANES-1:0] o_y,
    output move_t                    o_move,
    output tr_status_t               o_status
);

  localparam int N = 2 * LANES;
  localparam int COUNT_W = $clog2(N + 1);
  localparam int STEP_W = 34;
  localparam longint T_NOM = 64'd4325947388;  // round(2^32 * 61.44 / 61.0)
  localparam longint T_LIMIT = 64'd1297784;  // 300 ppm of T_NOM
  localparam int SEL_W = 2;
  localparam int MU_W = 10;
  localparam int DETECT = N < 128 ? N : 128;
  localparam int BLOCK = 16;
  localparam int HISTORY = 5;  // reach of the detector prefilter
  localparam int SUM_W = 33;  // up to 2,048 products of at most 2^20 in a block
  localparam int ERR_W = 12;
  localparam int NORM_W = 34;
  // Blocks per loop update, so that an update spans at most 2,560 output samples.
  localparam int AVERAGE_LOG = $clog2(LANES) < 6 ? 6 - $clog2(LANES) : 0;

  typedef sample_t [1:0] pair_t;

  // NCO
  logic [STEP_W-1:0] step;
  logic fire;
  logic [COUNT_W-1:0] count;
  logic [N-1:0][SEL_W-1:0] sel;
  logic [N-1:0][MU_W-1:0] mu;
  logic signed [23:0] step_offset;

  pdsp_tr_nco #(
      .LANES  (LANES),
      .STEP_W (STEP_W),
      .T_NOM  (T_NOM),
      .T_LIMIT(T_LIMIT),
      .SEL_W  (SEL_W),
      .MU_W   (MU_W)
  ) u_nco (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_step       (step),
      .i_valid      (i_valid),
      .o_fire       (fire),
      .o_count      (count),
      .o_sel        (sel),
      .o_mu         (mu),
      .o_step_offset(step_offset)
  );

  // TAP SELECTION
  logic [COUNT_W-1:0] count_d_r;
  logic [N-1:0][MU_W-1:0] mu_d_r;
  pair_t [N-1:0][3:0] taps_r;

  pdsp_tr_select #(
      .LANES  (LANES),
      .T_NOM  (T_NOM),
      .T_LIMIT(T_LIMIT),
      .SEL_W  (SEL_W),
      .MU_W   (MU_W)
  ) u_select (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_x    (i_x),
      .i_y    (i_y),
      .i_count(count),
      .i_sel  (sel),
      .i_mu   (mu),
      .o_count(count_d_r),
      .o_mu   (mu_d_r),
      .o_taps (taps_r)
  );

  // INTERPOLATORS
  localparam int FARROW_DELAY = 6;

  pair_t [N-1:0] interp;
  logic [FARROW_DELAY-1:0][COUNT_W-1:0] count_pipe_r;

  for (genvar j = 0; j < N; j++) begin : g_lane
    for (genvar p = 0; p < 2; p++) begin : g_pol
      logic signed [3:0][SAMPLE_W-1:0] re_taps;
      logic signed [3:0][SAMPLE_W-1:0] im_taps;

      always_comb begin
        for (int k = 0; k < 4; k++) begin
          re_taps[k] = taps_r[j][k][1-p].re;
          im_taps[k] = taps_r[j][k][1-p].im;
        end
      end

      pdsp_tr_farrow #(
          .MU_W(MU_W)
      ) u_re (
          .i_clk   (i_clk),
          .i_taps  (re_taps),
          .i_mu    (mu_d_r[j]),
          .o_sample(interp[j][1-p].re)
      );

      pdsp_tr_farrow #(
          .MU_W(MU_W)
      ) u_im (
          .i_clk   (i_clk),
          .i_taps  (im_taps),
          .i_mu    (mu_d_r[j]),
          .o_sample(interp[j][1-p].im)
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_pipe_r <= '0;
    else count_pipe_r <= {count_pipe_r[FARROW_DELAY-2:0], count_d_r};
  end

  // GEARBOX
  logic word_valid;
  pair_t [N-1:0] word;

  pdsp_tr_gearbox #(
      .LANES(LANES)
  ) u_gearbox (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_count(count_pipe_r[FARROW_DELAY-1]),
      .i_data (interp),
      .o_valid(word_valid),
      .o_data (word)
  );

  assign o_valid = word_valid;

  for (genvar i = 0; i < N; i++) begin : g_out
    assign o_x[i] = word[i][1];
    assign o_y[i] = word[i][0];
  end

  // RE-CENTRE MARK
  // The mark of a word waits for the firing that interpolates that word, which comes with
  // the next input word, and then rides with its count to the gearbox. The gearbox
  // occupancy is mirrored here to give the output lane of the word's first sample.
  localparam int OCC_W = $clog2(N);

  logic word_mark_r;
  logic signed [3:0] word_symbols_r;
  logic [FARROW_DELAY+1:0] mark_pipe_r;
  logic signed [FARROW_DELAY+1:0][3:0] symbols_pipe_r;
  move_t held_move_r;
  move_t out_move_r;
  logic entering;
  logic signed [3:0] entering_symbols;
  logic [OCC_W-1:0] occupancy_r;
  logic [COUNT_W:0] filled;
  logic emit;

  assign entering = mark_pipe_r[FARROW_DELAY+1];
  assign entering_symbols = symbols_pipe_r[FARROW_DELAY+1];
  assign filled = (COUNT_W + 1)'(occupancy_r) + (COUNT_W + 1)'(count_pipe_r[FARROW_DELAY-1]);
  assign emit = filled >= (COUNT_W + 1)'(N);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_mark_r <= 1'b0;
      mark_pipe_r <= '0;
      held_move_r <= '0;
      out_move_r  <= '0;
      occupancy_r <= '0;
    end else begin
      if (i_valid) word_mark_r <= i_move.valid;
      mark_pipe_r <= {mark_pipe_r[FARROW_DELAY:0], i_valid && word_mark_r};
      occupancy_r <= emit ? OCC_W'(filled - (COUNT_W + 1)'(N)) : OCC_W'(filled);

      out_move_r  <= '0;
      if (entering) begin
        if (emit) begin
          out_move_r.valid   <= 1'b1;
          out_move_r.symbols <= entering_symbols;
          out_move_r.lane    <= 8'(occupancy_r);
        end else begin
          held_move_r.valid   <= 1'b1;
          held_move_r.symbols <= entering_symbols;
          held_move_r.lane    <= 8'(occupancy_r);
        end
      end else if (held_move_r.valid && emit) begin
        out_move_r  <= held_move_r;
        held_move_r <= '0;
      end
    end
    if (i_valid) word_symbols_r <= i_move.symbols;
    symbols_pipe_r <= {symbols_pipe_r[FARROW_DELAY:0], word_symbols_r};
  end

  assign o_move = out_move_r;

  // TIMING DETECTOR
  // The prefilter of the detector reaches HISTORY samples back from element 0, across
  // as many earlier words as that takes.
  pair_t [HISTORY-1:0] history_r;
  pair_t [DETECT-1:0] detect_data;
  pair_t [HISTORY-1:0] detect_history;
  logic block_valid;
  logic signed [7:0][SUM_W-1:0] block_sums;

  for (genvar i = 0; i < HISTORY; i++) begin : g_history
    pair_t next;

    if (i + N < HISTORY) begin : g_older
      assign next = history_r[i+N];
    end else begin : g_word
      assign next = word[i+N-HISTORY];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) history_r[i] <= '0;
      else if (word_valid) history_r[i] <= next;
    end
  end

  always_comb begin
    for (int m = 0; m < DETECT; m++) detect_data[m] = {word[m][0], word[m][1]};
    for (int i = 0; i < HISTORY; i++) detect_history[i] = {history_r[i][0], history_r[i][1]};
  end

  pdsp_tr_ted #(
      .DETECT (DETECT),
      .BLOCK  (BLOCK),
      .SUM_W  (SUM_W),
      .HISTORY(HISTORY)
  ) u_ted (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (i_restart),
      .i_valid  (word_valid),
      .i_data   (detect_data),
      .i_history(detect_history),
      .o_valid  (block_valid),
      .o_sums   (block_sums)
  );

  logic norm_valid;
  logic [NORM_W-1:0] norm;
  logic error_valid;
  logic signed [ERR_W-1:0] error;
  logic tone;

  pdsp_tr_det #(
      .SUM_W  (SUM_W),
      .ERR_W  (ERR_W),
      .NORM_W (NORM_W),
      .AVERAGE(1 << AVERAGE_LOG)
  ) u_det (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (i_restart),
      .i_valid     (block_valid),
      .i_sums      (block_sums),
      .o_norm_valid(norm_valid),
      .o_norm      (norm),
      .o_valid     (error_valid),
      .o_error     (error),
      .o_tone      (tone)
  );

  // LOOP
  logic lock;
  logic [31:0] metric;
  logic metric_valid;

  pdsp_tr_loop #(
      .LANES  (LANES),
      .STEP_W (STEP_W),
      .T_NOM  (T_NOM),
      .T_LIMIT(T_LIMIT),
      .BLOCK  (BLOCK),
      .ERR_W  (ERR_W),
      .NORM_W (NORM_W)
  ) u_loop (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_restart     (i_restart),
      .i_hold        (i_hold),
      .i_error_valid (error_valid),
      .i_error       (error),
      .i_tone        (tone),
      .i_norm_valid  (norm_valid),
      .i_norm        (norm),
      .o_step        (step),
      .o_lock        (lock),
      .o_metric      (metric),
      .o_metric_valid(metric_valid)
  );

  // STATUS
  assign o_status.lock = lock;
  assign o_status.ratio_offset = step_offset;
  assign o_status.metric = metric;
  assign o_status.metric_valid = metric_valid;

`ifndef SYNTHESIS
  a_idle_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fire |-> count == '0);
  a_move_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_move.valid |-> i_valid && i_move.lane == '0);
  a_move_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entering |-> !held_move_r.valid);
  a_move_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_move.valid |-> o_valid);
`endif

endmodule
