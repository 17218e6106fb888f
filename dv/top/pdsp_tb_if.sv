// Pin bundle between the top-level testbench classes and pdsp_top.
`timescale 1ps / 1ps
interface pdsp_tb_if #(
    parameter int LANES = 16
) (
    input logic clk
);
  import pdsp_pkg::*;

  logic rst_n;

  // converters
  logic [2*LANES-1:0][ADC_W-1:0] adc_xi;
  logic [2*LANES-1:0][ADC_W-1:0] adc_xq;
  logic [2*LANES-1:0][ADC_W-1:0] adc_yi;
  logic [2*LANES-1:0][ADC_W-1:0] adc_yq;

  // APB4
  logic psel;
  logic penable;
  logic pwrite;
  logic [PADDR_W-1:0] paddr;
  logic [PDATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [PDATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // AXI4-Stream
  logic tvalid;
  logic tready;
  logic [2*LANES*SLOT_W-1:0] tdata;
  logic [2*LANES*SLOT_W/8-1:0] tkeep;
  logic tlast;
  logic [1:0] tuser;
endinterface
