// Step detector of pdsp_foe, a short-window carrier estimate checked against the beat's own.
module pdsp_foe_step
  import pdsp_pkg::*;
#(
    parameter int LANES = 80
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [ANGLE_W-1:0] i_step_thresh,

    input logic [2*LANES-1:0][5:0] i_coarse_step,  // coarse difference without the estimate
    input logic i_beat,
    input freq_t i_freq,

    output logic o_flag
);

  localparam int SYMBOLS = 2 * LANES;
  localparam int DETECT_BEATS = (128 + LANES - 1) / LANES;  // window length
  localparam int DETECT_DELAY = 4;
  localparam int DETECT_LEVEL = 24;  // residual level in step_thresh units
  localparam int TERM_W = 6;
  localparam int BEAT_W = TERM_W + $clog2(SYMBOLS);
  localparam int WINDOW_W = TERM_W + $clog2(SYMBOLS * DETECT_BEATS);
  localparam int WORK_W = WINDOW_W + 4;
  localparam int Z_W = 14;
  localparam logic [5:0][Z_W-1:0] ATAN = {14'd81, 14'd163, 14'd324, 14'd639, 14'd1209, 14'd2048};

  typedef struct packed {
    logic signed [WORK_W-1:0] x;
    logic signed [WORK_W-1:0] y;
    logic [Z_W-1:0] z;
  } vec_t;

  function automatic logic signed [TERM_W-1:0] term_table(input logic [5:0] index);
    logic [4:0] k;
    logic signed [TERM_W-1:0] value;
    k = index[4] ? 5'd16 - 5'(index[3:0]) : 5'(index[3:0]);
    case (k)
      5'd0, 5'd1, 5'd2: value = 6'sd15;
      5'd3, 5'd4: value = 6'sd14;
      5'd5: value = 6'sd13;
      5'd6, 5'd7: value = 6'sd12;
      5'd8: value = 6'sd11;
      5'd9: value = 6'sd10;
      5'd10: value = 6'sd8;
      5'd11: value = 6'sd7;
      5'd12: value = 6'sd6;
      5'd13: value = 6'sd4;
      5'd14: value = 6'sd3;
      5'd15: value = 6'sd1;
      default: value = 6'sd0;
    endcase
    return index[5] ^ index[4] ? -value : value;
  endfunction

  function automatic vec_t iterate(input vec_t v, input int i);
    vec_t r;
    if (!v.y[WORK_W-1]) begin
      r.x = v.x + (v.y >>> i);
      r.y = v.y - (v.x >>> i);
      r.z = v.z + ATAN[i];
    end else begin
      r.x = v.x - (v.y >>> i);
      r.y = v.y + (v.x >>> i);
      r.z = v.z - ATAN[i];
    end
    return r;
  endfunction

  // TERMS AND BEAT SUMS
  // The window sum of e^(j4 delta) is taken over the coarse differences without the
  // estimate, so its angle is the carrier itself modulo pi/2 per symbol and a change of
  // the estimate inside the window cannot bias it.
  logic signed [SYMBOLS-1:0][TERM_W-1:0] cos_terms;
  logic signed [SYMBOLS-1:0][TERM_W-1:0] sin_terms;
  logic signed [BEAT_W-1:0] beat_cos;
  logic signed [BEAT_W-1:0] beat_sin;

  always_comb begin
    for (int s = 0; s < SYMBOLS; s++) begin
      cos_terms[s] = term_table(i_coarse_step[s]);
      sin_terms[s] = term_table(i_coarse_step[s] - 6'd16);
    end
  end

  pdsp_adder_tree #(
      .N     (SYMBOLS),
      .IN_W  (TERM_W),
      .OUT_W (BEAT_W),
      .GROUP (26),
      .STAGES(2)
  ) u_cos_tree (
      .i_clk  (i_clk),
      .i_terms(cos_terms),
      .o_sum  (beat_cos)
  );

  pdsp_adder_tree #(
      .N     (SYMBOLS),
      .IN_W  (TERM_W),
      .OUT_W (BEAT_W),
      .GROUP (26),
      .STAGES(2)
  ) u_sin_tree (
      .i_clk  (i_clk),
      .i_terms(sin_terms),
      .o_sum  (beat_sin)
  );

  // WINDOW AND ITS ANGLE
  // Every register advances on valid beats only, which fixes the delay at DETECT_DELAY
  // beats whatever the bubbles.
  logic signed [DETECT_BEATS-1:0][BEAT_W-1:0] history_cos_r;
  logic signed [DETECT_BEATS-1:0][BEAT_W-1:0] history_sin_r;
  logic signed [WINDOW_W-1:0] window_cos_r;
  logic signed [WINDOW_W-1:0] window_sin_r;
  vec_t start;
  vec_t [2:0] stage_r;
  logic [2:0] fill_r;
  logic [4:0] hold_r;
  logic hit;

  always_comb begin
    if (window_cos_r[WINDOW_W-1]) begin
      start.x = -(WORK_W'(window_cos_r) <<< 2);
      start.y = -(WORK_W'(window_sin_r) <<< 2);
      start.z = Z_W'(1 << (Z_W - 1));
    end else begin
      start.x = WORK_W'(window_cos_r) <<< 2;
      start.y = WORK_W'(window_sin_r) <<< 2;
      start.z = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_cos_r <= '0;
      history_sin_r <= '0;
      window_cos_r <= '0;
      window_sin_r <= '0;
      stage_r <= '0;
      fill_r <= '0;
      hold_r <= '0;
    end else if (i_beat) begin
      history_cos_r <= {history_cos_r[DETECT_BEATS-2:0], beat_cos};
      history_sin_r <= {history_sin_r[DETECT_BEATS-2:0], beat_sin};
      window_cos_r <= window_cos_r + WINDOW_W'(beat_cos) - WINDOW_W'($signed(
          history_cos_r[DETECT_BEATS-1]
      ));
      window_sin_r <= window_sin_r + WINDOW_W'(beat_sin) - WINDOW_W'($signed(
          history_sin_r[DETECT_BEATS-1]
      ));
      stage_r[0] <= iterate(iterate(start, 0), 1);
      stage_r[1] <= iterate(iterate(stage_r[0], 2), 3);
      stage_r[2] <= iterate(iterate(stage_r[1], 4), 5);
      if (fill_r != 3'(DETECT_DELAY)) fill_r <= fill_r + 1'b1;
      if (hit) hold_r <= 5'(DETECT_BEATS - 1);
      else if (hold_r != 0) hold_r <= hold_r - 1'b1;
    end
  end

  // DECISION
  // The angle of the window is four times the carrier, which is the carrier itself in
  // freq units. Its residual about the beat's estimate points to the nearest candidate.
  logic [Z_W-1:0] residual;
  logic signed [Z_W+1:0] carrier;
  logic [Z_W+ANGLE_W+1:0] level;
  logic [Z_W:0] magnitude;

  assign residual = stage_r[2].z - Z_W'(i_freq);
  assign carrier = (Z_W + 2)'(i_freq) + (Z_W + 2)'($signed(residual));
  assign magnitude = residual[Z_W-1] ? (Z_W + 1)'(-(Z_W + 1)'($signed(
      residual
  ))) : (Z_W + 1)'(residual);
  assign level = ($bits(level))'(i_step_thresh) * ($bits(level))'(DETECT_LEVEL);
  assign hit = fill_r == 3'(DETECT_DELAY) && (($bits(
      level
  ))'(magnitude) > level || carrier > (Z_W + 2)'(FREQ_LIMIT) || carrier < -(Z_W + 2)'(FREQ_LIMIT));
  assign o_flag = hit || hold_r != 0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(hold_r) < DETECT_BEATS);
  a_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fill_r) <= DETECT_DELAY);
`endif

endmodule
