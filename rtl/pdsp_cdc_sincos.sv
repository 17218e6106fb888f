// CORDIC rotation of a scaled start vector to a 12-bit complex coefficient.
module pdsp_cdc_sincos
  import pdsp_cdc_pkg::*;
(
    input  logic                   i_clk,
    input  logic  [ANGLE_IN_W-1:0] i_angle,  // 2^-16 turn
    input  logic  [  CORDIC_W-2:0] i_start,  // start amplitude, gain compensated
    output coef_t                  o_coef
);

  localparam int STAGES = CORDIC_ITER / 2;

  typedef struct packed {
    logic signed [CORDIC_W-1:0]   x;
    logic signed [CORDIC_W-1:0]   y;
    logic signed [CORDIC_Z_W-1:0] z;
  } vector_t;

  // QUADRANT FOLD
  // The nearest multiple of a quarter turn is rotated exactly, leaving at most 1/8 turn.
  logic [1:0] quadrant;
  logic signed [ANGLE_IN_W-1:0] residual;
  logic signed [CORDIC_W-1:0] start;
  vector_t fold_r;

  assign quadrant = 2'((i_angle + ANGLE_IN_W'(1 << (ANGLE_IN_W - 3))) >> (ANGLE_IN_W - 2));
  assign residual = $signed(i_angle - {quadrant, {(ANGLE_IN_W - 2) {1'b0}}});
  assign start = $signed({1'b0, i_start});

  always_ff @(posedge i_clk) begin
    fold_r.z <= CORDIC_Z_W'(residual) <<< (CORDIC_Z_W - ANGLE_IN_W);
    case (quadrant)
      2'd0: begin
        fold_r.x <= start;
        fold_r.y <= '0;
      end
      2'd1: begin
        fold_r.x <= '0;
        fold_r.y <= start;
      end
      2'd2: begin
        fold_r.x <= -start;
        fold_r.y <= '0;
      end
      default: begin
        fold_r.x <= '0;
        fold_r.y <= -start;
      end
    endcase
  end

  // ITERATIONS
  function automatic vector_t iterate(input vector_t v, input int i,
                                      input logic signed [CORDIC_Z_W-1:0] angle);
    vector_t result;
    if (!v.z[CORDIC_Z_W-1]) begin
      result.x = v.x - (v.y >>> i);
      result.y = v.y + (v.x >>> i);
      result.z = v.z - angle;
    end else begin
      result.x = v.x + (v.y >>> i);
      result.y = v.y - (v.x >>> i);
      result.z = v.z + angle;
    end
    return result;
  endfunction

  vector_t [STAGES:0] stage_r;

  assign stage_r[0] = fold_r;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam logic signed [CORDIC_Z_W-1:0] ANGLE_EVEN = CORDIC_Z_W'(cordic_atan(2 * s));
    localparam logic signed [CORDIC_Z_W-1:0] ANGLE_ODD = CORDIC_Z_W'(cordic_atan(2 * s + 1));

    always_ff @(posedge i_clk) begin
      stage_r[s+1] <= iterate(iterate(stage_r[s], 2 * s, ANGLE_EVEN), 2 * s + 1, ANGLE_ODD);
    end
  end

  // OUTPUT ROUNDING
  function automatic logic signed [COEF_W-1:0] finish(input logic signed [CORDIC_W-1:0] value);
    logic signed [CORDIC_W-1:0] rounded;
    rounded = (value + CORDIC_W'(1 << (CORDIC_GUARD - 1))) >>> CORDIC_GUARD;
    if (rounded > CORDIC_W'(COEF_FULL)) return COEF_W'(COEF_FULL);
    if (rounded < -CORDIC_W'(COEF_FULL)) return COEF_W'(-COEF_FULL);
    return rounded[COEF_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    o_coef.re <= finish(stage_r[STAGES].x);
    o_coef.im <= finish(stage_r[STAGES].y);
  end

endmodule
