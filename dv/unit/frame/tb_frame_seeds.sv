// Header seed test, which fails when a lag or rotation of one header resembles either header.
module tb_frame_seeds;
  import pdsp_pkg::*;

  localparam int LIMIT = 32;  // a quarter of the peak

  int quadrant[2][HDR_LEN];
  int errors;

  // Header symbols from the LFSR as the line frame defines it, checked against the package.
  task automatic build(int k, bit [14:0] seed);
    bit [14:0] state, pkg_state;
    state = seed;
    pkg_state = seed;
    for (int j = 0; j < HDR_LEN; j++) begin
      bit b0, b1;
      b0 = state[14];
      state = {state[13:0], state[14] ^ state[13]};
      b1 = state[14];
      state = {state[13:0], state[14] ^ state[13]};
      if (lfsr_symbol(pkg_state) != {b1, b0}) begin
        errors++;
        $error("package LFSR differs at symbol %0d of seed %h", j, seed);
      end
      pkg_state = lfsr_advance(pkg_state);
      quadrant[k][j] = {b1, b1 ^ b0};
    end
  endtask

  function automatic int correlation(int a, int b, int lag, int r);
    int n[4];
    n = '{0, 0, 0, 0};
    for (int j = 0; j < HDR_LEN; j++) begin
      if (j + lag >= 0 && j + lag < HDR_LEN) n[(quadrant[b][j+lag]-quadrant[a][j]+4)%4]++;
    end
    return n[r] - n[(r+2)%4];
  endfunction

  // WATCHDOG
  initial begin
    #1000;
    $fatal(1, "watchdog");
  end

  initial begin
    int worst;
    int cycles;
    errors = 0;
    cycles = 0;
    build(0, SEED_X);
    build(1, SEED_Y);
    worst = -HDR_LEN;
    for (int a = 0; a < 2; a++) begin
      for (int b = 0; b < 2; b++) begin
        for (int lag = -(HDR_LEN - 1); lag < HDR_LEN; lag++) begin
          for (int r = 0; r < 4; r++) begin
            int c;
            c = correlation(a, b, lag, r);
            cycles++;
            if (a == b && lag == 0 && r == 0) begin
              if (c != HDR_LEN) begin
                errors++;
                $error("peak of header %0d is %0d", a, c);
              end
            end else if (c > worst) begin
              worst = c;
            end
          end
        end
      end
    end
    if (cycles != 4 * (2 * HDR_LEN - 1) * 4) $fatal(1, "search incomplete");
    $display("largest correlation off the peak: %0d (limit %0d)", worst, LIMIT);
    if (worst > LIMIT) begin
      errors++;
      $error("seeds correlate too strongly");
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
