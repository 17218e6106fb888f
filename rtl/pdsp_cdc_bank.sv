// Two coefficient banks in flip-flops, written by the generator, read a slot per clock.
module pdsp_cdc_bank
  import pdsp_cdc_pkg::*;
#(
    parameter int PAR     = 64,
    parameter int SLOTS   = 16,
    parameter int WRITERS = 8
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic  [      WRITERS-1:0]                    i_wr_valid,
    input  logic                                         i_wr_bank,
    input  logic  [      WRITERS-1:0][$clog2(SLOTS)-1:0] i_wr_word,
    input  logic  [      WRITERS-1:0][  $clog2(PAR)-1:0] i_wr_lane,
    input  coef_t [      WRITERS-1:0]                    i_wr_data,
    input  logic                                         i_rd_bank,
    input  logic  [$clog2(SLOTS)-1:0]                    i_rd_word,
    output coef_t [          PAR-1:0]                    o_rd_data
);

  for (genvar l = 0; l < PAR; l++) begin : g_lane
    pdsp_cdc_bank_lane #(
        .PAR    (PAR),
        .SLOTS  (SLOTS),
        .WRITERS(WRITERS)
    ) u_lane (
        .i_clk     (i_clk),
        .i_lane    (($clog2(PAR))'(l)),
        .i_wr_valid(i_wr_valid),
        .i_wr_bank (i_wr_bank),
        .i_wr_word (i_wr_word),
        .i_wr_lane (i_wr_lane),
        .i_wr_data (i_wr_data),
        .i_rd_bank (i_rd_bank),
        .i_rd_word (i_rd_word),
        .o_rd_data (o_rd_data[l])
    );
  end

  // ASSERTIONS
  // Two writers never meet on one entry, because each bin is generated once per fill.
  for (genvar a = 0; a < WRITERS; a++) begin : g_check
    for (genvar b = a + 1; b < WRITERS; b++) begin : g_pair
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(i_wr_valid[a] && i_wr_valid[b]) ||
          (i_wr_word[a] != i_wr_word[b] || i_wr_lane[a] != i_wr_lane[b]));
    end
  end

endmodule
