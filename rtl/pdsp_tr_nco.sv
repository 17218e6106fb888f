// Resampling NCO: outputs per word and per-lane base offset and fraction.
module pdsp_tr_nco #(
    parameter int LANES = 80,
    parameter int STEP_W = 34,
    parameter longint T_NOM = 64'd4325947388,
    parameter longint T_LIMIT = 64'd1297784,
    parameter int SEL_W = 2,
    parameter int MU_W = 10
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic        [           STEP_W-1:0]            i_step,
    input  logic                                           i_valid,
    output logic                                           o_fire,        // word processed
    output logic        [$clog2(2*LANES+1)-1:0]            o_count,
    output logic        [          2*LANES-1:0][SEL_W-1:0] o_sel,
    output logic        [          2*LANES-1:0][ MU_W-1:0] o_mu,
    output logic signed [                 23:0]            o_step_offset
);

  localparam int N = 2 * LANES;
  localparam int COUNT_W = $clog2(N + 1);
  localparam int FRAC = 32;
  localparam longint ONE = 64'd1 << FRAC;
  localparam longint T_MIN = T_NOM - T_LIMIT;
  localparam longint T_MAX = T_NOM + T_LIMIT;
  localparam int POS_W = FRAC + $clog2(N + 1) + 2;
  localparam int PHASE_W = FRAC + 1;
  localparam int K_LO = int'((longint'(N) * ONE) / T_MAX) - 1;
  localparam int K_HI = int'((longint'(N) * ONE + T_MIN - 1) / T_MIN) > N ? N :
      int'((longint'(N) * ONE + T_MIN - 1) / T_MIN);
  localparam int GROUP = 8;
  localparam int HIGHS = N / GROUP + 1;

  // Lowest and highest base offset of lane j, floor(p + j*T) - j, with 0 <= p < T
  function automatic int lane_lo(input int j);
    return int'((longint'(j) * T_MIN) >> FRAC) - j;
  endfunction

  function automatic int lane_hi(input int j);
    return int'(((longint'(j) + 1) * T_MAX - 1) >> FRAC) - j;
  endfunction

  // MULTIPLES OF THE STEP
  logic [STEP_W-1:0] step_d_r;
  logic [STEP_W-1:0] step_d2_r;
  logic [STEP_W-1:0] step_use_r;
  logic [GROUP-1:0][POS_W-1:0] low_r;
  logic [HIGHS-1:0][POS_W-1:0] high_r;
  logic [N-1:0][POS_W-1:0] multiple_r;
  logic signed [K_HI:K_LO][POS_W:0] advance_r;  // k*T - N

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_d_r   <= STEP_W'(T_NOM);
      step_d2_r  <= STEP_W'(T_NOM);
      step_use_r <= STEP_W'(T_NOM);
    end else begin
      step_d_r   <= i_step;
      step_d2_r  <= step_d_r;
      step_use_r <= step_d2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < GROUP; b++) low_r[b] <= POS_W'(step_d_r) * POS_W'(b);
    for (int a = 0; a < HIGHS; a++) high_r[a] <= POS_W'(step_d_r) * POS_W'(GROUP * a);
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < N; j++) multiple_r[j] <= high_r[j/GROUP] + low_r[j%GROUP];
    for (int k = K_LO; k <= K_HI; k++) begin
      advance_r[k] <= $signed({1'b0, high_r[k/GROUP] + low_r[k%GROUP]}) -
          $signed((POS_W + 1)'(longint'(N) * ONE));
    end
  end

  // PHASE RECURSION
  logic [PHASE_W-1:0] phase_r;
  logic primed_r;
  logic signed [K_HI:K_LO][POS_W:0] trial;
  logic [COUNT_W-1:0] count;
  logic [PHASE_W-1:0] phase_next;

  always_comb begin
    for (int k = K_LO; k <= K_HI; k++) trial[k] = $signed({1'b0, (POS_W)'(phase_r)}) + advance_r[k];
  end

  always_comb begin
    count = COUNT_W'(K_HI);
    phase_next = trial[K_HI][PHASE_W-1:0];
    for (int k = K_HI; k >= K_LO; k--) begin
      if (!trial[k][POS_W]) begin
        count = COUNT_W'(k);
        phase_next = trial[k][PHASE_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r  <= '0;
      primed_r <= 1'b0;
    end else if (i_valid) begin
      primed_r <= 1'b1;
      if (primed_r) phase_r <= phase_next;
    end
  end

  // LANE POSITIONS
  logic fire_r;
  logic [COUNT_W-1:0] count_r;
  logic [N-1:0][SEL_W-1:0] sel_r;
  logic [N-1:0][MU_W-1:0] mu_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fire_r  <= 1'b0;
      count_r <= '0;
    end else begin
      fire_r  <= i_valid && primed_r;
      count_r <= (i_valid && primed_r) ? count : '0;
    end
  end

  for (genvar j = 0; j < N; j++) begin : g_lane
    localparam int LO = lane_lo(j);
    logic [POS_W-1:0] position;
    logic [POS_W-FRAC-1:0] base;

    assign position = POS_W'(phase_r) + multiple_r[j];
    assign base = position[POS_W-1:FRAC];

    always_ff @(posedge i_clk) begin
      sel_r[j] <= SEL_W'(base - (POS_W - FRAC)'(j + LO));
      mu_r[j]  <= position[FRAC-1-:MU_W];
    end
  end

  assign o_fire = fire_r;
  assign o_count = count_r;
  assign o_sel = sel_r;
  assign o_mu = mu_r;
  assign o_step_offset = 24'($signed({1'b0, step_use_r}) - $signed((STEP_W + 1)'(T_NOM)));

  // Every lane's base offset must fit the select width
  for (genvar j = 0; j < N; j++) begin : g_check
    if (lane_hi(j) - lane_lo(j) >= (1 << SEL_W)) begin : g_bad
      $error("lane %0d base span exceeds SEL_W", j);
    end
  end

`ifndef SYNTHESIS
  a_first_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trial[K_LO][POS_W]);
  a_last_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !trial[K_HI][POS_W]);
  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_use_r >= STEP_W'(T_MIN) && step_use_r <= STEP_W'(T_MAX));
  a_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (STEP_W)'(phase_r) < STEP_W'(T_MAX));
`endif

endmodule
