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

  coef_t store_r[2*SLOTS];

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WRITERS; w++) begin
      if (i_wr_valid[w] && i_wr_lane[w] == i_lane) begin
        store_r[{i_wr_bank, i_wr_word[w]}] <= i_wr_data[w];
      end
    end
    o_rd_data <= store_r[{i_rd_bank, i_rd_word}];
  end

endmodule
