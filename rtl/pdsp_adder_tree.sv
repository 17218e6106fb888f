// Pipelined signed adder tree with a fixed number of register stages.
module pdsp_adder_tree #(
    parameter int N = 16,
    parameter int IN_W = 16,
    parameter int OUT_W = IN_W + $clog2(N),
    parameter int GROUP = 8,
    parameter int STAGES = 3
) (
    input  logic                              i_clk,
    input  logic signed [    N-1:0][IN_W-1:0] i_terms,
    output logic signed [OUT_W-1:0]           o_sum     // STAGES clocks after i_terms
);

  // Terms left after stage s
  function automatic int width_after(input int s);
    int n;
    n = N;
    for (int k = 0; k <= s; k++) n = (n + GROUP - 1) / GROUP;
    return n;
  endfunction

  localparam int MAX_W = width_after(0);

  if (width_after(STAGES - 1) != 1) begin : g_size_check
    $error("adder tree: N too large for GROUP and STAGES");
  end

  logic signed [STAGES-1:0][MAX_W-1:0][OUT_W-1:0] partial_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < STAGES; s++) begin
      for (int g = 0; g < MAX_W; g++) begin
        logic signed [OUT_W-1:0] acc;
        acc = '0;
        for (int k = 0; k < GROUP; k++) begin
          int index;
          index = g * GROUP + k;
          if (s == 0) begin
            if (index < N) acc = acc + OUT_W'($signed(i_terms[index]));
          end else if (index < MAX_W) begin
            acc = acc + partial_r[s-1][index];
          end
        end
        partial_r[s][g] <= acc;
      end
    end
  end

  assign o_sum = partial_r[STAGES-1][0];

endmodule
