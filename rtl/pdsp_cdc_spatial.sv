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
  // Every stage is a butterfly register and a two-clock twiddle multiply. Lanes whose twiddle
  // is 1 or -j (+j inverse) take the exact product in the first of the two clocks instead.
  cpx_t [STAGES-1:0][PAR-1:0] bf_r;
  cpx_t [STAGES-1:0][PAR-1:0] stage_r;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int HALF = PAR >> (s + 1);
    localparam bit SHIFT = ((STAGE0 + s) % 2) == 1;
    cpx_t [PAR-1:0] stage_in;

    if (s == 0) begin : g_first
      assign stage_in = i_data;
    end else begin : g_next
      assign stage_in = stage_r[s-1];
    end

    for (genvar i = 0; i < PAR; i++) begin : g_lane
      localparam bit LOWER = (i % (2 * HALF)) >= HALF;
      localparam twiddle_t W = LOWER ? twiddle(
          i % HALF, 2 * HALF, INVERSE
      ) : twiddle(
          0, 1, INVERSE
      );
      localparam bit ONE = W.re == TW_W'(1 << TW_SHIFT) && W.im == '0;
      localparam bit MINUS_J = W.re == '0 && W.im == -TW_W'(1 << TW_SHIFT);
      localparam bit PLUS_J = W.re == '0 && W.im == TW_W'(1 << TW_SHIFT);

      always_ff @(posedge i_clk) begin
        if (LOWER) bf_r[s][i] <= butterfly(stage_in[i-HALF], stage_in[i], 1'b1, SHIFT);
        else bf_r[s][i] <= butterfly(stage_in[i], stage_in[i+HALF], 1'b0, SHIFT);
      end

      if (ONE || MINUS_J || PLUS_J) begin : g_trivial
        cpx_t rotated_r;

        always_ff @(posedge i_clk) begin
          rotated_r <= ONE ? bf_r[s][i] : quarter_turn(bf_r[s][i], PLUS_J);
          stage_r[s][i] <= rotated_r;
        end
      end else begin : g_multiply
        product_t product_r;

        always_ff @(posedge i_clk) begin
          product_r <= multiply(bf_r[s][i], W.re, W.im);
          stage_r[s][i] <= accumulate(product_r, TW_SHIFT);
        end
      end
    end
  end

  // Decimation in frequency leaves the bins in bit-reversed lane order.
  for (genvar k = 0; k < PAR; k++) begin : g_order
    assign o_data[k] = stage_r[STAGES-1][bitrev(k, STAGES)];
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
