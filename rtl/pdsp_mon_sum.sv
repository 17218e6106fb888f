// Pipelined sum of N signed terms, registered after every second adder level.
module pdsp_mon_sum #(
    parameter int N = 8,
    parameter int IN_W = 16,
    parameter int OUT_W = IN_W + $clog2(N)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_valid,
    input  logic        [    N-1:0][IN_W-1:0] i_terms,
    output logic                              o_valid,
    output logic signed [OUT_W-1:0]           o_sum
);

  localparam int LEVELS = (N > 1) ? $clog2(N) : 0;

  function automatic int count_at(input int level);
    return (N + (1 << level) - 1) >> level;
  endfunction

  // ADDER LEVELS
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int COUNT = count_at(level);
    logic signed [COUNT-1:0][OUT_W-1:0] node;
    logic valid;

    if (level == 0) begin : g_input
      for (genvar i = 0; i < N; i++) begin : g_term
        assign node[i] = OUT_W'($signed(i_terms[i]));
      end
      assign valid = i_valid;
    end else begin : g_add
      localparam int PREVIOUS = count_at(level - 1);
      logic signed [COUNT-1:0][OUT_W-1:0] sum;

      for (genvar i = 0; i < COUNT; i++) begin : g_node
        if (2 * i + 1 < PREVIOUS) begin : g_pair
          assign sum[i] = g_level[level-1].node[2*i] + g_level[level-1].node[2*i+1];
        end else begin : g_single
          assign sum[i] = g_level[level-1].node[2*i];
        end
      end

      if (level % 2 == 0) begin : g_register
        always_ff @(posedge i_clk) begin
          node <= sum;
          if (!i_rst_n) valid <= 1'b0;
          else valid <= g_level[level-1].valid;
        end
      end else begin : g_wire
        assign node  = sum;
        assign valid = g_level[level-1].valid;
      end
    end
  end

  // OUTPUT
  // An odd level count leaves the last level combinational, so it is registered here.
  if (LEVELS % 2 == 1) begin : g_output_register
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) o_valid <= 1'b0;
      else o_valid <= g_level[LEVELS].valid;
      o_sum <= g_level[LEVELS].node[0];
    end
  end else begin : g_output_wire
    assign o_valid = g_level[LEVELS].valid;
    assign o_sum   = g_level[LEVELS].node[0];
  end

endmodule
