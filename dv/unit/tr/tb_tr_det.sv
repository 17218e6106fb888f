// Unit testbench of pdsp_tr_det against a bit-exact model of the timing detector.
module tb_tr_det;

  parameter int AVERAGE = 1;

  localparam int SUM_W = 32;
  localparam int ERR_W = 12;
  localparam int NORM_W = 34;
  localparam real PI = 3.14159265358979323846;
  localparam int WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic in_valid = 1'b0;
  logic signed [7:0][SUM_W-1:0] sums;
  logic norm_valid;
  logic [NORM_W-1:0] norm;
  logic out_valid;
  logic signed [ERR_W-1:0] error;
  logic tone;

  always #1 clk = ~clk;

  pdsp_tr_det #(
      .SUM_W  (SUM_W),
      .ERR_W  (ERR_W),
      .NORM_W (NORM_W),
      .AVERAGE(AVERAGE)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_clear     (clear),
      .i_valid     (in_valid),
      .i_sums      (sums),
      .o_norm_valid(norm_valid),
      .o_norm      (norm),
      .o_valid     (out_valid),
      .o_error     (error),
      .o_tone      (tone)
  );

  // MODEL
  // Sum order: A_xx, A_yy, L_xx, L_yy, Z re, Z im, L re, L im. Matrix order: xx, xy, yx,
  // yy, real part then imaginary part.
  localparam int ATAN[10] = '{2048, 1209, 639, 324, 163, 81, 41, 20, 10, 5};  // 2^-14 turn

  function automatic void matrix(input longint s[8], output longint m[8]);
    m[0] = s[0];
    m[1] = -s[2];
    m[2] = s[4] + s[7];
    m[3] = s[5] - s[6];
    m[4] = s[4] - s[7];
    m[5] = -s[5] - s[6];
    m[6] = s[1];
    m[7] = -s[3];
  endfunction

  function automatic int model_error(input longint s[8], output longint det_re,
                                     output longint det_im);
    longint m[8];
    longint e[8];
    longint x, y;
    int r;
    int z;
    bit fits;
    matrix(s, m);
    r = 0;
    do begin
      fits = 1;
      for (int k = 0; k < 8; k++) if ((m[k] >>> r) > 32767 || (m[k] >>> r) < -32768) fits = 0;
      if (!fits) r++;
    end while (!fits);
    for (int k = 0; k < 8; k++) e[k] = m[k] >>> r;
    det_re = e[0] * e[6] - e[1] * e[7] - (e[2] * e[4] - e[3] * e[5]);
    det_im = e[0] * e[7] + e[1] * e[6] - (e[2] * e[5] + e[3] * e[4]);
    if (det_re == 0 && det_im == 0) return 0;
    if (det_re < 0) begin
      x = -4 * det_re;
      y = -4 * det_im;
      z = 8192;
    end else begin
      x = 4 * det_re;
      y = 4 * det_im;
      z = 0;
    end
    for (int i = 0; i < 10; i++) begin
      longint x_old;
      x_old = x;
      if (y >= 0) begin
        x = x + (y >>> i);
        y = y - (x_old >>> i);
        z = z + ATAN[i];
      end else begin
        x = x - (y >>> i);
        y = y + (x_old >>> i);
        z = z - ATAN[i];
      end
    end
    z = ((z % 16384) + 16384) % 16384;
    z = ((z + 2) % 16384) >> 2;
    return z >= 2048 ? z - 4096 : z;
  endfunction

  function automatic longint model_norm(input longint s[8]);
    longint m[8];
    longint total;
    matrix(s, m);
    total = 0;
    for (int k = 0; k < 8; k++) begin
      longint v;
      v = m[k] >>> 10;
      if (v > 32767) v = 32767;
      if (v < -32768) v = -32768;
      total += v * v;
    end
    return total;
  endfunction

  // STIMULUS AND SCOREBOARD
  int expected_error_q[$];
  bit expected_tone_q[$];
  longint group[8];  // sums of the blocks of the group in progress
  int group_blocks;
  longint expected_norm_q[$];
  int errors;
  int checked;
  int folded_zero;  // blocks with a determinant on the imaginary axis or at zero
  int cycle;

  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles\nTEST FAILED", cycle);
    if (norm_valid) begin
      if (expected_norm_q.size() == 0) begin
        $error("cycle %0d: norm with no block", cycle);
        errors++;
      end else begin
        longint expected;
        expected = expected_norm_q.pop_front();
        if (longint'(norm) != expected) begin
          $error("cycle %0d: norm %0d, model %0d", cycle, norm, expected);
          errors++;
        end
      end
    end
    if (out_valid) begin
      if (expected_error_q.size() == 0) begin
        $error("cycle %0d: error with no block", cycle);
        errors++;
      end else begin
        int expected;
        bit expected_tone;
        expected = expected_error_q.pop_front();
        expected_tone = expected_tone_q.pop_front();
        checked++;
        if (int'(error) != expected || tone != expected_tone) begin
          if (errors < 20)
            $error(
                "cycle %0d: timing error %0d tone %0b, model %0d tone %0b",
                cycle,
                error,
                tone,
                expected,
                expected_tone
            );
          errors++;
        end
      end
    end
  endtask

  // Every block gives a norm, and every AVERAGE-th block an angle of the group's sum.
  task automatic send(input longint s[8]);
    longint det_re, det_im;
    for (int k = 0; k < 8; k++) group[k] += s[k];
    group_blocks++;
    if (group_blocks == AVERAGE) begin
      expected_error_q.push_back(model_error(group, det_re, det_im));
      expected_tone_q.push_back(det_re != 0 || det_im != 0);
      if (det_re == 0) folded_zero++;
      for (int k = 0; k < 8; k++) group[k] = 0;
      group_blocks = 0;
    end
    expected_norm_q.push_back(model_norm(s));
    for (int k = 0; k < 8; k++) sums[k] = SUM_W'(s[k]);
    in_valid = 1'b1;
    tick();
    in_valid = 1'b0;
    repeat ($urandom_range(0, 3)) tick();
  endtask

  // One block and then blocks of zero, so the group's sum is that block
  task automatic send_alone(input longint s[8]);
    longint zero[8];
    for (int k = 0; k < 8; k++) zero[k] = 0;
    send(s);
    repeat (AVERAGE - 1) send(zero);
  endtask

  function automatic longint random_sum(int bits);
    longint v;
    v = longint'({$urandom, $urandom}) & ((longint'(1) << bits) - 1);
    return v - (longint'(1) << (bits - 1));
  endfunction

  // A diagonal matrix diag(a, j·b) has the determinant j·a·b, on the imaginary axis.
  task automatic send_imaginary(input longint a, input longint b);
    longint s[8];
    for (int k = 0; k < 8; k++) s[k] = 0;
    s[0] = a;
    s[3] = -b;
    send_alone(s);
  endtask

  task automatic drain();
    repeat (40) tick();
    if (expected_error_q.size() != 0 || expected_norm_q.size() != 0) begin
      $error("%0d errors and %0d norms never came out", expected_error_q.size(),
             expected_norm_q.size());
      errors++;
      expected_error_q.delete();
      expected_tone_q.delete();
      expected_norm_q.delete();
    end
  endtask

  initial begin
    longint s[8];
    for (int k = 0; k < 8; k++) group[k] = 0;
    group_blocks = 0;
    errors = 0;
    checked = 0;
    folded_zero = 0;
    cycle = 0;
    sums = '0;
    repeat (4) tick();
    rst_n = 1'b1;
    tick();

    // zero determinant: no clock tone at all, and one polarization copied onto the other
    for (int k = 0; k < 8; k++) s[k] = 0;
    send_alone(s);
    s = '{5000, 5000, 1200, 1200, 5000, 0, 1200, 0};
    send_alone(s);

    // determinants on the imaginary axis, small and large, both signs
    for (int a = 1; a <= 40; a++) begin
      send_imaginary(a, 1);
      send_imaginary(a, -1);
      send_imaginary(a, 53);
      send_imaginary(-a, 97);
    end
    for (int n = 0; n < 200; n++) send_imaginary(random_sum(16), random_sum(16));
    for (int n = 0; n < 50; n++) send_imaginary(random_sum(30), random_sum(30));

    // random blocks over the whole range, then near the normalization edges
    for (int n = 0; n < 3000; n++) begin
      int bits;
      bits = $urandom_range(2, SUM_W);
      for (int k = 0; k < 8; k++) s[k] = random_sum(bits);
      send(s);
    end
    for (int n = 0; n < 200; n++) begin
      for (int k = 0; k < 8; k++)
      s[k] = $urandom_range(1) ? 32767 - $urandom_range(3) : -32768 + $urandom_range(3);
      send_alone(s);
    end
    drain();

    // a clear drops the blocks in flight and a partly summed group
    for (int k = 0; k < 8; k++) s[k] = random_sum(20);
    for (int k = 0; k < 8; k++) sums[k] = SUM_W'(s[k]);
    in_valid = 1'b1;
    tick();
    in_valid = 1'b0;
    tick();
    clear = 1'b1;
    tick();
    clear = 1'b0;
    repeat (30) begin
      tick();
      if (out_valid || norm_valid) begin
        $error("cycle %0d: output of a block dropped by clear", cycle);
        errors++;
      end
    end
    send_imaginary(7, 11);
    drain();

    $display("blocks checked %0d, of which %0d with a determinant of zero real part", checked,
             folded_zero);
    if (checked < 3000 / AVERAGE || folded_zero < 400) begin
      $error("too few blocks checked");
      errors++;
    end
    if (errors != 0) begin
      $display("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
