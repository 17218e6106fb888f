// DC removal, skew delay and fractional filter of one converter lane.
module pdsp_ingress_lane
  import pdsp_pkg::*;
  import pdsp_ingress_frac_table::*;
#(
    parameter int LANES = 80,
    parameter int D_W   = 11,  // DC-free sample, 2 fraction bits
    parameter int K_W   = 12   // skew filter output, 2 fraction bits
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic        [2*LANES-1:0][ADC_W-1:0] i_adc,
    input  logic signed [        8:0]            i_skew,      // 1/16 sample
    input  logic        [        3:0]            i_dc_shift,
    input  logic                                 i_freeze,
    output logic signed [2*LANES-1:0][  K_W-1:0] o_sample,
    output logic        [       15:0]            o_power      // converter LSB^2
);

  localparam int N = 2 * LANES;
  localparam int HIST = 24;  // oldest tap is 24 samples back
  localparam int WIN = N + HIST;
  localparam int SHIFTED = N + FRAC_TAPS - 1;
  localparam int MEAS_LOG = $clog2(N + 1) - 1 < 4 ? $clog2(N + 1) - 1 : 4;
  localparam int MEAS = 1 << MEAS_LOG;
  localparam int MEAS_GROUP = MEAS < 4 ? MEAS : 4;
  localparam int MEAS_GROUPS = MEAS / MEAS_GROUP;
  localparam int DC_W = 24;
  localparam int DC_FRAC = 16;
  localparam int DC_LOG = $clog2(N + 1) - 1;
  localparam int DC_MEAS = 1 << DC_LOG;
  localparam int DC_GROUP = DC_MEAS < 16 ? DC_MEAS : 16;
  localparam int DC_GROUPS = DC_MEAS / DC_GROUP;
  localparam int DPART_W = D_W + $clog2(DC_GROUP + 1);
  localparam int DSUM_W = D_W + DC_LOG + 1;
  localparam int SQ_W = 2 * D_W;
  localparam int PSUM_W = SQ_W + MEAS_LOG;
  localparam int SKEW_MAX = 128;

  // DC REMOVAL
  logic signed [DC_W-1:0] dc_r;
  logic signed [D_W-1:0] dc_q;
  logic signed [N-1:0][D_W-1:0] d_r;

  // The rounding add is one bit wider than dc_r, because at the positive limit it
  // would wrap to the negative one and hold the loop there.
  assign dc_q = D_W'(((DC_W + 1)'(dc_r) + (DC_W + 1)'(1 << (DC_FRAC - 3))) >>> (DC_FRAC - 2));

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N; i++) begin
      d_r[i] <= D_W'($signed({i_adc[i], 2'b00})) - dc_q;
    end
  end

  // DC LOOP
  // The mean is taken over the largest power of two of the word's elements, more than the
  // other loops use, because a frozen estimate keeps its noise as a fixed offset.
  logic signed [DC_GROUPS-1:0][DPART_W-1:0] dc_part_r;
  logic signed [DSUM_W-1:0] dc_sum_r;
  logic signed [DC_W+1:0] dc_step;
  logic signed [DC_W+1:0] dc_next;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < DC_GROUPS; g++) begin
      logic signed [DPART_W-1:0] acc;
      acc = '0;
      for (int i = 0; i < DC_GROUP; i++) acc += DPART_W'($signed(d_r[g*DC_GROUP+i]));
      dc_part_r[g] <= acc;
    end
  end

  always_ff @(posedge i_clk) begin
    logic signed [DSUM_W-1:0] acc;
    acc = '0;
    for (int g = 0; g < DC_GROUPS; g++) acc += DSUM_W'($signed(dc_part_r[g]));
    dc_sum_r <= acc;
  end

  always_comb begin
    dc_step = ((DC_W + 2)'(dc_sum_r) <<< (DC_FRAC - 2 - DC_LOG)) >>> i_dc_shift;
    dc_next = (DC_W + 2)'(dc_r) + dc_step;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dc_r <= '0;
    end else if (!i_freeze) begin
      if (dc_next > (DC_W + 2)'((1 << (DC_W - 1)) - 1)) dc_r <= DC_W'((1 << (DC_W - 1)) - 1);
      else if (dc_next < -(DC_W + 2)'(1 << (DC_W - 1))) dc_r <= DC_W'(-(1 << (DC_W - 1)));
      else dc_r <= dc_next[DC_W-1:0];
    end
  end

  // SKEW SETTING
  logic signed [8:0] skew_clamped;
  logic [4:0] shift_r;  // 8 - integer part, 0 to 16
  logic [3:0] step_r;

  always_comb begin
    skew_clamped = i_skew;
    if (i_skew > 9'sd128) skew_clamped = 9'(SKEW_MAX);
    if (i_skew < -9'sd128) skew_clamped = 9'(-SKEW_MAX);
  end

  always_ff @(posedge i_clk) begin
    shift_r <= 5'(5'sd8 - 5'(skew_clamped >>> 4));
    step_r  <= skew_clamped[3:0];
  end

  // HISTORY
  logic signed [HIST-1:0][D_W-1:0] hist_r;
  logic signed [ WIN-1:0][D_W-1:0] window;

  always_comb begin
    for (int h = 0; h < WIN; h++) begin
      window[h] = (h < HIST) ? hist_r[h] : d_r[h-HIST];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < HIST; h++) hist_r[h] <= window[h+N];
  end

  // INTEGER DELAY
  logic signed [SHIFTED-1:0][D_W-1:0] shifted_r;
  frac_coef_t [FRAC_TAPS-1:0] coef_r;

  always_ff @(posedge i_clk) begin
    for (int u = 0; u < SHIFTED; u++) shifted_r[u] <= window[u+32'(shift_r)];
    for (int k = 0; k < FRAC_TAPS; k++) coef_r[k] <= FRAC_COEF[step_r][k];
  end

  // FRACTIONAL FILTERS
  for (genvar i = 0; i < N; i++) begin : g_frac
    logic signed [FRAC_TAPS-1:0][D_W-1:0] taps;

    always_comb begin
      for (int k = 0; k < FRAC_TAPS; k++) taps[k] = shifted_r[i+FRAC_TAPS-1-k];
    end

    pdsp_ingress_frac #(
        .IN_W (D_W),
        .OUT_W(K_W)
    ) u_frac (
        .i_clk   (i_clk),
        .i_taps  (taps),
        .i_coef  (coef_r),
        .o_sample(o_sample[i])
    );
  end

  // POWER
  logic [MEAS-1:0][SQ_W-1:0] square_r;
  logic [15:0] power_r;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < MEAS; i++) square_r[i] <= SQ_W'($signed(d_r[i]) * $signed(d_r[i]));
  end

  logic [MEAS_GROUPS-1:0][PSUM_W-1:0] square_part_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < MEAS_GROUPS; g++) begin
      logic [PSUM_W-1:0] acc;
      acc = '0;
      for (int i = 0; i < MEAS_GROUP; i++) acc += PSUM_W'(square_r[g*MEAS_GROUP+i]);
      square_part_r[g] <= acc;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [PSUM_W-1:0] acc;
    acc = '0;
    for (int g = 0; g < MEAS_GROUPS; g++) acc += square_part_r[g];
    acc = acc >> (4 + MEAS_LOG);
    power_r <= (acc > PSUM_W'(16'hffff)) ? 16'hffff : acc[15:0];
  end

  assign o_power = power_r;

`ifndef SYNTHESIS
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shift_r <= 5'd16);
`endif

endmodule
