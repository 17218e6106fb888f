// Overlap-save window of one polarization and the feed into the forward transform.
module pdsp_cdc_block
  import pdsp_pkg::*;
  import pdsp_cdc_pkg::*;
#(
    parameter int LANES  = 16,
    parameter int POINTS = 1024,
    parameter int PAR    = 64
) (
    input  logic                  i_clk,
    input  logic                  i_shift,  // input beat
    input  logic                  i_load,   // input beat that completes a block
    input  logic                  i_feed,   // advance the feed by one slot
    input  sample_t [2*LANES-1:0] i_x,
    output cpx_t    [    PAR-1:0] o_data
);

  localparam int S = 2 * LANES;

  // WINDOW
  // Position 0 holds the oldest sample.
  sample_t window_r  [POINTS];
  sample_t window_nxt[POINTS];

  always_comb begin
    for (int n = 0; n < POINTS - S; n++) window_nxt[n] = window_r[n+S];
    for (int l = 0; l < S; l++) window_nxt[POINTS-S+l] = i_x[l];
  end

  always_ff @(posedge i_clk) begin
    if (i_shift) window_r <= window_nxt;
  end

  // FEED
  sample_t feed_r[POINTS];

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      feed_r <= window_nxt;
    end else if (i_feed) begin
      for (int n = 0; n < POINTS - PAR; n++) feed_r[n] <= feed_r[n+PAR];
    end
  end

  for (genvar p = 0; p < PAR; p++) begin : g_out
    assign o_data[p].re = FFT_W'(feed_r[p].re) <<< FRAC_W;
    assign o_data[p].im = FFT_W'(feed_r[p].im) <<< FRAC_W;
  end

  // ASSERTIONS
  assert property (@(posedge i_clk) !i_load || i_shift);

endmodule
