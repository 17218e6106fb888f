// Simple dual-port RAM, one write port and one read port on one clock.
module pdsp_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_DEPTH = 64;

  // The layout flow defines PDSP_RAM_MACROS, and simulation keeps the behavioural array.
`ifdef PDSP_RAM_MACROS
  localparam bit USE_MACRO = WIDTH * DEPTH > 4096;  // the flow limit on inferred arrays
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // Arrays above 4,096 bits are tiled from the PDK's 64x64 register-file macro.
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLUMNS*MACRO_WIDTH-1:0] row_data;
    logic [COLUMNS*MACRO_WIDTH-1:0] wr_data_padded;
    logic [ROW_W-1:0] rd_row_r;

    assign wr_data_padded = (COLUMNS * MACRO_WIDTH)'(i_wr_data);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic wr_hit;
      logic rd_hit;

      assign wr_hit = i_wr_en && (ROWS == 1 || 32'(i_wr_addr >> 6) == row);
      assign rd_hit = i_rd_en && (ROWS == 1 || 32'(i_rd_addr >> 6) == row);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_64x64 u_macro (
            .wclk     (i_clk),
            .wen_in   (wr_hit),
            .waddr_in (6'(i_wr_addr)),
            .wdata_in (wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (i_clk),
            .ren_in   (rd_hit),
            .raddr_in (6'(i_rd_addr)),
            .rdata_out(row_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) rd_row_r <= ROW_W'(i_rd_addr >> 6);
    end

    // The macro output is not promised between reads, so the last read word is held here.
    logic rd_pending_r;
    logic [WIDTH-1:0] rd_hold_r;
    logic [WIDTH-1:0] macro_data;

    assign macro_data = WIDTH'(row_data[rd_row_r]);

    always_ff @(posedge i_clk) begin
      rd_pending_r <= i_rd_en;
      if (rd_pending_r) rd_hold_r <= macro_data;
    end

    assign o_rd_data = rd_pending_r ? macro_data : rd_hold_r;
  end else begin : g_flops
    // A read of the address written in the same clock returns the old data. The read
    // register holds its value until the next read.
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) mem[i_wr_addr] <= i_wr_data;
      if (i_rd_en) rd_data_r <= mem[i_rd_addr];
    end

    assign o_rd_data = rd_data_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> int'(i_wr_addr) < DEPTH);
  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> int'(i_rd_addr) < DEPTH);
`endif

endmodule
