// Parallel quadrant prefix against the serial recursion, for any input sequence.
module formal_unwrap_prefix #(
    parameter int LANES = 4
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_valid,
    input logic [LANES-1:0][1:0] i_jump
);

  logic [LANES-1:0][1:0] quadrant;

  pdsp_unwrap_prefix #(
      .LANES(LANES)
  ) u_dut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_valid),
      .i_jump    (i_jump),
      .o_quadrant(quadrant)
  );

  // SERIAL RECURSION
  logic [1:0] serial_carry_r;
  logic [LANES-1:0][1:0] serial;

  always_comb begin
    logic [1:0] q;
    q = serial_carry_r;
    for (int k = 0; k < LANES; k++) begin
      q = q + i_jump[k];
      serial[k] = q;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) serial_carry_r <= '0;
    else if (i_valid) serial_carry_r <= serial[LANES-1];
  end

  // START IN RESET
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // PROPERTIES
  always_comb begin
    if (started_r) begin
      assert (quadrant == serial);
    end
  end

endmodule
