// Clock-tone matrix of a block: determinant angle and squared norm.
module pdsp_tr_det #(
    parameter int SUM_W  = 32,
    parameter int ERR_W  = 12,  // angle, 2^-12 turn
    parameter int NORM_W = 34
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_clear,
    input  logic                                i_valid,
    input  logic signed [       7:0][SUM_W-1:0] i_sums,
    output logic                                o_norm_valid,
    output logic        [NORM_W-1:0]            o_norm,
    output logic                                o_valid,
    output logic signed [ ERR_W-1:0]            o_error
);

  localparam int M_W = SUM_W + 1;
  localparam int E_W = 16;  // normalized entry
  localparam int NORM_SHIFT = 10;
  localparam int DET_W = 2 * E_W + 2;
  localparam int C_W = DET_W + 3;
  localparam int Z_W = 16;  // CORDIC angle, 2^-16 turn
  localparam int ITERATIONS = 14;
  localparam int PER_STAGE = 2;
  localparam int CORDIC_STAGES = ITERATIONS / PER_STAGE;
  localparam int STAGES = 5 + 1 + CORDIC_STAGES + 1;
  localparam real PI = 3.14159265358979323846;

  // Entry order: xx re, xx im, xy re, xy im, yx re, yx im, yy re, yy im
  typedef logic signed [7:0][M_W-1:0] matrix_t;

  typedef int atan_table_t[ITERATIONS];

  function automatic atan_table_t atan_table();
    atan_table_t angles;
    for (int i = 0; i < ITERATIONS; i++) begin
      angles[i] = int'($atan(1.0 / (2.0 ** i)) / (2.0 * PI) * 65536.0);
    end
    return angles;
  endfunction

  localparam atan_table_t ATAN = atan_table();  // 2^-16 turn

  // VALID PIPELINE
  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) valid_r <= '0;
    else valid_r <= {valid_r[STAGES-2:0], i_valid};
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

  // COMMON SHIFT
  logic [M_W-1:0] magnitude_or;
  logic [$clog2(M_W)-1:0] shift;
  matrix_t m_d_r;
  logic [$clog2(M_W)-1:0] shift_r;

  always_comb begin
    magnitude_or = '0;
    for (int e = 0; e < 8; e++) magnitude_or |= m_r[e] ^ {M_W{m_r[e][M_W-1]}};
    shift = '0;
    for (int b = E_W - 1; b < M_W; b++) begin
      if (magnitude_or[b]) shift = $clog2(M_W)'(b - (E_W - 2));
    end
  end

  always_ff @(posedge i_clk) begin
    m_d_r   <= m_r;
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

  // VECTORING CORDIC
  logic signed [CORDIC_STAGES-1:0][C_W-1:0] cx_r;
  logic signed [CORDIC_STAGES-1:0][C_W-1:0] cy_r;
  logic [CORDIC_STAGES:0][Z_W-1:0] cz_r;

  always_ff @(posedge i_clk) begin
    if (det_re_r < 0) begin
      cx_r[0] <= -C_W'(det_re_r);
      cy_r[0] <= -C_W'(det_im_r);
      cz_r[0] <= Z_W'(1 << (Z_W - 1));
    end else begin
      cx_r[0] <= C_W'(det_re_r);
      cy_r[0] <= C_W'(det_im_r);
      cz_r[0] <= '0;
    end
  end

  for (genvar s = 0; s < CORDIC_STAGES; s++) begin : g_cordic
    logic signed [C_W-1:0] x_next;
    logic signed [C_W-1:0] y_next;
    logic [Z_W-1:0] z_next;

    always_comb begin
      x_next = cx_r[s];
      y_next = cy_r[s];
      z_next = cz_r[s];
      for (int k = 0; k < PER_STAGE; k++) begin
        logic signed [C_W-1:0] x_shift;
        logic signed [C_W-1:0] y_shift;
        x_shift = x_next >>> (s * PER_STAGE + k);
        y_shift = y_next >>> (s * PER_STAGE + k);
        if (y_next >= 0) begin
          x_next = x_next + y_shift;
          y_next = y_next - x_shift;
          z_next = z_next + Z_W'(ATAN[s*PER_STAGE+k]);
        end else begin
          x_next = x_next - y_shift;
          y_next = y_next + x_shift;
          z_next = z_next - Z_W'(ATAN[s*PER_STAGE+k]);
        end
      end
    end

    always_ff @(posedge i_clk) cz_r[s+1] <= z_next;

    if (s < CORDIC_STAGES - 1) begin : g_carry
      always_ff @(posedge i_clk) begin
        cx_r[s+1] <= x_next;
        cy_r[s+1] <= y_next;
      end
    end
  end

  logic signed [ERR_W-1:0] error_r;

  always_ff @(posedge i_clk) begin
    error_r <= ERR_W'((cz_r[CORDIC_STAGES] + Z_W'(1 << (Z_W - ERR_W - 1))) >> (Z_W - ERR_W));
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_error = error_r;

  // SQUARED NORM
  logic [7:0][2*E_W-1:0] square_r;
  logic [NORM_W-1:0] norm_r;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < 8; e++) begin
      logic signed [M_W-1:0] scaled;
      logic signed [E_W-1:0] clipped;
      scaled = $signed(m_r[e]) >>> NORM_SHIFT;
      if (scaled > M_W'((1 << (E_W - 1)) - 1)) clipped = E_W'((1 << (E_W - 1)) - 1);
      else if (scaled < -M_W'(1 << (E_W - 1))) clipped = E_W'(-(1 << (E_W - 1)));
      else clipped = scaled[E_W-1:0];
      square_r[e] <= (2 * E_W)'(clipped * clipped);
    end
  end

  logic [1:0][NORM_W-1:0] half_r;

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < 2; h++) begin
      logic [NORM_W-1:0] acc;
      acc = '0;
      for (int e = 0; e < 4; e++) acc += NORM_W'(square_r[4*h+e]);
      half_r[h] <= acc;
    end
    norm_r <= half_r[0] + half_r[1];
  end

  assign o_norm_valid = valid_r[3];
  assign o_norm = norm_r;

endmodule
