// Timing detector of a block: determinant angle and squared norm of the clock-tone matrix.
module pdsp_tr_det #(
    parameter int SUM_W   = 32,
    parameter int ERR_W   = 12,  // angle, 2^-12 turn
    parameter int NORM_W  = 34,
    parameter int AVERAGE = 1    // blocks summed per angle, a power of two
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_clear,
    input  logic                                i_valid,
    input  logic signed [       7:0][SUM_W-1:0] i_sums,
    output logic                                o_norm_valid,
    output logic        [NORM_W-1:0]            o_norm,
    output logic                                o_valid,
    output logic signed [ ERR_W-1:0]            o_error,
    output logic                                o_tone         // determinant not zero
);

  localparam int M_W = SUM_W + 1 + $clog2(AVERAGE);

  logic matrix_valid;
  logic signed [7:0][M_W-1:0] matrix;

  // ANGLE
  pdsp_tr_det_angle #(
      .SUM_W  (SUM_W),
      .ERR_W  (ERR_W),
      .AVERAGE(AVERAGE)
  ) u_angle (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_valid       (i_valid),
      .i_sums        (i_sums),
      .o_matrix_valid(matrix_valid),
      .o_matrix      (matrix),
      .o_valid       (o_valid),
      .o_error       (o_error),
      .o_tone        (o_tone)
  );

  // SQUARED NORM
  pdsp_tr_det_norm #(
      .M_W   (M_W),
      .NORM_W(NORM_W)
  ) u_norm (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (i_clear),
      .i_valid (matrix_valid),
      .i_matrix(matrix),
      .o_valid (o_norm_valid),
      .o_norm  (o_norm)
  );

endmodule
