// Converter front end: DC, skew, gain, IQ orthogonalization and loss of signal.
module pdsp_ingress
  import pdsp_pkg::*;
#(
    parameter int LANES = 80
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  ingress_cfg_t                             i_cfg,
    input  logic            [2*LANES-1:0][ADC_W-1:0] i_adc_xi,
    input  logic            [2*LANES-1:0][ADC_W-1:0] i_adc_xq,
    input  logic            [2*LANES-1:0][ADC_W-1:0] i_adc_yi,
    input  logic            [2*LANES-1:0][ADC_W-1:0] i_adc_yq,
    output logic                                     o_valid,
    output sample_t         [2*LANES-1:0]            o_x,
    output sample_t         [2*LANES-1:0]            o_y,
    output ingress_status_t                          o_status
);

  localparam int N = 2 * LANES;
  localparam int CONVERTERS = 4;
  localparam int K_W = 12;
  localparam int MEAS_LOG = $clog2(N + 1) - 1 < 4 ? $clog2(N + 1) - 1 : 4;
  localparam int MEAS = 1 << MEAS_LOG;
  localparam int GAIN_W = 16;
  localparam int RHO_W = 16;

  logic dc_ready;
  logic [CONVERTERS-1:0][GAIN_W-1:0] gain;
  logic signed [1:0][RHO_W-1:0] rho;

  // CONVERTER LANES
  logic [CONVERTERS-1:0][N-1:0][ADC_W-1:0] adc;
  logic signed [CONVERTERS-1:0][N-1:0][K_W-1:0] skewed;
  logic [CONVERTERS-1:0][15:0] clock_power;

  assign adc[0] = i_adc_xi;
  assign adc[1] = i_adc_xq;
  assign adc[2] = i_adc_yi;
  assign adc[3] = i_adc_yq;

  for (genvar l = 0; l < CONVERTERS; l++) begin : g_lane
    pdsp_ingress_lane #(
        .LANES(LANES),
        .K_W  (K_W)
    ) u_lane (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_adc     (adc[l]),
        .i_skew    (i_cfg.skew[l]),
        .i_dc_shift(i_cfg.dc_shift),
        .i_freeze  (i_cfg.freeze || !dc_ready),
        .o_sample  (skewed[l]),
        .o_power   (clock_power[l])
    );
  end

  // ORTHOGONALIZATION AND GAIN
  logic signed [CONVERTERS-1:0][N-1:0][SAMPLE_W-1:0] out;

  for (genvar p = 0; p < 2; p++) begin : g_pol
    for (genvar i = 0; i < N; i++) begin : g_sample
      pdsp_ingress_orth #(
          .IN_W  (K_W),
          .RHO_W (RHO_W),
          .GAIN_W(GAIN_W),
          .OUT_W (SAMPLE_W)
      ) u_orth (
          .i_clk   (i_clk),
          .i_i     (skewed[2*p][i]),
          .i_q     (skewed[2*p+1][i]),
          .i_rho   (rho[p]),
          .i_gain_i(gain[2*p]),
          .i_gain_q(gain[2*p+1]),
          .o_i     (out[2*p][i]),
          .o_q     (out[2*p+1][i])
      );
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_out
    assign o_x[i].re = out[0][i];
    assign o_x[i].im = out[1][i];
    assign o_y[i].re = out[2][i];
    assign o_y[i].im = out[3][i];
  end

  // LOOPS
  logic signed [CONVERTERS-1:0][MEAS-1:0][SAMPLE_W-1:0] measured;

  always_comb begin
    for (int l = 0; l < CONVERTERS; l++) begin
      for (int i = 0; i < MEAS; i++) measured[l][i] = out[l][i];
    end
  end

  pdsp_ingress_loops #(
      .LANES (LANES),
      .GAIN_W(GAIN_W),
      .RHO_W (RHO_W)
  ) u_loops (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_sample     (measured),
      .i_clock_power(clock_power),
      .o_valid      (o_valid),
      .o_dc_ready   (dc_ready),
      .o_gain       (gain),
      .o_rho        (rho),
      .o_status     (o_status)
  );

endmodule
