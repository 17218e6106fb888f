// Cosine and sine of an angle from the quarter-wave table.
module pdsp_sincos #(
    parameter int ANGLE_W = 10,  // 2^-ANGLE_W turn
    parameter int OUT_W   = 9
) (
    input  logic        [ANGLE_W-1:0] i_angle,
    output logic signed [  OUT_W-1:0] o_cos,
    output logic signed [  OUT_W-1:0] o_sin
);

  localparam int VALUE_W = OUT_W - 1;
  localparam int TABLE_W = (ANGLE_W < 10) ? ANGLE_W - 2 : 8;  // log2 of table steps per quadrant
  localparam int FRAC_W = ANGLE_W - 2 - TABLE_W;  // angle bits below one table step

  logic [1:0] quadrant;
  logic [TABLE_W:0] offset;
  logic [VALUE_W-1:0] near;  // T(i)
  logic [VALUE_W-1:0] far;  // T(256 - i)
  logic [VALUE_W-1:0] cos_part;  // within the quadrant
  logic [VALUE_W-1:0] sin_part;

  assign quadrant = i_angle[ANGLE_W-1-:2];
  assign offset   = {1'b0, i_angle[ANGLE_W-3-:TABLE_W]};

  pdsp_cos_table #(
      .VALUE_W(VALUE_W),
      .INDEX_W(TABLE_W + 1)
  ) u_near (
      .i_index(offset),
      .o_value(near)
  );

  pdsp_cos_table #(
      .VALUE_W(VALUE_W),
      .INDEX_W(TABLE_W + 1)
  ) u_far (
      .i_index((TABLE_W + 1)'(1 << TABLE_W) - offset),
      .o_value(far)
  );

  // INTERPOLATION
  if (FRAC_W == 0) begin : g_table
    assign cos_part = near;
    assign sin_part = far;
  end else begin : g_step
    // First-order step from the table angle by delta = 2*pi*r/2^ANGLE_W rad, with 2*pi
    // held as STEP/2^10.
    localparam int STEP = 6434;
    localparam int SHIFT = ANGLE_W + 10;
    localparam int PROD_W = VALUE_W + FRAC_W + 14;
    localparam int STEP_W = PROD_W - SHIFT;
    localparam logic [PROD_W-1:0] HALF = PROD_W'(1) << (SHIFT - 1);
    localparam logic signed [VALUE_W+1:0] FULL = (VALUE_W + 2)'((1 << VALUE_W) - 1);

    logic [FRAC_W-1:0] residual;
    logic [PROD_W-1:0] residual_step;
    logic [STEP_W-1:0] cos_step;
    logic [STEP_W-1:0] sin_step;
    logic signed [VALUE_W+1:0] cos_sum;
    logic signed [VALUE_W+1:0] sin_sum;

    assign residual = i_angle[FRAC_W-1:0];
    assign residual_step = PROD_W'(residual) * PROD_W'(STEP);
    assign cos_step = STEP_W'((PROD_W'(far) * residual_step + HALF) >> SHIFT);
    assign sin_step = STEP_W'((PROD_W'(near) * residual_step + HALF) >> SHIFT);
    assign cos_sum = (VALUE_W + 2)'(near) - (VALUE_W + 2)'(cos_step);
    assign sin_sum = (VALUE_W + 2)'(far) + (VALUE_W + 2)'(sin_step);

    // The step can carry a value just past full scale or below zero near the quadrant ends.
    assign cos_part = cos_sum < 0 ? '0 : cos_sum > FULL ? FULL[VALUE_W-1:0] : cos_sum[VALUE_W-1:0];
    assign sin_part = sin_sum < 0 ? '0 : sin_sum > FULL ? FULL[VALUE_W-1:0] : sin_sum[VALUE_W-1:0];
  end

  // QUADRANT
  always_comb begin
    unique case (quadrant)
      2'd0: begin
        o_cos = OUT_W'(cos_part);
        o_sin = OUT_W'(sin_part);
      end
      2'd1: begin
        o_cos = -OUT_W'(sin_part);
        o_sin = OUT_W'(cos_part);
      end
      2'd2: begin
        o_cos = -OUT_W'(cos_part);
        o_sin = -OUT_W'(sin_part);
      end
      default: begin
        o_cos = OUT_W'(sin_part);
        o_sin = -OUT_W'(cos_part);
      end
    endcase
  end

  // ASSERTIONS
  initial assert (ANGLE_W >= 5 && ANGLE_W <= 18 && OUT_W >= 9);

endmodule
