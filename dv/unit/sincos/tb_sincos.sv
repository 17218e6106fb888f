// Every angle of pdsp_sincos against the table rule and against floating point.
module tb_sincos #(
    parameter int ANGLE_W = 10,
    parameter int OUT_W   = 9
);

  localparam int VALUE_W = OUT_W - 1;
  localparam int FRAC_W = ANGLE_W - 10;
  localparam int ANGLES = 1 << ANGLE_W;
  localparam real PI = 3.14159265358979323846;
  localparam real AMPLITUDE = real'((1 << VALUE_W) - 1);
  // Complex error. Half an LSB of table rounding per part, and with the step another half
  // LSB of rounding and its second-order term of 0.15 LSB at 8,191 full scale.
  localparam real BOUND = FRAC_W == 0 ? 0.71 : 1.63;

  logic [ANGLE_W-1:0] angle;
  logic signed [OUT_W-1:0] cos_out;
  logic signed [OUT_W-1:0] sin_out;

  pdsp_sincos #(
      .ANGLE_W(ANGLE_W),
      .OUT_W  (OUT_W)
  ) u_dut (
      .i_angle(angle),
      .o_cos  (cos_out),
      .o_sin  (sin_out)
  );

  // REFERENCE
  longint table_value[257];

  function automatic longint clamp(input longint value);
    if (value < 0) return 0;
    if (value > (longint'(1) << VALUE_W) - 1) return (longint'(1) << VALUE_W) - 1;
    return value;
  endfunction

  task automatic expected(input int e, output longint c, output longint s);
    int quadrant;
    int index;
    longint residual;
    longint near;
    longint far;
    longint half;
    quadrant = e >> (ANGLE_W - 2);
    index = (e >> FRAC_W) & 255;
    residual = longint'(e & ((1 << FRAC_W) - 1));
    near = table_value[index];
    far = table_value[256-index];
    if (FRAC_W > 0) begin
      half = longint'(1) << (ANGLE_W + 9);
      near = clamp(table_value[index] - ((table_value[256-index] * residual * 6434 + half) >>>
                                          (ANGLE_W + 10)));
      far = clamp(table_value[256-index] + ((table_value[index] * residual * 6434 + half) >>>
                                             (ANGLE_W + 10)));
    end
    case (quadrant)
      0: begin
        c = near;
        s = far;
      end
      1: begin
        c = -far;
        s = near;
      end
      2: begin
        c = -near;
        s = -far;
      end
      default: begin
        c = far;
        s = -near;
      end
    endcase
  endtask

  // SWEEP
  initial begin
    int mismatches;
    real worst;
    longint c;
    longint s;
    real theta;
    real error;

    mismatches = 0;
    worst = 0.0;
    for (int j = 0; j <= 256; j++) begin
      table_value[j] = longint'($floor(AMPLITUDE * $cos(PI * real'(j) / 512.0) + 0.5));
    end

    for (int e = 0; e < ANGLES; e++) begin
      angle = ANGLE_W'(e);
      #1;
      expected(e, c, s);
      if (longint'(cos_out) != c || longint'(sin_out) != s) begin
        if (mismatches < 10) begin
          $error("angle %0d: got (%0d, %0d), expected (%0d, %0d)", e, cos_out, sin_out, c, s);
        end
        mismatches++;
      end
      theta = 2.0 * PI * real'(e) / real'(ANGLES);
      error = $sqrt((real'(cos_out) - AMPLITUDE * $cos(theta)) ** 2 +
                    (real'(sin_out) - AMPLITUDE * $sin(theta)) ** 2);
      if (error > worst) worst = error;
    end

    $display("ANGLE_W %0d OUT_W %0d: %0d angles, %0d mismatches, largest error %.3f LSB (bound %.1f)",
             ANGLE_W, OUT_W, ANGLES, mismatches, worst, BOUND);
    if (mismatches == 0 && worst <= BOUND) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
