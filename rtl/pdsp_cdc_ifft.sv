// Inverse transform, bins in slot and lane order, time back in natural order.
module pdsp_cdc_ifft
  import pdsp_cdc_pkg::*;
#(
    parameter int PAR    = 64,
    parameter int POINTS = 1024
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  logic [$clog2(POINTS/PAR)-1:0] i_slot,
    input  cpx_t [               PAR-1:0] i_data,
    output logic                          o_valid,
    output logic [$clog2(POINTS/PAR)-1:0] o_slot,
    output cpx_t [               PAR-1:0] o_data
);

  localparam int SLOTS = POINTS / PAR;
  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int LANE_STAGES = $clog2(PAR);
  localparam int TIME_STAGES = SLOT_BITS;

  // LANE STAGES
  logic lane_valid;
  logic [SLOT_BITS-1:0] lane_slot;
  cpx_t [PAR-1:0] lane_data;

  pdsp_cdc_spatial #(
      .PAR      (PAR),
      .SLOT_BITS(SLOT_BITS),
      .STAGE0   (0),
      .INVERSE  (1'b1)
  ) u_spatial (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_slot (i_slot),
      .i_data (i_data),
      .o_valid(lane_valid),
      .o_slot (lane_slot),
      .o_data (lane_data)
  );

  // TWIDDLES BETWEEN LANES AND TIME
  logic [TIME_STAGES:0] valid;
  logic [TIME_STAGES:0][SLOT_BITS-1:0] slot;
  cpx_t [TIME_STAGES:0][PAR-1:0] data;
  logic [1:0] mid_valid_r;
  logic [1:0][SLOT_BITS-1:0] mid_slot_r;

  cpx_t [PAR-1:0] mid_r;

  for (genvar p = 0; p < PAR; p++) begin : g_mid
    twiddle_t [SLOTS-1:0] table_w;

    for (genvar t = 0; t < SLOTS; t++) begin : g_table
      localparam twiddle_t W = twiddle(p * bitrev(t, SLOT_BITS), POINTS, 1'b1);
      assign table_w[t] = W;
    end

    pdsp_cdc_cmul u_cmul (
        .i_clk    (i_clk),
        .i_a      (lane_data[p]),
        .i_b_re   (table_w[lane_slot].re),
        .i_b_im   (table_w[lane_slot].im),
        .o_product(mid_r[p])
    );

    assign data[0][p] = mid_r[p];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mid_valid_r <= '0;
    else mid_valid_r <= {mid_valid_r[0], lane_valid};
    mid_slot_r <= {mid_slot_r[0], lane_slot};
  end

  assign valid[0] = mid_valid_r[1];
  assign slot[0]  = mid_slot_r[1];

  // TIME STAGES
  for (genvar s = 0; s < TIME_STAGES; s++) begin : g_time
    pdsp_cdc_sdf #(
        .PAR      (PAR),
        .DELAY    (1 << s),
        .SLOT_BITS(SLOT_BITS),
        .DIT      (1'b1),
        .INVERSE  (1'b1),
        .SHIFT    (((LANE_STAGES + s) % 2) == 1)
    ) u_sdf (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid[s]),
        .i_slot (slot[s]),
        .i_data (data[s]),
        .o_valid(valid[s+1]),
        .o_slot (slot[s+1]),
        .o_data (data[s+1])
    );
  end

  assign o_valid = valid[TIME_STAGES];
  assign o_slot  = slot[TIME_STAGES];
  assign o_data  = data[TIME_STAGES];

  // ASSERTIONS
  initial assert (SLOTS >= 4 && PAR * SLOTS == POINTS);

endmodule
