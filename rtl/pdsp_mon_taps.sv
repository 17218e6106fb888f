// Residual CD and DGD figures from the moments of the equalizer taps.
module pdsp_mon_taps
  import pdsp_pkg::*;
#(
    parameter int TAPS      = 15,
    parameter int ACC_W     = 48,
    parameter int ACC_SHIFT = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input tap_t [3:0][TAPS-1:0] i_taps,

    output logic signed [31:0] o_cd_num,
    output logic        [31:0] o_cd_den,
    output logic signed [31:0] o_dgd_num,
    output logic        [31:0] o_dgd_den
);

  localparam int TAP_COUNT = 4 * TAPS;
  localparam int TAP_INDEX_W = $clog2(TAP_COUNT);
  localparam int CENTRE = (TAPS - 1) / 2;

  // TAP MOMENTS
  // One tap per clock is visited, so the moments refresh every 4 * TAPS clocks.
  localparam int TAP_SUM_W = TAP_W + $clog2(TAPS);
  localparam int RAMP_SUM_W = TAP_W + $clog2(TAPS * (CENTRE + 1)) + 1;
  localparam int DELAY_W = TAP_SUM_W + RAMP_SUM_W;
  localparam int LEVEL_W = 2 * TAP_SUM_W;

  logic [TAP_INDEX_W-1:0] tap_index_r;
  logic [1:0] tap_filter_r;
  logic [$clog2(TAPS)-1:0] tap_position_r;
  logic [1:0] moment_valid_r;
  tap_t tap_r;
  logic [1:0] filter_r;
  logic signed [4:0] offset_r;
  logic first_r;  // first tap of a filter
  logic last_r;  // last tap of a filter
  logic [2*TAP_W:0] energy_r;
  logic [5:0] offset_square_r;  // 0 to 49
  logic signed [ACC_W-1:0] energy_acc_r;
  logic signed [ACC_W-1:0] second_acc_r;
  logic signed [31:0] cd_num_r;
  logic [31:0] cd_den_r;
  logic sweep_end_r;
  logic signed [ACC_W-1:0] weighted_twice;

  localparam logic signed [ACC_W-1:0] NARROW_MAX = ACC_W'(64'sd2147483647);
  localparam logic signed [ACC_W-1:0] NARROW_MIN = ACC_W'(-64'sd2147483648);

  // The energy is weighted by the square of the offset in one product.
  assign weighted_twice = $signed(ACC_W'(offset_square_r) * ACC_W'(energy_r));

  function automatic logic signed [31:0] narrow(input logic signed [ACC_W-1:0] value);
    logic signed [ACC_W-1:0] shifted;
    logic signed [31:0] result;
    shifted = value >>> ACC_SHIFT;
    if (shifted > NARROW_MAX) result = 32'sh7FFF_FFFF;
    else if (shifted < NARROW_MIN) result = 32'sh8000_0000;
    else result = shifted[31:0];
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_index_r <= '0;
      tap_filter_r <= '0;
      tap_position_r <= '0;
      moment_valid_r <= '0;
      sweep_end_r <= 1'b0;
      energy_acc_r <= '0;
      second_acc_r <= '0;
      cd_num_r <= '0;
      cd_den_r <= '0;
    end else begin
      tap_index_r <= (tap_index_r == TAP_INDEX_W'(TAP_COUNT - 1)) ? '0 : tap_index_r + 1'b1;
      if (tap_position_r == $clog2(TAPS)'(TAPS - 1)) begin
        tap_position_r <= '0;
        tap_filter_r   <= tap_filter_r + 2'd1;
      end else begin
        tap_position_r <= tap_position_r + 1'b1;
      end
      moment_valid_r <= {moment_valid_r[0], tap_index_r == TAP_INDEX_W'(TAP_COUNT - 1)};
      sweep_end_r <= moment_valid_r[1];

      if (sweep_end_r) begin
        cd_num_r <= narrow(second_acc_r);
        cd_den_r <= 32'(narrow(energy_acc_r));
        energy_acc_r <= ACC_W'(energy_r);
        second_acc_r <= weighted_twice;
      end else begin
        energy_acc_r <= energy_acc_r + ACC_W'(energy_r);
        second_acc_r <= second_acc_r + weighted_twice;
      end
    end
  end

  logic [  TAP_W-1:0] re_magnitude;
  logic [  TAP_W-1:0] im_magnitude;
  logic [2*TAP_W-1:0] re_square;
  logic [2*TAP_W-1:0] im_square;

  assign re_magnitude = TAP_W'(tap_r.re[TAP_W-1] ? -tap_r.re : tap_r.re);
  assign im_magnitude = TAP_W'(tap_r.im[TAP_W-1] ? -tap_r.im : tap_r.im);

  pdsp_square #(
      .W(TAP_W)
  ) u_re_square (
      .i_value (re_magnitude),
      .o_square(re_square)
  );

  pdsp_square #(
      .W(TAP_W)
  ) u_im_square (
      .i_value (im_magnitude),
      .o_square(im_square)
  );

  always_ff @(posedge i_clk) begin
    tap_r <= i_taps[tap_filter_r][tap_position_r];
    filter_r <= tap_filter_r;
    offset_r <= 5'($signed({1'b0, tap_position_r}) - CENTRE);
    first_r <= (tap_position_r == '0);
    energy_r <= (2 * TAP_W + 1)'(re_square) + (2 * TAP_W + 1)'(im_square);
    offset_square_r <= 6'(offset_r * offset_r);
  end

  // BAND-CENTRE DELAY
  // Re(S1 * conj(S0)) and |S0|^2 of each filter, S0 the sum of its taps and S1 the sum
  // weighted by tap offset. S1 of output Y's filters is negated ahead of the multiply,
  // which keeps the sign out of the accumulate and report cycle.
  logic signed [TAP_SUM_W-1:0] tap_sum_re_r;
  logic signed [TAP_SUM_W-1:0] tap_sum_im_r;
  logic signed [RAMP_SUM_W-1:0] ramp_sum_re_r;
  logic signed [RAMP_SUM_W-1:0] ramp_sum_im_r;
  logic signed [RAMP_SUM_W-1:0] ramp_re;
  logic signed [RAMP_SUM_W-1:0] ramp_im;
  logic signed [RAMP_SUM_W-1:0] signed_ramp_re;
  logic signed [RAMP_SUM_W-1:0] signed_ramp_im;
  logic filter_done_r;
  logic [1:0] filter_sum_id_r;
  logic product_valid_r;
  logic [1:0] product_filter_r;
  logic signed [DELAY_W-1:0] delay_re_r;
  logic signed [DELAY_W-1:0] delay_im_r;
  logic [LEVEL_W-1:0] level_re_r;
  logic [LEVEL_W-1:0] level_im_r;
  logic signed [ACC_W-1:0] delay_acc_r;
  logic signed [ACC_W-1:0] level_acc_r;
  logic signed [ACC_W-1:0] delay_next;
  logic signed [ACC_W-1:0] level_next;
  logic signed [31:0] dgd_num_r;
  logic [31:0] dgd_den_r;

  assign ramp_re = RAMP_SUM_W'(offset_r) * RAMP_SUM_W'(tap_r.re);
  assign ramp_im = RAMP_SUM_W'(offset_r) * RAMP_SUM_W'(tap_r.im);
  assign signed_ramp_re = (filter_sum_id_r inside {2'(FILTER_YX), 2'(FILTER_YY)}) ?
      -ramp_sum_re_r : ramp_sum_re_r;
  assign signed_ramp_im = (filter_sum_id_r inside {2'(FILTER_YX), 2'(FILTER_YY)}) ?
      -ramp_sum_im_r : ramp_sum_im_r;

  logic [TAP_SUM_W-1:0] sum_re_magnitude;
  logic [TAP_SUM_W-1:0] sum_im_magnitude;
  logic [  LEVEL_W-1:0] sum_re_square;
  logic [  LEVEL_W-1:0] sum_im_square;

  assign sum_re_magnitude = TAP_SUM_W'(tap_sum_re_r[TAP_SUM_W-1] ? -tap_sum_re_r : tap_sum_re_r);
  assign sum_im_magnitude = TAP_SUM_W'(tap_sum_im_r[TAP_SUM_W-1] ? -tap_sum_im_r : tap_sum_im_r);

  pdsp_square #(
      .W(TAP_SUM_W)
  ) u_sum_re_square (
      .i_value (sum_re_magnitude),
      .o_square(sum_re_square)
  );

  pdsp_square #(
      .W(TAP_SUM_W)
  ) u_sum_im_square (
      .i_value (sum_im_magnitude),
      .o_square(sum_im_square)
  );

  always_ff @(posedge i_clk) begin
    if (first_r) begin
      tap_sum_re_r  <= TAP_SUM_W'(tap_r.re);
      tap_sum_im_r  <= TAP_SUM_W'(tap_r.im);
      ramp_sum_re_r <= ramp_re;
      ramp_sum_im_r <= ramp_im;
    end else begin
      tap_sum_re_r  <= tap_sum_re_r + TAP_SUM_W'(tap_r.re);
      tap_sum_im_r  <= tap_sum_im_r + TAP_SUM_W'(tap_r.im);
      ramp_sum_re_r <= ramp_sum_re_r + ramp_re;
      ramp_sum_im_r <= ramp_sum_im_r + ramp_im;
    end
    filter_sum_id_r <= filter_r;

    delay_re_r <= DELAY_W'(signed_ramp_re) * DELAY_W'(tap_sum_re_r);
    delay_im_r <= DELAY_W'(signed_ramp_im) * DELAY_W'(tap_sum_im_r);
    level_re_r <= sum_re_square;
    level_im_r <= sum_im_square;
    product_filter_r <= filter_sum_id_r;
  end

  assign delay_next = ((product_filter_r == 2'(FILTER_XX)) ? '0 : delay_acc_r) +
      ACC_W'(delay_re_r) + ACC_W'(delay_im_r);
  assign level_next = ((product_filter_r == 2'(FILTER_XX)) ? '0 : level_acc_r) +
      ACC_W'(level_re_r) + ACC_W'(level_im_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= 1'b0;
      filter_done_r <= 1'b0;
      product_valid_r <= 1'b0;
      delay_acc_r <= '0;
      level_acc_r <= '0;
      dgd_num_r <= '0;
      dgd_den_r <= '0;
    end else begin
      last_r <= (tap_position_r == $clog2(TAPS)'(TAPS - 1));
      filter_done_r <= last_r;
      product_valid_r <= filter_done_r;
      if (product_valid_r) begin
        delay_acc_r <= delay_next;
        level_acc_r <= level_next;
        if (product_filter_r == 2'(FILTER_YY)) begin
          dgd_num_r <= narrow(delay_next);
          dgd_den_r <= 32'(narrow(level_next));
        end
      end
    end
  end

  // OUTPUTS
  assign o_cd_num  = cd_num_r;
  assign o_cd_den  = cd_den_r;
  assign o_dgd_num = dgd_num_r;
  assign o_dgd_den = dgd_den_r;

  // ASSERTIONS
  a_reports_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      product_valid_r && product_filter_r == 2'(FILTER_YY) |-> sweep_end_r);

endmodule
