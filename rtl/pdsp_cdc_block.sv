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
  // Packed, with element 0 the oldest sample, so that the window and the feed stay plain
  // registers. As unpacked arrays they became memories with a write port per element.
  sample_t [POINTS-S-1:0] window_r;
  sample_t [  POINTS-1:0] window_nxt;

  assign window_nxt = {i_x, window_r};

  always_ff @(posedge i_clk) begin
    if (i_shift) window_r <= window_nxt[POINTS-1:S];
  end

  // FEED
  sample_t [POINTS-1:0] feed_r;

  always_ff @(posedge i_clk) begin
    if (i_load) feed_r <= window_nxt;
    else if (i_feed) feed_r[POINTS-PAR-1:0] <= feed_r[POINTS-1:PAR];
  end

  for (genvar p = 0; p < PAR; p++) begin : g_out
    assign o_data[p].re = FFT_W'(feed_r[p].re) <<< FRAC_W;
    assign o_data[p].im = FFT_W'(feed_r[p].im) <<< FRAC_W;
  end

  // ASSERTIONS
  assert property (@(posedge i_clk) !i_load || i_shift);

endmodule
