// Clock-tone matrix of a block and its determinant angle.
module pdsp_tr_det_angle #(
    parameter int SUM_W   = 32,
    parameter int ERR_W   = 12,  // angle, 2^-12 turn
    parameter int AVERAGE = 1    // blocks summed per angle, a power of two
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_valid,
    input logic signed [7:0][SUM_W-1:0] i_sums,
    output logic o_matrix_valid,
    output logic signed [7:0][SUM_W+$clog2(AVERAGE):0] o_matrix,
    output logic o_valid,
    output logic signed [ERR_W-1:0] o_error,
    output logic o_tone  // determinant not zero
);

  localparam int AVERAGE_LOG = $clog2(AVERAGE);
  localparam int COUNT_W = AVERAGE_LOG > 0 ? AVERAGE_LOG : 1;
  localparam int M_W = SUM_W + 1 + AVERAGE_LOG;
  localparam int E_W = 16;  // normalized entry
  localparam int DET_W = 2 * E_W + 2;
  localparam int Z_W = 14;  // CORDIC angle, 2^-14 turn
  localparam int CORDIC_DELAY = 5;
  localparam int ANGLE_STAGES = 4 + CORDIC_DELAY + 1;

  // Entry order: xx re, xx im, xy re, xy im, yx re, yx im, yy re, yy im
  typedef logic signed [7:0][M_W-1:0] matrix_t;

  // VALID PIPELINES
  logic valid_r;
  logic average_valid_r;
  logic [ANGLE_STAGES-1:0] angle_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
      angle_valid_r <= '0;
    end else begin
      valid_r <= i_valid;
      angle_valid_r <= {angle_valid_r[ANGLE_STAGES-2:0], average_valid_r};
    end
  end

  // MATRIX
  matrix_t m_r;

  always_ff @(posedge i_clk) begin
    logic signed [M_W-1:0] a_xx, a_yy, l_xx, l_yy, z_re, z_im, l_re, l_im;
    a_xx = M_W'($signed(i_sums[0]));
    a_yy = M_W'($signed(i_sums[1]));
    l_xx = M_W'($signed(i_sums[2]));
    l_yy = M_W'($signed(i_sums[3]));
    z_re = M_W'($signed(i_sums[4]));
    z_im = M_W'($signed(i_sums[5]));
    l_re = M_W'($signed(i_sums[6]));
    l_im = M_W'($signed(i_sums[7]));
    m_r[0] <= a_xx;
    m_r[1] <= -l_xx;
    m_r[2] <= z_re + l_im;
    m_r[3] <= z_im - l_re;
    m_r[4] <= z_re - l_im;
    m_r[5] <= -z_im - l_re;
    m_r[6] <= a_yy;
    m_r[7] <= -l_yy;
  end

  // BLOCK AVERAGE
  logic [COUNT_W-1:0] count_r;
  matrix_t sum_r;
  matrix_t average_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r <= '0;
      sum_r <= '0;
      average_valid_r <= 1'b0;
    end else begin
      average_valid_r <= 1'b0;
      if (valid_r) begin
        if (count_r == COUNT_W'(AVERAGE - 1)) begin
          count_r <= '0;
          sum_r <= '0;
          average_valid_r <= 1'b1;
        end else begin
          count_r <= count_r + 1'b1;
          for (int e = 0; e < 8; e++) sum_r[e] <= sum_r[e] + m_r[e];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r && count_r == COUNT_W'(AVERAGE - 1)) begin
      for (int e = 0; e < 8; e++) average_r[e] <= sum_r[e] + m_r[e];
    end
  end

  // COMMON SHIFT
  logic [M_W-1:0] magnitude_or;
  logic [$clog2(M_W)-1:0] shift;
  matrix_t m_d_r;
  logic [$clog2(M_W)-1:0] shift_r;

  always_comb begin
    magnitude_or = '0;
    for (int e = 0; e < 8; e++) magnitude_or |= average_r[e] ^ {M_W{average_r[e][M_W-1]}};
    shift = '0;
    for (int b = E_W - 1; b < M_W; b++) begin
      if (magnitude_or[b]) shift = $clog2(M_W)'(b - (E_W - 2));
    end
  end

  always_ff @(posedge i_clk) begin
    m_d_r   <= average_r;
    shift_r <= shift;
  end

  logic signed [7:0][E_W-1:0] entry_r;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < 8; e++) entry_r[e] <= E_W'($signed(m_d_r[e]) >>> shift_r);
  end

  // DETERMINANT
  logic signed [7:0][2*E_W-1:0] product_r;
  logic signed [DET_W-1:0] det_re_r;
  logic signed [DET_W-1:0] det_im_r;

  function automatic logic signed [2*E_W-1:0] mul(input logic signed [E_W-1:0] a,
                                                  input logic signed [E_W-1:0] b);
    return (2 * E_W)'(a * b);
  endfunction

  always_ff @(posedge i_clk) begin
    product_r[0] <= mul(entry_r[0], entry_r[6]);  // xx re * yy re
    product_r[1] <= mul(entry_r[1], entry_r[7]);  // xx im * yy im
    product_r[2] <= mul(entry_r[2], entry_r[4]);  // xy re * yx re
    product_r[3] <= mul(entry_r[3], entry_r[5]);  // xy im * yx im
    product_r[4] <= mul(entry_r[0], entry_r[7]);  // xx re * yy im
    product_r[5] <= mul(entry_r[1], entry_r[6]);  // xx im * yy re
    product_r[6] <= mul(entry_r[2], entry_r[5]);  // xy re * yx im
    product_r[7] <= mul(entry_r[3], entry_r[4]);  // xy im * yx re
  end

  always_ff @(posedge i_clk) begin
    det_re_r <= DET_W'($signed(
        product_r[0]
    )) - DET_W'($signed(
        product_r[1]
    )) - DET_W'($signed(
        product_r[2]
    )) + DET_W'($signed(
        product_r[3]
    ));
    det_im_r <= DET_W'($signed(
        product_r[4]
    )) + DET_W'($signed(
        product_r[5]
    )) - DET_W'($signed(
        product_r[6]
    )) - DET_W'($signed(
        product_r[7]
    ));
  end

  // ANGLE
  logic [Z_W-1:0] angle;
  logic [CORDIC_DELAY-1:0] zero_r;
  logic signed [ERR_W-1:0] error_r;
  logic tone_r;

  pdsp_cordic_vec #(
      .IN_W(DET_W)
  ) u_cordic (
      .i_clk         (i_clk),
      .i_re          (det_re_r),
      .i_im          (det_im_r),
      .o_coarse_angle(),
      .o_angle       (angle),
      .o_mag         ()
  );

  always_ff @(posedge i_clk) begin
    zero_r <= {zero_r[CORDIC_DELAY-2:0], det_re_r == '0 && det_im_r == '0};
  end

  // A zero determinant has no angle, and the CORDIC would still return one.
  always_ff @(posedge i_clk) begin
    tone_r <= !zero_r[CORDIC_DELAY-1];
    error_r <= zero_r[CORDIC_DELAY-1] ? '0 :
        ERR_W'((angle + Z_W'(1 << (Z_W - ERR_W - 1))) >> (Z_W - ERR_W));
  end

  assign o_valid = angle_valid_r[ANGLE_STAGES-1];
  assign o_error = error_r;
  assign o_tone = tone_r;

  // MATRIX OUT
  assign o_matrix_valid = valid_r;
  assign o_matrix = m_r;

`ifndef SYNTHESIS
  a_toneless_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !o_tone |-> o_error == '0);
`endif

endmodule
