// Every interpolated sample leaves pdsp_tr_gearbox once and in order, bound into the unit.
module pdsp_tr_gearbox_props
  import pdsp_pkg::*;
#(
    parameter int LANES = 80,
    parameter bit SWEEP = 1'b0,  // pick every lane in turn, for simulation
    localparam int N = 2 * LANES,
    localparam int COUNT_W = $clog2(N + 1),
    localparam int LANE_W = $clog2(N)
) (
    input logic i_clk,
    input logic i_rst_n,

    // choice of the tracked sample, free in the proof
    input logic              i_pick,
    input logic [LANE_W-1:0] i_lane,

    input logic    [COUNT_W-1:0]      i_count,
    input sample_t [      N-1:0][1:0] i_data,
    input logic                       o_valid,
    input sample_t [      N-1:0][1:0] o_data
);

  // SAMPLE POSITIONS
  logic [15:0] in_count_r;
  logic [15:0] out_count_r;
  logic tracking_r;
  logic [15:0] tracked_pos_r;
  sample_t [1:0] tracked_value_r;
  logic [15:0] offset;
  logic present;
  sample_t [1:0] presented;

  logic [LANE_W-1:0] lane;
  logic [LANE_W-1:0] sweep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || int'(sweep_r) == N - 1) sweep_r <= '0;
    else sweep_r <= sweep_r + 1'b1;
  end

  assign lane = SWEEP ? sweep_r : i_lane;
  assign offset = tracked_pos_r - out_count_r;
  assign present = tracking_r && o_valid && offset < 16'(N);

  always_comb begin
    presented = '0;
    for (int k = 0; k < N; k++) if (16'(k) == offset) presented = o_data[k];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_count_r <= '0;
      out_count_r <= '0;
      tracking_r <= 1'b0;
    end else begin
      in_count_r <= in_count_r + 16'(i_count);
      if (o_valid) out_count_r <= out_count_r + 16'(N);
      if (present) begin
        tracking_r <= 1'b0;
      end else if (!tracking_r && i_pick && COUNT_W'(lane) < i_count) begin
        tracking_r <= 1'b1;
        tracked_pos_r <= in_count_r + 16'(lane);
        tracked_value_r <= i_data[lane];
      end
    end
  end

  // PROPERTIES
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!present || presented == tracked_value_r);
      assert (!tracking_r || offset < 16'h8000);
    end
  end
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  p_sample_in_order :
  assert property (present |-> presented == tracked_value_r);
  p_sample_not_passed :
  assert property (tracking_r |-> offset < 16'h8000);
`endif

endmodule
