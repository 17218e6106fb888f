// Fully parallel radix-2 transform across the lanes of one clock.
module pdsp_cdc_spatial
  import pdsp_cdc_pkg::*;
#(
    parameter int PAR       = 64,
    parameter int SLOT_BITS = 4,
    parameter int STAGE0    = 0,    // index of the first stage within the whole transform
    parameter bit INVERSE   = 1'b0
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  logic [SLOT_BITS-1:0] i_slot,
    input  cpx_t [      PAR-1:0] i_data,
    output logic                 o_valid,
    output logic [SLOT_BITS-1:0] o_slot,
    output cpx_t [      PAR-1:0] o_data
);

  localparam int STAGES = $clog2(PAR);
  localparam int DEPTH = 3 * STAGES;

  // NETWORK
  cpx_t [STAGES:0][PAR-1:0] stage_data;

  assign stage_data[0] = i_data;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    pdsp_cdc_spatial_stage #(
        .PAR    (PAR),
        .STAGE  (s),
        .SHIFT  (((STAGE0 + s) % 2) == 1),
        .INVERSE(INVERSE)
    ) u_stage (
        .i_clk (i_clk),
        .i_data(stage_data[s]),
        .o_data(stage_data[s+1])
    );
  end

  // Decimation in frequency leaves the bins in bit-reversed lane order.
  for (genvar k = 0; k < PAR; k++) begin : g_order
    assign o_data[k] = stage_data[STAGES][bitrev(k, STAGES)];
  end

  // SIDE CHANNEL
  logic [DEPTH-1:0] valid_r;
  logic [DEPTH-1:0][SLOT_BITS-1:0] slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[DEPTH-2:0], i_valid};
    slot_r <= {slot_r[DEPTH-2:0], i_slot};
  end

  assign o_valid = valid_r[DEPTH-1];
  assign o_slot  = slot_r[DEPTH-1];

  // ASSERTIONS
  initial assert (PAR >= 2 && (PAR & (PAR - 1)) == 0);

endmodule
