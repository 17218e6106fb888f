// Parallel quadrant prefix against the serial recursion, random jumps, bubbles and resets.
module tb_unwrap_prefix;

  parameter int LANES = 16;
  parameter int CYCLES = 20000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n;
  logic valid;
  logic [LANES-1:0][1:0] jump;
  logic [LANES-1:0][1:0] quadrant;

  pdsp_unwrap_prefix #(
      .LANES(LANES)
  ) u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (valid),
      .i_jump    (jump),
      .o_quadrant(quadrant)
  );

  // SERIAL RECURSION
  logic [1:0] serial_carry_r;
  logic [LANES-1:0][1:0] serial;

  always_comb begin
    logic [1:0] q;
    q = serial_carry_r;
    for (int k = 0; k < LANES; k++) begin
      q = q + jump[k];
      serial[k] = q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) serial_carry_r <= '0;
    else if (valid) serial_carry_r <= serial[LANES-1];
  end

  // PROPERTIES
  int failures = 0;

  a_quadrant_equal :
  assert property (@(posedge clk) disable iff (!rst_n) quadrant == serial)
  else failures++;

  // STIMULUS
  int nonzero_carry = 0;

  initial begin
    rst_n = 1'b0;
    valid = 1'b0;
    jump  = '0;
    repeat (3) @(posedge clk);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = $urandom % 1000 != 0;
      valid = $urandom % 8 != 0;
      for (int k = 0; k < LANES; k++) begin
        int r;
        r = $urandom % 16;
        jump[k] = r < 12 ? 2'd0 : (r < 14 ? 2'd1 : 2'd3);
        if ($urandom % 50 == 0) jump[k] = 2'd2;  // outside the legal set, still equal
      end
      if (serial_carry_r != 0) nonzero_carry++;
    end
    @(negedge clk);
    $display("lanes %0d cycles %0d, carry nonzero in %0d cycles, assertion failures %0d", LANES,
             CYCLES, nonzero_carry, failures);
    if (nonzero_carry < CYCLES / 4) $fatal(1, "stimulus never exercised the carry");
    if (failures != 0) $fatal(1, "prefix differs from the serial recursion");
    $display("TEST PASSED");
    $finish;
  end

endmodule
