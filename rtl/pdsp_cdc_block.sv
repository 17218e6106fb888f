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
  localparam int KEEP = POINTS - S;
  localparam int SLOTS = POINTS / PAR;

  // WINDOW
  // Window position j, with 0 the oldest sample, sits in the chain of input lane j % S.
  sample_t [POINTS-1:0] window_nxt;

  for (genvar l = 0; l < S; l++) begin : g_window
    localparam int DEPTH = (l < KEEP) ? (KEEP - l + S - 1) / S : 0;
    localparam int SOURCE = l + DEPTH * S - KEEP;  // input lane entering the chain

    if (DEPTH > 0) begin : g_lane
      sample_t [DEPTH-1:0] chain;

      pdsp_cdc_block_window #(
          .DEPTH(DEPTH)
      ) u_window (
          .i_clk  (i_clk),
          .i_shift(i_shift),
          .i_x    (i_x[SOURCE]),
          .o_chain(chain)
      );

      for (genvar d = 0; d < DEPTH; d++) begin : g_position
        assign window_nxt[l+d*S] = chain[d];
      end
    end
  end

  assign window_nxt[POINTS-1:KEEP] = i_x;

  // FEED
  for (genvar p = 0; p < PAR; p++) begin : g_feed
    sample_t [SLOTS-1:0] load;
    sample_t data;

    for (genvar k = 0; k < SLOTS; k++) begin : g_slot
      assign load[k] = window_nxt[p+k*PAR];
    end

    pdsp_cdc_block_feed #(
        .SLOTS(SLOTS)
    ) u_feed (
        .i_clk      (i_clk),
        .i_load     (i_load),
        .i_feed     (i_feed),
        .i_load_data(load),
        .o_data     (data)
    );

    assign o_data[p].re = FFT_W'(data.re) <<< FRAC_W;
    assign o_data[p].im = FFT_W'(data.im) <<< FRAC_W;
  end

  // ASSERTIONS
  assert property (@(posedge i_clk) !i_load || i_shift);

endmodule
