// Single-port RAM, one read or write per clock.
module pdsp_ram_1p #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_wr,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

  localparam int MACRO_WIDTH = 32;
  localparam int MACRO_DEPTH = 256;

  // The layout flow defines PDSP_RAM_MACROS, and simulation keeps the behavioural array.
`ifdef PDSP_RAM_MACROS
  localparam bit USE_MACRO = WIDTH * DEPTH > 4096;  // the flow limit on inferred arrays
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // Arrays above 4,096 bits are tiled from the PDK's 256x32 single-port macro.
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLUMNS*MACRO_WIDTH-1:0] row_data;
    logic [COLUMNS*MACRO_WIDTH-1:0] wr_data_padded;
    logic [ROW_W-1:0] rd_row_r;

    assign wr_data_padded = (COLUMNS * MACRO_WIDTH)'(i_wr_data);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic hit;

      assign hit = i_en && (ROWS == 1 || 32'(i_addr >> 8) == row);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (hit),
            .we_in  (i_wr),
            .addr_in(8'(i_addr)),
            .wd_in  (wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_wr) rd_row_r <= ROW_W'(i_addr >> 8);
    end

    // The macro output is not promised between reads, so the last read word is held here.
    logic rd_pending_r;
    logic [WIDTH-1:0] rd_hold_r;
    logic [WIDTH-1:0] macro_data;

    assign macro_data = WIDTH'(row_data[rd_row_r]);

    always_ff @(posedge i_clk) begin
      rd_pending_r <= i_en && !i_wr;
      if (rd_pending_r) rd_hold_r <= macro_data;
    end

    assign o_rd_data = rd_pending_r ? macro_data : rd_hold_r;
  end else begin : g_flops
    // A write leaves the read data register as it was.
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_wr) mem[i_addr] <= i_wr_data;
        else rd_data_r <= mem[i_addr];
      end
    end

    assign o_rd_data = rd_data_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> int'(i_addr) < DEPTH);
`endif

endmodule
