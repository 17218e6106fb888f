// Cosine and sine of an angle between an input and an output register.
module pdsp_sincos_reg #(
    parameter int ANGLE_W = 10,
    parameter int OUT_W   = 9
) (
    input  logic                      i_clk,
    input  logic        [ANGLE_W-1:0] i_angle,
    output logic signed [  OUT_W-1:0] o_cos,
    output logic signed [  OUT_W-1:0] o_sin
);

  logic [ANGLE_W-1:0] angle_r;
  logic signed [OUT_W-1:0] cos_w;
  logic signed [OUT_W-1:0] sin_w;

  always_ff @(posedge i_clk) angle_r <= i_angle;

  pdsp_sincos #(
      .ANGLE_W(ANGLE_W),
      .OUT_W  (OUT_W)
  ) u_sincos (
      .i_angle(angle_r),
      .o_cos  (cos_w),
      .o_sin  (sin_w)
  );

  always_ff @(posedge i_clk) begin
    o_cos <= cos_w;
    o_sin <= sin_w;
  end

endmodule
