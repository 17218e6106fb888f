// Coefficient generator against the float formula, with restarts and a dropped fill.
module tb_cdc_coef
  import pdsp_pkg::*;
  import pdsp_cdc_pkg::*;
#(
    parameter int LANES  = 16,
    parameter int POINTS = 1024
);

  localparam int PAR = fft_par(LANES, POINTS);
  localparam int SLOTS = POINTS / PAR;
  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int LANE_W = $clog2(PAR);
  localparam int WRITERS = 2 * COEF_LANES;
  localparam int FILL_LIMIT = POINTS / 8 + 32;
  localparam int BOUNDARY_PERIOD = 7;
  localparam int WATCHDOG = 100000;

  logic i_clk = 1'b0;
  logic i_rst_n;
  disp_t target;
  disp_t mask;
  carrier_t carrier;
  logic boundary;
  logic [WRITERS-1:0] wr_valid;
  logic wr_bank;
  logic [WRITERS-1:0][SLOT_BITS-1:0] wr_word;
  logic [WRITERS-1:0][LANE_W-1:0] wr_lane;
  coef_t [WRITERS-1:0] wr_data;
  logic bank;
  logic bank_valid;
  logic swap;
  disp_t active_disp;
  disp_t active_mask;
  carrier_t active_carrier;

  always #1 i_clk = ~i_clk;

  pdsp_cdc_coef #(
      .PAR   (PAR),
      .POINTS(POINTS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_target        (target),
      .i_mask          (mask),
      .i_carrier       (carrier),
      .i_trim          ('0),
      .i_boundary      (boundary),
      .o_wr_valid      (wr_valid),
      .o_wr_bank       (wr_bank),
      .o_wr_word       (wr_word),
      .o_wr_lane       (wr_lane),
      .o_wr_data       (wr_data),
      .o_bank          (bank),
      .o_bank_valid    (bank_valid),
      .o_swap          (swap),
      .o_active_disp   (active_disp),
      .o_active_mask   (active_mask),
      .o_active_carrier(active_carrier),
      .o_active_trim   (),
      .o_target_active ()
  );

  // BANK MODEL
  coef_t entry[2][SLOTS][PAR];
  int writes[2][SLOTS][PAR];
  int errors = 0;
  int cycle = 0;
  int swaps = 0;
  int fd_out;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG);
    boundary <= (cycle % BOUNDARY_PERIOD) == 0;
    if (i_rst_n) begin
      for (int w = 0; w < WRITERS; w++) begin
        if (wr_valid[w]) begin
          if (bank_valid && wr_bank == bank) begin
            $error("write into the bank in use");
            errors++;
          end
          entry[wr_bank][wr_word[w]][wr_lane[w]] = wr_data[w];
          writes[wr_bank][wr_word[w]][wr_lane[w]]++;
        end
      end
      if (swap) swaps++;
    end
  end

  task automatic clear_writes(input bit which);
    foreach (writes[which, s, l]) writes[which][s][l] = 0;
  endtask

  localparam int OWN_MASK = 1 << 20;  // mask of the target's own dispersion

  // Waits for the swap that brings in value, then checks and dumps the new bank.
  task automatic expect_swap(input int value, input int limit, input int mask_given = OWN_MASK,
                             input int carrier_given = 0);
    int mask_value;
    int waited;
    int swaps_before;
    mask_value = (mask_given == OWN_MASK) ? value : mask_given;
    swaps_before = swaps;
    waited = 0;
    while (swaps == swaps_before && waited < limit) begin
      @(posedge i_clk);
      waited++;
    end
    if (swaps == swaps_before) begin
      $error("no swap within %0d clocks for D=%0d", limit, value);
      errors++;
      return;
    end
    @(posedge i_clk);
    if (int'(active_disp) != value || int'(active_mask) != mask_value ||
        int'(active_carrier) != carrier_given || !bank_valid) begin
      $error("active_disp %0d, mask %0d and carrier %0d after swap, expected %0d, %0d and %0d",
             int'(active_disp), int'(active_mask), int'(active_carrier), value, mask_value,
             carrier_given);
      errors++;
    end
    $fwrite(fd_out, "D %0d %0d %0d\n", value, mask_value, carrier_given);
    for (int s = 0; s < SLOTS; s++) begin
      for (int l = 0; l < PAR; l++) begin
        if (writes[bank][s][l] != 1) begin
          $error("word %0d lane %0d written %0d times in the last fill", s, l, writes[bank][s][l]);
          errors++;
        end
        $fwrite(fd_out, "%0d %0d %0d %0d\n", s, l, int'(entry[bank][s][l].re),
                int'(entry[bank][s][l].im));
      end
    end
    clear_writes(!bank);
  endtask

  task automatic retune(input int value, input int mask_given = OWN_MASK,
                        input int carrier_given = 0);
    target  <= disp_t'(value);
    mask    <= disp_t'((mask_given == OWN_MASK) ? value : mask_given);
    carrier <= carrier_t'(carrier_given);
    @(posedge i_clk);
  endtask

  initial begin
    string cmd;
    int rc;
    int values[] = '{0, 5000, -5000, 20000, -20000, 32767, -32768, 13000};
    fd_out  = $fopen("got.txt", "w");
    i_rst_n = 1'b0;
    target  = '0;
    mask    = '0;
    carrier = '0;
    repeat (3) @(posedge i_clk);
    i_rst_n <= 1'b1;
    clear_writes(0);
    clear_writes(1);
    expect_swap(0, FILL_LIMIT + 2);

    foreach (values[i]) begin
      if (i == 0) continue;
      retune(values[i]);
      expect_swap(values[i], FILL_LIMIT + BOUNDARY_PERIOD + 2);
    end

    // A change during a fill restarts it, and only the last value reaches the bank.
    retune(7000);
    repeat (POINTS / 16) @(posedge i_clk);
    retune(-9000);
    @(posedge i_clk);
    clear_writes(!bank);
    expect_swap(-9000, FILL_LIMIT + BOUNDARY_PERIOD + 2);

    // Going back to the value in use drops the fill, so nothing swaps.
    retune(4000);
    repeat (POINTS / 16) @(posedge i_clk);
    retune(-9000);
    begin
      int swaps_before;
      swaps_before = swaps;
      repeat (2 * FILL_LIMIT) @(posedge i_clk);
      if (swaps != swaps_before || int'(active_disp) != -9000) begin
        $error("dropped fill still swapped (active_disp %0d)", int'(active_disp));
        errors++;
      end
    end

    // A mask of its own: the scan's candidates and a change of the mask alone
    clear_writes(!bank);
    retune(7000, 20000);
    expect_swap(7000, FILL_LIMIT + BOUNDARY_PERIOD + 2, 20000);
    retune(-12000, 20000);
    expect_swap(-12000, FILL_LIMIT + BOUNDARY_PERIOD + 2, 20000);
    retune(0, 20000);
    expect_swap(0, FILL_LIMIT + BOUNDARY_PERIOD + 2, 20000);
    retune(19500, 20000);
    expect_swap(19500, FILL_LIMIT + BOUNDARY_PERIOD + 2, 20000);
    retune(19500, 19500);
    expect_swap(19500, FILL_LIMIT + BOUNDARY_PERIOD + 2, 19500);

    // Carrier bins of their own, scaled to the size, and a change of the carrier bin alone
    begin
      int limit;
      int scaled;
      limit  = POINTS / 16;
      scaled = 20000 * POINTS / 1024;
      retune(scaled, OWN_MASK, 58 * POINTS / 1024);
      expect_swap(scaled, FILL_LIMIT + BOUNDARY_PERIOD + 2, OWN_MASK, 58 * POINTS / 1024);
      retune(scaled, OWN_MASK, -limit);
      expect_swap(scaled, FILL_LIMIT + BOUNDARY_PERIOD + 2, OWN_MASK, -limit);
      retune(-scaled, OWN_MASK, limit);
      expect_swap(-scaled, FILL_LIMIT + BOUNDARY_PERIOD + 2, OWN_MASK, limit);
      retune(-scaled, OWN_MASK, -58 * POINTS / 1024);
      expect_swap(-scaled, FILL_LIMIT + BOUNDARY_PERIOD + 2, OWN_MASK, -58 * POINTS / 1024);
      retune(-32768, OWN_MASK, (17 * POINTS + 1023) / 1024);
      expect_swap(-32768, FILL_LIMIT + BOUNDARY_PERIOD + 2, OWN_MASK, (17 * POINTS + 1023) / 1024);
      retune(7000, 20000, -limit);
      expect_swap(7000, FILL_LIMIT + BOUNDARY_PERIOD + 2, 20000, -limit);
    end
    $fclose(fd_out);

    cmd = $sformatf(
        "python3 \"$root/dv/unit/cdc/cdc_ref.py\" check-coef --lanes %0d --points %0d --got got.txt",
        LANES,
        POINTS
    );
    rc = $system(cmd);
    if (rc != 0) begin
      $error("coefficient check failed: %s", cmd);
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
