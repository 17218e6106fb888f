// Carrier bin from the lag-one autocorrelation of the input.
module pdsp_cdc_carrier
  import pdsp_pkg::*;
#(
    parameter int LANES  = 80,
    parameter int POINTS = 1024
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_start,
    input  logic                   i_valid,
    input  sample_t  [2*LANES-1:0] i_x,
    input  sample_t  [2*LANES-1:0] i_y,
    output logic                   o_done,
    output carrier_t               o_bin
);

  localparam int S = 2 * LANES;
  localparam int PRODUCTS = (S / 2 < 16) ? S / 2 : 16;  // per polarization
  localparam int STRIDE = S / PRODUCTS;
  localparam int TERMS = 2 * PRODUCTS;
  localparam int WINDOW_BITS = 12;  // valid beats per measurement, log2
  localparam int TERM_W = 2 * SAMPLE_W + 1;
  localparam int TREE_STAGES = 2;
  localparam int SUM_W = TERM_W + $clog2(TERMS);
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
  localparam int TAG_DEPTH = 1 + TREE_STAGES;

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

  // PRODUCTS
  // x[l] * conj(x[l-1]) on exact integers
  function automatic logic signed [2*TERM_W-1:0] lag_product(input sample_t now,
                                                             input sample_t previous);
    logic signed [TERM_W-1:0] now_re;
    logic signed [TERM_W-1:0] now_im;
    logic signed [TERM_W-1:0] previous_re;
    logic signed [TERM_W-1:0] previous_im;
    logic signed [TERM_W-1:0] re;
    logic signed [TERM_W-1:0] im;
    now_re = TERM_W'(now.re);
    now_im = TERM_W'(now.im);
    previous_re = TERM_W'(previous.re);
    previous_im = TERM_W'(previous.im);
    re = now_re * previous_re + now_im * previous_im;
    im = now_im * previous_re - now_re * previous_im;
    return {re, im};
  endfunction

  logic signed [TERMS-1:0][TERM_W-1:0] re_terms_r;
  logic signed [TERMS-1:0][TERM_W-1:0] im_terms_r;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < PRODUCTS; j++) begin
      {re_terms_r[j], im_terms_r[j]} <= lag_product(i_x[1+j*STRIDE], i_x[j*STRIDE]);
      {re_terms_r[PRODUCTS+j], im_terms_r[PRODUCTS+j]} <= lag_product(
          i_y[1+j*STRIDE], i_y[j*STRIDE]
      );
    end
  end

  logic signed [SUM_W-1:0] re_sum;
  logic signed [SUM_W-1:0] im_sum;

  pdsp_adder_tree #(
      .N     (TERMS),
      .IN_W  (TERM_W),
      .OUT_W (SUM_W),
      .STAGES(TREE_STAGES)
  ) u_re_tree (
      .i_clk  (i_clk),
      .i_terms(re_terms_r),
      .o_sum  (re_sum)
  );

  pdsp_adder_tree #(
      .N     (TERMS),
      .IN_W  (TERM_W),
      .OUT_W (SUM_W),
      .STAGES(TREE_STAGES)
  ) u_im_tree (
      .i_clk  (i_clk),
      .i_terms(im_terms_r),
      .o_sum  (im_sum)
  );

  // ACCUMULATION
  // A start drops every beat and result still in flight, so the next done belongs to it.
  logic [TAG_DEPTH-1:0] take_r;
  logic [TAG_DEPTH-1:0] first_r;
  logic [TAG_DEPTH-1:0] last_r;
  logic signed [ACC_W-1:0] acc_re_r;
  logic signed [ACC_W-1:0] acc_im_r;
  logic total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      take_r  <= '0;
      last_r  <= '0;
      total_r <= 1'b0;
    end else begin
      take_r  <= {take_r[TAG_DEPTH-2:0], take};
      last_r  <= {last_r[TAG_DEPTH-2:0], last};
      total_r <= take_r[TAG_DEPTH-1] && last_r[TAG_DEPTH-1];
    end
    first_r <= {first_r[TAG_DEPTH-2:0], count_r == '0};
    if (take_r[TAG_DEPTH-1]) begin
      acc_re_r <= (first_r[TAG_DEPTH-1] ? '0 : acc_re_r) + ACC_W'(re_sum);
      acc_im_r <= (first_r[TAG_DEPTH-1] ? '0 : acc_im_r) + ACC_W'(im_sum);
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
  initial assert (S % PRODUCTS == 0 && BIN_SHIFT >= 1 && BIN_LIMIT <= 127);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (Z_W + 1)'(o_bin) <= BIN_HIGH && (Z_W + 1)'(o_bin) >= BIN_LOW);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !measuring_r);

endmodule
