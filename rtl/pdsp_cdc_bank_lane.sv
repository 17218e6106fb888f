// Both coefficient banks of one transform lane.
module pdsp_cdc_bank_lane
  import pdsp_cdc_pkg::*;
#(
    parameter int PAR     = 64,
    parameter int SLOTS   = 16,
    parameter int WRITERS = 8
) (
    input  logic                                         i_clk,
    input  logic  [  $clog2(PAR)-1:0]                    i_lane,      // own lane number, a constant
    input  logic  [      WRITERS-1:0]                    i_wr_valid,
    input  logic                                         i_wr_bank,
    input  logic  [      WRITERS-1:0][$clog2(SLOTS)-1:0] i_wr_word,
    input  logic  [      WRITERS-1:0][  $clog2(PAR)-1:0] i_wr_lane,
    input  coef_t [      WRITERS-1:0]                    i_wr_data,
    input  logic                                         i_rd_bank,
    input  logic  [$clog2(SLOTS)-1:0]                    i_rd_word,
    output coef_t                                        o_rd_data
);

  localparam int ENTRIES = 2 * SLOTS;

  // One decoder per entry keeps the store as plain registers. A variable write address on
  // an unpacked array made a memory with a write port per writer.
  coef_t [ENTRIES-1:0] store_r;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    always_ff @(posedge i_clk) begin
      for (int w = 0; w < WRITERS; w++) begin
        if (i_wr_valid[w] && i_wr_lane[w] == i_lane && {i_wr_bank, i_wr_word[w]} == e) begin
          store_r[e] <= i_wr_data[w];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_rd_data <= store_r[{i_rd_bank, i_rd_word}];
  end

endmodule
