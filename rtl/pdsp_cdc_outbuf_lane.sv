// Both store banks of one output lane and its read register.
module pdsp_cdc_outbuf_lane
  import pdsp_pkg::*;
#(
    parameter int BEATS  = 4,
    parameter int BEAT_W = 3
) (
    input  logic                 i_clk,
    input  logic                 i_write_sel,
    input  logic    [ BEATS-1:0] i_write,      // beat position written in this clock
    input  sample_t [ BEATS-1:0] i_data,
    input  logic                 i_read_sel,
    input  logic    [BEAT_W-1:0] i_beat,
    output sample_t              o_data
);

  sample_t [1:0][BEATS-1:0] store_r;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar b = 0; b < BEATS; b++) begin : g_beat
      always_ff @(posedge i_clk) begin
        if (i_write[b] && i_write_sel == bank) store_r[bank][b] <= i_data[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_data <= store_r[i_read_sel][i_beat];
  end

endmodule
