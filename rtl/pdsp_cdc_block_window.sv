// One input lane of the overlap-save window, oldest sample first.
module pdsp_cdc_block_window
  import pdsp_pkg::*;
#(
    parameter int DEPTH = 6
) (
    input  logic                i_clk,
    input  logic                i_shift,
    input  sample_t             i_x,
    output sample_t [DEPTH-1:0] o_chain
);

  sample_t [DEPTH-1:0] chain_r;

  if (DEPTH == 1) begin : g_single
    always_ff @(posedge i_clk) begin
      if (i_shift) chain_r[0] <= i_x;
    end
  end else begin : g_chain
    always_ff @(posedge i_clk) begin
      if (i_shift) chain_r <= {i_x, chain_r[DEPTH-1:1]};
    end
  end

  assign o_chain = chain_r;

endmodule
