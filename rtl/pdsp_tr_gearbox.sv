// Packs a variable number of interpolator outputs into full words.
module pdsp_tr_gearbox
  import pdsp_pkg::*;
#(
    parameter int LANES = 80
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic    [$clog2(2*LANES+1)-1:0]      i_count,
    input  sample_t [          2*LANES-1:0][1:0] i_data,   // [lane][polarization]
    output logic                                 o_valid,
    output sample_t [          2*LANES-1:0][1:0] o_data
);

  localparam int N = 2 * LANES;
  localparam int COUNT_W = $clog2(N + 1);
  localparam int OCC_W = $clog2(N);
  localparam int SLOTS = 2 * N - 1;

  typedef sample_t [1:0] pair_t;

  // ALIGN NEW OUTPUTS BEHIND THE HELD ONES
  logic [OCC_W-1:0] occupancy_r;
  pair_t [N-2:0] held_r;
  pair_t [SLOTS-1:0] merged;
  logic [COUNT_W:0] filled;
  logic emit;

  for (genvar b = 0; b <= OCC_W; b++) begin : g_shift
    pair_t [SLOTS-1:0] level;

    if (b == 0) begin : g_first
      always_comb begin
        for (int q = 0; q < SLOTS; q++) level[q] = (q < N) ? i_data[q] : i_data[0];
      end
    end else begin : g_next
      always_comb begin
        for (int q = 0; q < SLOTS; q++) begin
          if (occupancy_r[b-1] && q >= (1 << (b - 1))) level[q] = g_shift[b-1].level[q-(1<<(b-1))];
          else level[q] = g_shift[b-1].level[q];
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < SLOTS; q++) begin
      merged[q] = (q < N - 1 && OCC_W'(q) < occupancy_r) ? held_r[q] : g_shift[OCC_W].level[q];
    end
    filled = (COUNT_W + 1)'(occupancy_r) + (COUNT_W + 1)'(i_count);
    emit   = filled >= (COUNT_W + 1)'(N);
  end

  // EMIT OR HOLD
  logic valid_r;
  pair_t [N-1:0] word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupancy_r <= '0;
      valid_r <= 1'b0;
    end else if (emit) begin
      occupancy_r <= OCC_W'(filled - (COUNT_W + 1)'(N));
      valid_r <= 1'b1;
    end else begin
      occupancy_r <= OCC_W'(filled);
      valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      for (int q = 0; q < N; q++) word_r[q] <= merged[q];
      for (int q = 0; q < N - 1; q++) held_r[q] <= merged[q+N];
    end else begin
      for (int q = 0; q < N - 1; q++) held_r[q] <= merged[q];
    end
  end

  assign o_valid = valid_r;
  assign o_data  = word_r;

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count <= COUNT_W'(N));
`endif

endmodule
