// RAM wrappers with PDK macros against a reference array, random traffic.
module tb_ram;

  localparam int WIDTH = 100;
  localparam int DEPTH = 200;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic wr_en, rd_en, en, wr;
  logic [ADDR_W-1:0] wr_addr, rd_addr, addr;
  logic [WIDTH-1:0] wr_data, data_1p;
  logic [WIDTH-1:0] rd_data_1r1w, rd_data_1p;
  logic [WIDTH-1:0] ref_1r1w[DEPTH], ref_1p[DEPTH];
  logic [WIDTH-1:0] expect_1r1w, expect_1p;
  bit read_1r1w = 1'b0;
  bit read_1p = 1'b0;
  int failures = 0;

  pdsp_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_1r1w (
      .i_clk    (clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data_1r1w)
  );

  pdsp_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_1p (
      .i_clk    (clk),
      .i_en     (en),
      .i_wr     (wr),
      .i_addr   (addr),
      .i_wr_data(data_1p),
      .o_rd_data(rd_data_1p)
  );

  function automatic logic [WIDTH-1:0] random_word();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  initial begin
    // Fill both so that every read returns known data
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      wr_en = 1'b1;
      rd_en = 1'b0;
      wr_addr = ADDR_W'(a);
      wr_data = random_word();
      ref_1r1w[a] = wr_data;
      en = 1'b1;
      wr = 1'b1;
      addr = ADDR_W'(a);
      data_1p = wr_data;
      ref_1p[a] = wr_data;
    end
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      // reads hold their data until the next read, so compare on every clock
      if (read_1r1w && rd_data_1r1w !== expect_1r1w) begin
        failures++;
        $error("1R1W read %h, expected %h", rd_data_1r1w, expect_1r1w);
      end
      if (read_1p && rd_data_1p !== expect_1p) begin
        failures++;
        $error("1P read %h, expected %h", rd_data_1p, expect_1p);
      end
      wr_en = 1'($urandom_range(1));
      rd_en = 1'($urandom_range(3) == 0);
      wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      rd_addr = ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = random_word();
      en = 1'($urandom_range(1));
      wr = 1'($urandom_range(1));
      addr = ADDR_W'($urandom_range(DEPTH - 1));
      data_1p = random_word();
      // the read returns the data from before a write in the same clock
      if (rd_en) begin
        expect_1r1w = ref_1r1w[rd_addr];
        read_1r1w   = 1'b1;
      end
      if (wr_en) ref_1r1w[wr_addr] = wr_data;
      if (en && !wr) begin
        expect_1p = ref_1p[addr];
        read_1p   = 1'b1;
      end
      if (en && wr) ref_1p[addr] = data_1p;
    end
    if (failures == 0) $display("TEST PASSED");
    else $fatal(1, "%0d mismatches", failures);
    $finish;
  end

endmodule
