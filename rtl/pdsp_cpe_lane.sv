// Phase of one symbol from its weighted, frequency-compensated window.
module pdsp_cpe_lane #(
    parameter  int HALF   = 5,             // taps each side of the centre
    parameter  int COEF_W = 8,             // angles in 2^-COEF_W turn
    localparam int TAPS   = 2 * HALF + 1,
    localparam int Z_W    = 14
) (
    input logic i_clk,

    input logic [TAPS-1:0][COEF_W-1:0] i_angle,  // psi over the window, modulo 2^COEF_W
    input logic [TAPS-1:0][COEF_W-1:0] i_coef,   // frequency compensation of each tap

    output logic [Z_W-1:0] o_angle  // argument of the negated sum, 8 clocks after the window
);

  localparam int TRIG_W = 9;
  localparam int PAIR_W = TRIG_W + 1;
  localparam int SUM_W = 14;

  // TABLE LOOKUP
  // An angle of COEF_W bits reads the quarter-wave table at every fourth entry, which is
  // the lookup of the angle with two zero bits appended.
  logic signed [TAPS-1:0][TRIG_W-1:0] cos_tap;
  logic signed [TAPS-1:0][TRIG_W-1:0] sin_tap;

  for (genvar k = 0; k < TAPS; k++) begin : g_tap
    logic [COEF_W-1:0] rotated;

    assign rotated = i_angle[k] - i_coef[k];

    pdsp_sincos #(
        .ANGLE_W(COEF_W)
    ) u_sincos (
        .i_angle(rotated),
        .o_cos  (cos_tap[k]),
        .o_sin  (sin_tap[k])
    );
  end

  logic signed [TAPS-1:0][TRIG_W-1:0] cos_r;
  logic signed [TAPS-1:0][TRIG_W-1:0] sin_r;

  always_ff @(posedge i_clk) begin
    cos_r <= cos_tap;
    sin_r <= sin_tap;
  end

  // WEIGHTED SUM
  typedef logic signed [HALF:0][PAIR_W-1:0] pairs_t;

  function automatic pairs_t pair_up(input logic signed [TAPS-1:0][TRIG_W-1:0] taps);
    pairs_t pairs;
    pairs[0] = PAIR_W'($signed(taps[HALF]));
    for (int d = 1; d <= HALF; d++) begin
      pairs[d] = PAIR_W'($signed(taps[HALF-d])) + PAIR_W'($signed(taps[HALF+d]));
    end
    return pairs;
  endfunction

  function automatic logic signed [SUM_W-1:0] weigh(input pairs_t pairs);
    logic signed [SUM_W-1:0] p0, p1, p2, p3, p4, p5;
    p0 = SUM_W'($signed(pairs[0]));
    p1 = SUM_W'($signed(pairs[1]));
    p2 = SUM_W'($signed(pairs[2]));
    p3 = SUM_W'($signed(pairs[3]));
    p4 = SUM_W'($signed(pairs[4]));
    p5 = SUM_W'($signed(pairs[5]));
    return (p0 <<< 3) + (p1 <<< 2) + (p2 <<< 1) + p2 + (p3 <<< 1) + p4 + p5;
  endfunction

  pairs_t cos_pairs_r;
  pairs_t sin_pairs_r;
  logic signed [SUM_W-1:0] neg_cos_r;
  logic signed [SUM_W-1:0] neg_sin_r;

  always_ff @(posedge i_clk) begin
    cos_pairs_r <= pair_up(cos_r);
    sin_pairs_r <= pair_up(sin_r);
    neg_cos_r   <= -weigh(cos_pairs_r);
    neg_sin_r   <= -weigh(sin_pairs_r);
  end

  // ARGUMENT OF THE NEGATED SUM
  pdsp_cordic_vec #(
      .IN_W(SUM_W)
  ) u_cordic (
      .i_clk         (i_clk),
      .i_re          (neg_cos_r),
      .i_im          (neg_sin_r),
      .o_coarse_angle(),
      .o_angle       (o_angle),
      .o_mag         ()
  );

  // ASSERTIONS
  initial assert (HALF == 5);  // the weights 8, 4, 3, 2, 1, 1 are written out

endmodule
