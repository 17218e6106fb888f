// Cosine and sine of a 10-bit angle from the quarter-wave table.
module pdsp_sincos (
    input  logic        [9:0] i_angle,
    output logic signed [8:0] o_cos,
    output logic signed [8:0] o_sin
);

  logic [1:0] quadrant;
  logic [8:0] offset;
  logic [7:0] near;  // T(i)
  logic [7:0] far;  // T(256 - i)

  assign quadrant = i_angle[9:8];
  assign offset   = {1'b0, i_angle[7:0]};

  pdsp_cos_table u_near (
      .i_index(offset),
      .o_value(near)
  );

  pdsp_cos_table u_far (
      .i_index(9'd256 - offset),
      .o_value(far)
  );

  always_comb begin
    unique case (quadrant)
      2'd0: begin
        o_cos = 9'(near);
        o_sin = 9'(far);
      end
      2'd1: begin
        o_cos = -9'(far);
        o_sin = 9'(near);
      end
      2'd2: begin
        o_cos = -9'(near);
        o_sin = -9'(far);
      end
      default: begin
        o_cos = 9'(far);
        o_sin = -9'(near);
      end
    endcase
  end

endmodule
