// EVM terms of one symbol against the running amplitude.
module pdsp_mon_evm
  import pdsp_pkg::*;
#(
    parameter  int AMP_FRAC = 4,                 // fraction bits of the running amplitude
    parameter  int TERM_W   = 24,
    localparam int AMP_W    = MAG_W + AMP_FRAC,
    localparam int DEV_W    = AMP_W + 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input cpe_sym_t             i_sym,
    input logic                 i_amplitude_load,
    input logic     [AMP_W-1:0] i_amplitude_next,  // in use from the clock after the load

    output logic        [TERM_W-1:0] o_err_term,  // 3 clocks after i_sym
    output logic        [TERM_W-1:0] o_sig_term,
    output logic signed [ DEV_W-1:0] o_dev_term
);

  localparam int TRIG_W = 8;  // quarter-wave table entries, 255 at zero angle
  localparam int POWER_W = 2 * DEV_W + 1;

  // ANGLE FROM THE DECISION
  // The angle of a symbol from its nearest constellation point is taken from the
  // cpe output, psi - phi - pi/4 folded into [-pi/4, pi/4).
  logic [7:0] offset;
  logic signed [7:0] folded;
  logic [7:0] magnitude;
  /* verilator lint_off UNUSEDSIGNAL */  // the sign bits are zero in the first octant
  logic signed [TRIG_W:0] cos_value;
  logic signed [TRIG_W:0] sin_value;
  /* verilator lint_on UNUSEDSIGNAL */

  assign offset = i_sym.psi[7:0] - i_sym.phi - 8'(ANGLE_QUARTER_PI);
  assign folded = $signed(offset);
  assign magnitude = folded[7] ? 8'(-folded) : 8'(folded);

  pdsp_sincos u_trig (
      .i_angle({2'b00, magnitude}),
      .o_cos  (cos_value),
      .o_sin  (sin_value)
  );

  logic [TRIG_W-1:0] cos_r;
  logic [TRIG_W-1:0] sin_r;
  mag_t mag_r;

  always_ff @(posedge i_clk) begin
    cos_r <= cos_value[TRIG_W-1:0];
    sin_r <= sin_value[TRIG_W-1:0];
    mag_r <= i_sym.mag;
  end

  // PROJECTIONS
  // Projection on the decided point and the distance from it, with AMP_FRAC fraction
  // bits. Only the square of the quadrature term is used, so its sign is not kept.
  logic [MAG_W+TRIG_W-1:0] in_phase_product;
  logic [MAG_W+TRIG_W-1:0] quadrature_product;
  logic [AMP_W-1:0] in_phase_r;
  logic [AMP_W-1:0] quadrature_r;

  assign in_phase_product   = (MAG_W + TRIG_W)'(mag_r) * (MAG_W + TRIG_W)'(cos_r);
  assign quadrature_product = (MAG_W + TRIG_W)'(mag_r) * (MAG_W + TRIG_W)'(sin_r);

  always_ff @(posedge i_clk) begin
    in_phase_r   <= AMP_W'(in_phase_product >> (TRIG_W - AMP_FRAC));
    quadrature_r <= AMP_W'(quadrature_product >> (TRIG_W - AMP_FRAC));
  end

  // RUNNING AMPLITUDE
  // Each instance keeps its own copy of the running amplitude of pdsp_mon, loaded on
  // the same clocks, so that the error square starts from a register beside it.
  logic [AMP_W-1:0] amplitude_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) amplitude_r <= '0;
    else if (i_amplitude_load) amplitude_r <= i_amplitude_next;
  end

  // POWERS
  logic signed [DEV_W-1:0] error_in_phase;
  logic [AMP_W-1:0] error_magnitude;
  logic [2*AMP_W-1:0] error_square;
  logic [2*AMP_W-1:0] in_phase_square;
  logic [2*AMP_W-1:0] quadrature_square;
  logic signed [POWER_W-1:0] error_power;
  logic signed [POWER_W-1:0] signal_power;

  assign error_in_phase  = $signed(DEV_W'(in_phase_r)) - $signed(DEV_W'(amplitude_r));
  assign error_magnitude = AMP_W'(error_in_phase[DEV_W-1] ? -error_in_phase : error_in_phase);

  pdsp_square #(
      .W(AMP_W)
  ) u_error_square (
      .i_value (error_magnitude),
      .o_square(error_square)
  );

  pdsp_square #(
      .W(AMP_W)
  ) u_in_phase_square (
      .i_value (in_phase_r),
      .o_square(in_phase_square)
  );

  pdsp_square #(
      .W(AMP_W)
  ) u_quadrature_square (
      .i_value (quadrature_r),
      .o_square(quadrature_square)
  );

  assign error_power  = POWER_W'(error_square) + POWER_W'(quadrature_square);
  assign signal_power = POWER_W'(in_phase_square) + POWER_W'(quadrature_square);

  always_ff @(posedge i_clk) begin
    o_err_term <= TERM_W'(error_power >>> (2 * AMP_FRAC));
    o_sig_term <= TERM_W'(signal_power >>> (2 * AMP_FRAC));
    o_dev_term <= error_in_phase;
  end

endmodule
