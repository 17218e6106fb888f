// Adaptive 2x2 butterfly equalizer, two samples per symbol in, one out.
module pdsp_eq
  import pdsp_pkg::*;
#(
    parameter int LANES = 80,
    parameter int TAPS = 15,
    parameter int EQ_UPDATE_LANES = (LANES >= 8) ? 8 : LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    // control
    input eq_cfg_t i_cfg,
    input logic    i_restart,
    input logic    i_dd,
    input logic    i_freeze,
    input logic    i_pol_same,

    // samples from timing recovery
    input logic                  i_valid,
    input sample_t [2*LANES-1:0] i_x,
    input sample_t [2*LANES-1:0] i_y,
    input move_t                 i_move,

    // symbols
    output logic                   o_valid,
    output tag_t                   o_tag,
    output move_t                  o_move,
    output eq_sample_t [LANES-1:0] o_x,
    output eq_sample_t [LANES-1:0] o_y,

    // feedback from unwrap
    input logic                i_fb_valid,
    input tag_t                i_fb_tag,
    input fb_sym_t [LANES-1:0] i_fb_x,
    input fb_sym_t [LANES-1:0] i_fb_y,

    output tap_t       [3:0][TAPS-1:0] o_taps,
    output eq_status_t                 o_status
);

  localparam int SAMPLES = 2 * LANES;
  localparam int HIST = TAPS - 1;
  localparam int SPAN = HIST + SAMPLES;
  localparam int STRIDE = LANES / EQ_UPDATE_LANES;
  localparam int SLICE_DEPTH = 5;

  // INPUT STAGE
  logic in_valid_r;
  tag_t in_tag_r;
  tag_t next_tag_r;
  sample_t in_x_r[SAMPLES];
  sample_t in_y_r[SAMPLES];
  sample_t hist_x_r[HIST];
  sample_t hist_y_r[HIST];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      next_tag_r <= '0;
    end else begin
      in_valid_r <= i_valid;
      if (i_valid) next_tag_r <= next_tag_r + tag_t'(1);
    end
    if (i_valid) in_tag_r <= next_tag_r;
    for (int i = 0; i < SAMPLES; i++) begin
      in_x_r[i] <= i_x[i];
      in_y_r[i] <= i_y[i];
    end
  end

  // Samples in time order, history first, so the newest sample of lane l is at HIST+2l+1.
  sample_t span_x[SPAN];
  sample_t span_y[SPAN];

  for (genvar j = 0; j < SPAN; j++) begin : g_span
    if (j < HIST) begin : g_hist
      assign span_x[j] = hist_x_r[j];
      assign span_y[j] = hist_y_r[j];
    end else begin : g_beat
      assign span_x[j] = in_x_r[j-HIST];
      assign span_y[j] = in_y_r[j-HIST];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < HIST; j++) begin
      if (!i_rst_n) begin
        hist_x_r[j] <= '0;
        hist_y_r[j] <= '0;
      end else if (in_valid_r) begin
        hist_x_r[j] <= span_x[SAMPLES+j];
        hist_y_r[j] <= span_y[SAMPLES+j];
      end
    end
  end

  // FILTER SLICES
  tap_t taps[4][TAPS];
  sample_t win_x[LANES][TAPS];
  sample_t win_y[LANES][TAPS];

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar n = 0; n < TAPS; n++) begin : g_tap
      assign win_x[l][n] = span_x[TAPS+2*l-n];
      assign win_y[l][n] = span_y[TAPS+2*l-n];
    end

    pdsp_eq_slice #(
        .TAPS(TAPS)
    ) u_slice (
        .i_clk  (i_clk),
        .i_win_x(win_x[l]),
        .i_win_y(win_y[l]),
        .i_taps (taps),
        .o_x    (o_x[l]),
        .o_y    (o_y[l])
    );
  end

  // OUTPUT VALID AND TAG
  logic [SLICE_DEPTH-1:0] valid_r;
  tag_t [SLICE_DEPTH-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[SLICE_DEPTH-2:0], in_valid_r};
    tag_r <= {tag_r[SLICE_DEPTH-2:0], in_tag_r};
  end

  assign o_valid = valid_r[SLICE_DEPTH-1];
  assign o_tag   = tag_r[SLICE_DEPTH-1];

  // RE-CENTRE MARK
  // A mark on input sample p goes to the first symbol whose centre tap holds sample p or a
  // later one. Near the end of a beat that symbol belongs to the next valid beat.
  localparam int CENTRE = TAPS / 2;
  localparam int REACH_W = 9;

  logic [REACH_W-1:0] reach;
  move_t deferred_r;
  move_t in_move_r;
  move_t [SLICE_DEPTH-1:0] move_r;

  assign reach = (REACH_W'(i_move.lane) + REACH_W'(CENTRE)) >> 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deferred_r <= '0;
      in_move_r <= '0;
      move_r <= '0;
    end else begin
      in_move_r <= '0;
      if (i_valid) begin
        if (deferred_r.valid) begin
          in_move_r  <= deferred_r;
          deferred_r <= '0;
        end
        if (i_move.valid && reach < REACH_W'(LANES)) begin
          in_move_r.valid <= 1'b1;
          in_move_r.symbols <= i_move.symbols;
          in_move_r.lane <= 8'(reach);
        end else if (i_move.valid) begin
          deferred_r.valid <= 1'b1;
          deferred_r.symbols <= i_move.symbols;
          deferred_r.lane <= 8'(reach - REACH_W'(LANES));
        end
      end
      move_r <= {move_r[SLICE_DEPTH-2:0], in_move_r};
    end
  end

  assign o_move = move_r[SLICE_DEPTH-1];

  // ADAPTATION
  sample_t [EQ_UPDATE_LANES-1:0][1:0][TAPS-1:0] update_win;
  eq_sample_t [EQ_UPDATE_LANES-1:0][1:0] update_out;
  tag_t seed_tag;

  for (genvar u = 0; u < EQ_UPDATE_LANES; u++) begin : g_update
    for (genvar n = 0; n < TAPS; n++) begin : g_tap
      assign update_win[u][0][n] = win_x[u*STRIDE][n];
      assign update_win[u][1][n] = win_y[u*STRIDE][n];
    end
    assign update_out[u][0] = o_x[u*STRIDE];
    assign update_out[u][1] = o_y[u*STRIDE];
  end

  assign seed_tag = next_tag_r + tag_t'(i_valid);

  pdsp_eq_adapt #(
      .LANES       (LANES),
      .TAPS        (TAPS),
      .UPDATE_LANES(EQ_UPDATE_LANES)
  ) u_adapt (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_cfg),
      .i_restart  (i_restart),
      .i_dd       (i_dd),
      .i_freeze   (i_freeze),
      .i_pol_same (i_pol_same),
      .i_win_valid(in_valid_r),
      .i_win_tag  (in_tag_r),
      .i_win      (update_win),
      .i_seed_tag (seed_tag),
      .i_out_valid(o_valid),
      .i_out_tag  (o_tag),
      .i_out      (update_out),
      .i_fb_valid (i_fb_valid),
      .i_fb_tag   (i_fb_tag),
      .i_fb_x     (i_fb_x),
      .i_fb_y     (i_fb_y),
      .o_taps     (taps),
      .o_status   (o_status)
  );

  for (genvar f = 0; f < 4; f++) begin : g_taps_out
    for (genvar n = 0; n < TAPS; n++) begin : g_tap
      assign o_taps[f][n] = taps[f][n];
    end
  end

  // ASSERTIONS
  if (EQ_UPDATE_LANES < 1 || EQ_UPDATE_LANES > 8 || EQ_UPDATE_LANES > LANES) begin : g_bad_lanes
    $error("pdsp_eq: EQ_UPDATE_LANES must be 1 to min(8, LANES)");
  end

  if (TAPS > 16) begin : g_bad_taps
    $error("pdsp_eq: at most 16 taps fit the three-stage adder tree");
  end

`ifndef SYNTHESIS
  tag_t last_tag_r;
  logic tag_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_seen_r <= 1'b0;
    end else if (o_valid) begin
      tag_seen_r <= 1'b1;
      last_tag_r <= o_tag;
    end
  end

  a_tag_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && tag_seen_r |-> o_tag == last_tag_r + tag_t'(1));
  a_first_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !tag_seen_r |-> o_tag == '0);
  a_move_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_move.valid |-> !deferred_r.valid);
  a_move_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_move.valid |-> o_valid);
`endif

endmodule
