// Pipelined vectoring CORDIC, ten iterations, angle in 2^14 steps per turn.
module pdsp_cordic_vec #(
    parameter int IN_W = 12,
    localparam int WORK_W = IN_W + 4,
    localparam int Z_W = 14
) (
    input  logic                     i_clk,
    input  logic signed [  IN_W-1:0] i_re,
    input  logic signed [  IN_W-1:0] i_im,
    output logic        [   Z_W-1:0] o_coarse_angle,  // after six iterations, 3 clocks
    output logic        [   Z_W-1:0] o_angle,         // after ten iterations, 5 clocks
    output logic        [WORK_W-1:0] o_mag            // x after ten iterations, 5 clocks
);

  localparam int ITERATIONS = 10;
  localparam int STAGES = 5;
  localparam logic [Z_W-1:0] ANGLE_PI = Z_W'(1 << (Z_W - 1));
  localparam logic [ITERATIONS-1:0][Z_W-1:0] ATAN = {
    14'd5, 14'd10, 14'd20, 14'd41, 14'd81, 14'd163, 14'd324, 14'd639, 14'd1209, 14'd2048
  };

  typedef struct packed {
    logic signed [WORK_W-1:0] x;
    logic signed [WORK_W-1:0] y;
    logic [Z_W-1:0] z;
  } vec_t;

  function automatic vec_t iterate(input vec_t v, input int i);
    vec_t r;
    if (!v.y[WORK_W-1]) begin
      r.x = v.x + (v.y >>> i);
      r.y = v.y - (v.x >>> i);
      r.z = v.z + ATAN[i];
    end else begin
      r.x = v.x - (v.y >>> i);
      r.y = v.y + (v.x >>> i);
      r.z = v.z - ATAN[i];
    end
    return r;
  endfunction

  // PRE-ROTATION
  vec_t start;
  always_comb begin
    if (i_re[IN_W-1]) begin
      start.x = -(WORK_W'(i_re) <<< 2);
      start.y = -(WORK_W'(i_im) <<< 2);
      start.z = ANGLE_PI;
    end else begin
      start.x = WORK_W'(i_re) <<< 2;
      start.y = WORK_W'(i_im) <<< 2;
      start.z = '0;
    end
  end

  // ITERATIONS, TWO PER STAGE
  vec_t stage_r [STAGES];
  vec_t stage_in[STAGES];

  always_comb begin
    stage_in[0] = start;
    for (int s = 1; s < STAGES; s++) stage_in[s] = stage_r[s-1];
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < STAGES; s++) begin
      stage_r[s] <= iterate(iterate(stage_in[s], 2 * s), 2 * s + 1);
    end
  end

  assign o_coarse_angle = stage_r[2].z;
  assign o_angle = stage_r[STAGES-1].z;
  assign o_mag = stage_r[STAGES-1].x;

endmodule
