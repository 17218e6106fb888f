// One transform lane of the feed, loaded from the window and shifted one slot per feed.
module pdsp_cdc_block_feed
  import pdsp_pkg::*;
#(
    parameter int SLOTS = 4
) (
    input  logic                i_clk,
    input  logic                i_load,
    input  logic                i_feed,
    input  sample_t [SLOTS-1:0] i_load_data,  // slot 0 leaves first
    output sample_t             o_data
);

  sample_t [SLOTS-1:0] feed_r;

  if (SLOTS == 1) begin : g_single
    always_ff @(posedge i_clk) begin
      if (i_load) feed_r <= i_load_data;
    end
  end else begin : g_chain
    always_ff @(posedge i_clk) begin
      if (i_load) feed_r <= i_load_data;
      else if (i_feed) feed_r[SLOTS-2:0] <= feed_r[SLOTS-1:1];
    end
  end

  assign o_data = feed_r[0];

endmodule
