// Forward transform, time in natural order, bins in slot and lane order.
module pdsp_cdc_fft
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
  localparam int TIME_STAGES = SLOT_BITS;

  // TIME STAGES
  logic [TIME_STAGES:0] valid;
  logic [TIME_STAGES:0][SLOT_BITS-1:0] slot;
  cpx_t [TIME_STAGES:0][PAR-1:0] data;

  assign valid[0] = i_valid;
  assign slot[0]  = i_slot;
  assign data[0]  = i_data;

  for (genvar s = 0; s < TIME_STAGES; s++) begin : g_time
    pdsp_cdc_sdf #(
        .PAR      (PAR),
        .DELAY    (SLOTS >> (s + 1)),
        .SLOT_BITS(SLOT_BITS),
        .DIT      (1'b0),
        .INVERSE  (1'b0),
        .SHIFT    ((s % 2) == 1)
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

  // TWIDDLES BETWEEN TIME AND LANES
  logic [1:0] mid_valid_r;
  logic [1:0][SLOT_BITS-1:0] mid_slot_r;
  cpx_t [PAR-1:0] mid_data;

  cpx_t [PAR-1:0] mid_r;

  for (genvar p = 0; p < PAR; p++) begin : g_mid
    twiddle_t [SLOTS-1:0] table_w;

    for (genvar t = 0; t < SLOTS; t++) begin : g_table
      localparam twiddle_t W = twiddle(p * bitrev(t, SLOT_BITS), POINTS, 1'b0);
      assign table_w[t] = W;
    end

    pdsp_cdc_cmul u_cmul (
        .i_clk    (i_clk),
        .i_a      (data[TIME_STAGES][p]),
        .i_b_re   (table_w[slot[TIME_STAGES]].re),
        .i_b_im   (table_w[slot[TIME_STAGES]].im),
        .o_product(mid_r[p])
    );

    assign mid_data[p] = mid_r[p];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mid_valid_r <= '0;
    else mid_valid_r <= {mid_valid_r[0], valid[TIME_STAGES]};
    mid_slot_r <= {mid_slot_r[0], slot[TIME_STAGES]};
  end

  // LANE STAGES
  pdsp_cdc_spatial #(
      .PAR      (PAR),
      .SLOT_BITS(SLOT_BITS),
      .STAGE0   (TIME_STAGES),
      .INVERSE  (1'b0)
  ) u_spatial (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mid_valid_r[1]),
      .i_slot (mid_slot_r[1]),
      .i_data (mid_data),
      .o_valid(o_valid),
      .o_slot (o_slot),
      .o_data (o_data)
  );

  // ASSERTIONS
  initial assert (SLOTS >= 4 && PAR * SLOTS == POINTS);

endmodule
