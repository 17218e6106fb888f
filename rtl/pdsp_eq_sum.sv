// Pipelined adder tree that adds groups of four per register stage.
module pdsp_eq_sum #(
    parameter int TERMS  = 60,
    parameter int IN_W   = 26,
    parameter int OUT_W  = 32,
    parameter int STAGES = 3
) (
    input  logic                    i_clk,
    input  logic        [ IN_W-1:0] i_terms[TERMS],
    output logic signed [OUT_W-1:0] o_sum
);

  function automatic int count_at(input int stage);
    int count;
    count = TERMS;
    for (int s = 0; s < stage; s++) count = (count + 3) / 4;
    return count;
  endfunction

  // TREE
  // Entries past the count of a level are tied to zero and never read.
  logic signed [OUT_W-1:0] level[STAGES+1][TERMS];

  for (genvar i = 0; i < TERMS; i++) begin : g_in
    assign level[0][i] = OUT_W'($signed(i_terms[i]));
  end

  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    localparam int COUNT = count_at(s);
    localparam int PREV = count_at(s - 1);

    for (genvar i = 0; i < TERMS; i++) begin : g_group
      if (i < COUNT) begin : g_add
        localparam int GROUP = (PREV - 4 * i < 4) ? PREV - 4 * i : 4;
        logic signed [OUT_W-1:0] total;

        always_comb begin
          total = '0;
          for (int k = 0; k < GROUP; k++) total = total + level[s-1][4*i+k];
        end

        always_ff @(posedge i_clk) level[s][i] <= total;
      end else begin : g_zero
        assign level[s][i] = '0;
      end
    end
  end

  assign o_sum = level[STAGES][0];

  // ASSERTIONS
  if (count_at(STAGES) != 1) begin : g_bad_stages
    $error("pdsp_eq_sum: %0d terms need more than %0d stages", TERMS, STAGES);
  end

endmodule
