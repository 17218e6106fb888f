// One stage of the lane network, butterflies across the lanes and their twiddles.
module pdsp_cdc_spatial_stage
  import pdsp_cdc_pkg::*;
#(
    parameter int PAR     = 64,
    parameter int STAGE   = 0,     // position within the lane network
    parameter bit SHIFT   = 1'b0,
    parameter bit INVERSE = 1'b0
) (
    input  logic           i_clk,
    input  cpx_t [PAR-1:0] i_data,
    output cpx_t [PAR-1:0] o_data
);

  localparam int HALF = PAR >> (STAGE + 1);

  // Every lane is a butterfly register and a two-clock twiddle multiply.
  for (genvar i = 0; i < PAR; i++) begin : g_lane
    localparam bit LOWER = (i % (2 * HALF)) >= HALF;
    localparam twiddle_t W = LOWER ? twiddle(i % HALF, 2 * HALF, INVERSE) : twiddle(0, 1, INVERSE);
    localparam int FIRST = LOWER ? i - HALF : i;
    localparam int SECOND = LOWER ? i : i + HALF;

    pdsp_cdc_spatial_lane #(
        .LOWER(LOWER),
        .SHIFT(SHIFT),
        .W_RE (int'(W.re)),
        .W_IM (int'(W.im))
    ) u_lane (
        .i_clk (i_clk),
        .i_a   (i_data[FIRST]),
        .i_b   (i_data[SECOND]),
        .o_data(o_data[i])
    );
  end

  // ASSERTIONS
  initial assert (HALF >= 1);

endmodule
