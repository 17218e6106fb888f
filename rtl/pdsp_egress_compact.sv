// Moves the marked lanes of a beat to the low lanes, keeping their order.
module pdsp_egress_compact #(
    parameter  int LANES   = 80,
    parameter  int WIDTH   = 22,
    localparam int COUNT_W = $clog2(LANES + 1)
) (
    input  logic [  LANES-1:0]            i_mask,
    input  logic [  LANES-1:0][WIDTH-1:0] i_data,
    output logic [  LANES-1:0][WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0]            o_count
);

  localparam int SHIFT_W = (LANES > 1) ? $clog2(LANES) : 1;

  // SHIFT AMOUNTS
  // Each marked lane moves down by the number of unmarked lanes below it, counted by a
  // parallel prefix so that the count takes SHIFT_W adder levels rather than LANES.
  logic [SHIFT_W:0][LANES-1:0][SHIFT_W-1:0] below;
  logic [LANES-1:0][SHIFT_W-1:0] shift;

  for (genvar i = 0; i < LANES; i++) begin : g_below
    if (i == 0) begin : g_first
      assign below[0][i] = '0;
    end else begin : g_next
      assign below[0][i] = SHIFT_W'(!i_mask[i-1]);
    end
    for (genvar k = 0; k < SHIFT_W; k++) begin : g_prefix
      if (i >= (1 << k)) begin : g_add
        assign below[k+1][i] = below[k][i] + below[k][i-(1<<k)];
      end else begin : g_keep
        assign below[k+1][i] = below[k][i];
      end
    end
    assign shift[i] = below[SHIFT_W][i];
  end

  assign o_count = COUNT_W'(LANES) - COUNT_W'(shift[LANES-1]) - COUNT_W'(!i_mask[LANES-1]);

  // SHIFT NETWORK
  // Lanes move by one bit of their amount per level, least significant bit first. Marked
  // lanes keep their order and distinct targets, so no two meet at any level.
  logic [SHIFT_W:0][LANES-1:0][WIDTH-1:0] level_data;
  logic [SHIFT_W-1:0][LANES-1:0][SHIFT_W-1:0] level_shift;
  logic [SHIFT_W:0][LANES-1:0] level_valid;

  assign level_data[0]  = i_data;
  assign level_shift[0] = shift;
  assign level_valid[0] = i_mask;

  for (genvar b = 0; b < SHIFT_W; b++) begin : g_level
    for (genvar p = 0; p < LANES; p++) begin : g_lane
      logic from_above;
      if (p + (1 << b) < LANES) begin : g_above
        assign from_above = level_valid[b][p+(1<<b)] && level_shift[b][p+(1<<b)][b];
      end else begin : g_none
        assign from_above = 1'b0;
      end

      assign level_data[b+1][p]  = from_above ? level_data[b][(p+(1<<b))%LANES] : level_data[b][p];
      assign level_valid[b+1][p] = from_above || (level_valid[b][p] && !level_shift[b][p][b]);

      if (b + 1 < SHIFT_W) begin : g_shift
        assign level_shift[b+1][p] = from_above ? level_shift[b][(p+(1<<b))%LANES] :
            level_shift[b][p];
      end
    end
  end

  // Lanes at or above the count are zero.
  always_comb begin
    for (int k = 0; k < LANES; k++)
    o_data[k] = level_valid[SHIFT_W][k] ? level_data[SHIFT_W][k] : '0;
  end

endmodule
