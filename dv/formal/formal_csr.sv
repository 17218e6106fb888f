// Register file with any APB traffic, status and datapath reset handshake.
module formal_csr
  import pdsp_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_psel,
    input logic               i_penable,
    input logic               i_pwrite,
    input logic [PADDR_W-1:0] i_paddr,
    input logic [PDATA_W-1:0] i_pwdata,
    input logic [        3:0] i_pstrb,
    input logic [        2:0] i_pprot,
    input status_t            i_status,
    input mon_status_t        i_mon,
    input logic               i_egress_rst_done,
    input logic               i_trunc_taken
);

  logic [PDATA_W-1:0] o_prdata;
  logic o_pready;
  logic o_pslverr;
  logic o_irq;
  cfg_t o_cfg;
  logic o_cap_arm;
  logic o_cap_read;
  logic [12:0] o_cap_addr;
  logic o_dp_rst_req;
  logic o_unit_rst_n;
  logic o_trunc_pending;

  pdsp_csr #(
      .LANES(LANES)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_psel           (i_psel),
      .i_penable        (i_penable),
      .i_pwrite         (i_pwrite),
      .i_paddr          (i_paddr),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .i_pprot          (i_pprot),
      .o_prdata         (o_prdata),
      .o_pready         (o_pready),
      .o_pslverr        (o_pslverr),
      .o_irq            (o_irq),
      .o_cfg            (o_cfg),
      .i_status         (i_status),
      .i_mon            (i_mon),
      .o_cap_arm        (o_cap_arm),
      .o_cap_read       (o_cap_read),
      .o_cap_addr       (o_cap_addr),
      .o_dp_rst_req     (o_dp_rst_req),
      .o_unit_rst_n     (o_unit_rst_n),
      .i_egress_rst_done(i_egress_rst_done),
      .o_trunc_pending  (o_trunc_pending),
      .i_trunc_taken    (i_trunc_taken)
  );

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

endmodule
