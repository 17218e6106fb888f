// Window, accumulation and angle of the carrier measurement.
module pdsp_cdc_carrier_bin
  import pdsp_pkg::*;
#(
    parameter int POINTS = 1024,
    parameter int SUM_W  = 26,
    parameter int DELAY  = 4      // clocks from a beat to its sum
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    input  logic                    i_valid,
    input  logic signed [SUM_W-1:0] i_re,
    input  logic signed [SUM_W-1:0] i_im,
    output logic                    o_done,
    output carrier_t                o_bin
);

  localparam int WINDOW_BITS = 12;  // valid beats per measurement, log2
  localparam int ACC_W = SUM_W + WINDOW_BITS;
  localparam int ANGLE_IN_W = 16;
  localparam int TOP_BIT = ANGLE_IN_W - 3;  // highest set bit after scaling
  localparam int SHIFT_W = $clog2(ACC_W);
  localparam int Z_W = 14;
  localparam int BIN_SHIFT = Z_W - $clog2(POINTS);
  localparam int BIN_LIMIT = POINTS / 16;
  localparam logic signed [Z_W:0] BIN_HIGH = (Z_W + 1)'(BIN_LIMIT);
  localparam logic signed [Z_W:0] BIN_LOW = -(Z_W + 1)'(BIN_LIMIT);
  localparam logic signed [Z_W:0] BIN_HALF = (Z_W + 1)'(1 << (BIN_SHIFT - 1));
  localparam int CORDIC_DEPTH = 5;

  // WINDOW
  logic measuring_r;
  logic [WINDOW_BITS-1:0] count_r;
  logic take;
  logic last;

  assign take = measuring_r && i_valid && !i_start;
  assign last = take && count_r == '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      measuring_r <= 1'b0;
      count_r <= '0;
    end else if (i_start) begin
      measuring_r <= 1'b1;
      count_r <= '0;
    end else if (take) begin
      count_r <= count_r + 1'b1;
      if (last) measuring_r <= 1'b0;
    end
  end

  // ACCUMULATION
  // A start drops every beat and result still in flight, so the next done belongs to it.
  logic [DELAY-1:0] take_r;
  logic [DELAY-1:0] first_r;
  logic [DELAY-1:0] last_r;
  logic signed [ACC_W-1:0] acc_re_r;
  logic signed [ACC_W-1:0] acc_im_r;
  logic total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      take_r  <= '0;
      last_r  <= '0;
      total_r <= 1'b0;
    end else begin
      take_r  <= {take_r[DELAY-2:0], take};
      last_r  <= {last_r[DELAY-2:0], last};
      total_r <= take_r[DELAY-1] && last_r[DELAY-1];
    end
    first_r <= {first_r[DELAY-2:0], count_r == '0};
    if (take_r[DELAY-1]) begin
      acc_re_r <= (first_r[DELAY-1] ? '0 : acc_re_r) + ACC_W'(i_re);
      acc_im_r <= (first_r[DELAY-1] ? '0 : acc_im_r) + ACC_W'(i_im);
    end
  end

  // SCALING FOR THE ANGLE
  logic [ACC_W-1:0] magnitude_r;
  logic [SHIFT_W-1:0] shift_r;
  logic [SHIFT_W-1:0] shift;
  logic signed [ANGLE_IN_W-1:0] cordic_re_r;
  logic signed [ANGLE_IN_W-1:0] cordic_im_r;
  logic [2:0] scale_valid_r;

  always_comb begin
    shift = '0;
    for (int b = TOP_BIT + 1; b < ACC_W; b++) begin
      if (magnitude_r[b]) shift = SHIFT_W'(b - TOP_BIT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) scale_valid_r <= '0;
    else scale_valid_r <= {scale_valid_r[1:0], total_r};
    magnitude_r <= (acc_re_r[ACC_W-1] ? -acc_re_r : acc_re_r) |
        (acc_im_r[ACC_W-1] ? -acc_im_r : acc_im_r);
    shift_r <= shift;
    cordic_re_r <= ANGLE_IN_W'(acc_re_r >>> shift_r);
    cordic_im_r <= ANGLE_IN_W'(acc_im_r >>> shift_r);
  end

  // ANGLE AND BIN
  logic [Z_W-1:0] angle;
  logic [CORDIC_DEPTH-1:0] angle_valid_r;
  logic signed [Z_W:0] rounded;
  carrier_t bin_r;
  logic done_r;

  pdsp_cordic_vec #(
      .IN_W(ANGLE_IN_W)
  ) u_cordic (
      .i_clk         (i_clk),
      .i_re          (cordic_re_r),
      .i_im          (cordic_im_r),
      .o_coarse_angle(),
      .o_angle       (angle),
      .o_mag         ()
  );

  assign rounded = ($signed({angle[Z_W-1], angle}) + BIN_HALF) >>> BIN_SHIFT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      angle_valid_r <= '0;
      bin_r <= '0;
      done_r <= 1'b0;
    end else begin
      angle_valid_r <= i_start ? '0 : {angle_valid_r[CORDIC_DEPTH-2:0], scale_valid_r[2]};
      done_r <= angle_valid_r[CORDIC_DEPTH-1] && !i_start;
      if (angle_valid_r[CORDIC_DEPTH-1] && !i_start) begin
        if (rounded > BIN_HIGH) bin_r <= carrier_t'(BIN_HIGH);
        else if (rounded < BIN_LOW) bin_r <= carrier_t'(BIN_LOW);
        else bin_r <= carrier_t'(rounded);
      end
    end
  end

  assign o_done = done_r;
  assign o_bin  = bin_r;

  // ASSERTIONS
  initial assert (DELAY >= 2 && BIN_SHIFT >= 1 && BIN_LIMIT <= 127);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (Z_W + 1)'(o_bin) <= BIN_HIGH && (Z_W + 1)'(o_bin) >= BIN_LOW);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !measuring_r);

endmodule
