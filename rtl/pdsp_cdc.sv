// Overlap-save chromatic dispersion compensation for both polarizations.
module pdsp_cdc
  import pdsp_pkg::*;
  import pdsp_cdc_pkg::*;
#(
    parameter int LANES  = 80,
    parameter int POINTS = 1024
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  cdc_cfg_t                  i_cfg,
    input  logic                      i_use_scan,
    input  disp_t                     i_scan_disp,
    input  disp_t                     i_scan_mask,
    input  logic                      i_carrier_start,
    input  logic                      i_valid,
    input  sample_t     [2*LANES-1:0] i_x,
    input  sample_t     [2*LANES-1:0] i_y,
    output logic                      o_valid,
    output sample_t     [2*LANES-1:0] o_x,
    output sample_t     [2*LANES-1:0] o_y,
    output move_t                     o_move,
    output cdc_status_t               o_status
);

  localparam int S = 2 * LANES;
  localparam int NEW = 5 * POINTS / 8;
  localparam int BEATS = NEW / S;
  localparam int BEAT_W = $clog2(BEATS + 1);
  localparam int PAR = fft_par(LANES, POINTS);
  localparam int SLOTS = POINTS / PAR;
  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int LANE_W = $clog2(PAR);
  localparam int WRITERS = 2 * COEF_LANES;
  localparam int BLOCK_W = 6;  // more than the blocks in flight from bin product to output

  // BLOCK ASSEMBLY
  logic [BEAT_W-1:0] beat_r;
  logic primed_r;
  logic feeding_r;
  logic feed_good_r;
  logic [SLOT_BITS-1:0] feed_slot_r;
  logic load;

  assign load = i_valid && beat_r == BEAT_W'(BEATS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      primed_r <= 1'b0;
      feeding_r <= 1'b0;
      feed_good_r <= 1'b0;
      feed_slot_r <= '0;
    end else begin
      if (i_valid) beat_r <= load ? '0 : beat_r + 1'b1;
      if (load) begin
        primed_r <= 1'b1;
        feeding_r <= 1'b1;
        feed_good_r <= primed_r;
        feed_slot_r <= '0;
      end else if (feeding_r) begin
        feed_slot_r <= feed_slot_r + 1'b1;
        if (feed_slot_r == SLOT_BITS'(SLOTS - 1)) feeding_r <= 1'b0;
      end
    end
  end

  // CARRIER BIN
  logic measure_start;
  logic measure_done;
  carrier_t measured_bin;
  carrier_t carrier_bin;
  logic signed [PHASE_W-1:0] trim;
  logic steady;
  logic swap;
  carrier_t active_carrier;
  logic signed [PHASE_W-1:0] active_trim;
  logic arm;
  logic signed [3:0] arm_symbols;
  disp_t target;
  disp_t mask;

  pdsp_cdc_carrier #(
      .LANES (LANES),
      .POINTS(POINTS)
  ) u_carrier (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(measure_start),
      .i_valid(i_valid),
      .i_x    (i_x),
      .i_y    (i_y),
      .o_done (measure_done),
      .o_bin  (measured_bin)
  );

  pdsp_cdc_recentre #(
      .POINTS(POINTS)
  ) u_recentre (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_acquire       (i_carrier_start),
      .i_done          (measure_done),
      .i_bin           (measured_bin),
      .i_bypass        (i_cfg.bypass),
      .i_distance      (i_cfg.recentre),
      .i_disp          (target),
      .i_steady        (steady),
      .i_swap          (swap),
      .i_active_carrier(active_carrier),
      .i_active_trim   (active_trim),
      .o_start         (measure_start),
      .o_acquired      (o_status.carrier_done),
      .o_carrier       (carrier_bin),
      .o_trim          (trim),
      .o_arm           (arm),
      .o_symbols       (arm_symbols)
  );

  // COEFFICIENTS
  carrier_t carrier;
  logic signed [PHASE_W-1:0] bank_trim;
  logic boundary;
  logic [WRITERS-1:0] wr_valid;
  logic wr_bank;
  logic [WRITERS-1:0][SLOT_BITS-1:0] wr_word;
  logic [WRITERS-1:0][LANE_W-1:0] wr_lane;
  coef_t [WRITERS-1:0] wr_data;
  logic bank;
  logic bank_valid;
  coef_t [PAR-1:0] coef;

  assign target = i_cfg.bypass ? '0 : i_use_scan ? i_scan_disp : i_cfg.disp;
  assign mask = i_cfg.bypass ? '0 : i_use_scan ? i_scan_mask : i_cfg.disp;
  assign carrier = i_cfg.bypass ? '0 : carrier_bin;
  assign bank_trim = i_cfg.bypass ? '0 : trim;
  assign o_status.carrier_bin = carrier;
  assign o_status.swap = swap;
  assign o_status.active_carrier = active_carrier;

  pdsp_cdc_coef #(
      .PAR   (PAR),
      .POINTS(POINTS)
  ) u_coef (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_target        (target),
      .i_mask          (mask),
      .i_carrier       (carrier),
      .i_trim          (bank_trim),
      .i_boundary      (boundary),
      .o_wr_valid      (wr_valid),
      .o_wr_bank       (wr_bank),
      .o_wr_word       (wr_word),
      .o_wr_lane       (wr_lane),
      .o_wr_data       (wr_data),
      .o_bank          (bank),
      .o_bank_valid    (bank_valid),
      .o_swap          (swap),
      .o_active_disp   (o_status.active_disp),
      .o_active_mask   (o_status.active_mask),
      .o_active_carrier(active_carrier),
      .o_active_trim   (active_trim),
      .o_target_active (steady)
  );

  // TRANSFORMS PER POLARIZATION
  sample_t [1:0][S-1:0] pol_in;
  sample_t [1:0][S-1:0] pol_out;
  logic [1:0] fft_valid;
  logic [1:0][SLOT_BITS-1:0] fft_slot;
  cpx_t [1:0][PAR-1:0] fft_data;
  logic [1:0] out_valid;
  logic bin_valid_r;
  logic block_good_r;
  logic [SLOT_BITS-1:0] bin_slot_r;
  logic [1:0] mul_valid_r;
  logic [1:0][SLOT_BITS-1:0] mul_slot_r;

  assign pol_in[0] = i_x;
  assign pol_in[1] = i_y;

  for (genvar pol = 0; pol < 2; pol++) begin : g_pol
    cpx_t [PAR-1:0] feed_data;
    cpx_t [PAR-1:0] bin_data_r;
    cpx_t [PAR-1:0] product;
    logic ifft_valid;
    logic [SLOT_BITS-1:0] ifft_slot;
    cpx_t [PAR-1:0] ifft_data;

    pdsp_cdc_block #(
        .LANES (LANES),
        .POINTS(POINTS),
        .PAR   (PAR)
    ) u_block (
        .i_clk  (i_clk),
        .i_shift(i_valid),
        .i_load (load),
        .i_feed (feeding_r),
        .i_x    (pol_in[pol]),
        .o_data (feed_data)
    );

    pdsp_cdc_fft #(
        .PAR   (PAR),
        .POINTS(POINTS)
    ) u_fft (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(feeding_r && feed_good_r),
        .i_slot (feed_slot_r),
        .i_data (feed_data),
        .o_valid(fft_valid[pol]),
        .o_slot (fft_slot[pol]),
        .o_data (fft_data[pol])
    );

    // BIN PRODUCT
    always_ff @(posedge i_clk) begin
      bin_data_r <= fft_data[pol];
    end

    for (genvar p = 0; p < PAR; p++) begin : g_bin
      pdsp_cdc_cmul #(
          .B_W  (COEF_W),
          .SHIFT(COEF_SHIFT)
      ) u_cmul (
          .i_clk    (i_clk),
          .i_a      (bin_data_r[p]),
          .i_b_re   (coef[p].re),
          .i_b_im   (coef[p].im),
          .o_product(product[p])
      );
    end

    pdsp_cdc_ifft #(
        .PAR   (PAR),
        .POINTS(POINTS)
    ) u_ifft (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(mul_valid_r[1]),
        .i_slot (mul_slot_r[1]),
        .i_data (product),
        .o_valid(ifft_valid),
        .o_slot (ifft_slot),
        .o_data (ifft_data)
    );

    pdsp_cdc_outbuf #(
        .LANES (LANES),
        .POINTS(POINTS),
        .PAR   (PAR)
    ) u_outbuf (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(ifft_valid),
        .i_slot (ifft_slot),
        .i_data (ifft_data),
        .o_valid(out_valid[pol]),
        .o_data (pol_out[pol])
    );
  end

  // BANK READ
  // A block takes the bank valid at its first slot, so it is dropped or kept whole.
  assign boundary = fft_valid[0] && fft_slot[0] == SLOT_BITS'(SLOTS - 1);

  pdsp_cdc_bank #(
      .PAR    (PAR),
      .SLOTS  (SLOTS),
      .WRITERS(WRITERS)
  ) u_bank (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(wr_valid),
      .i_wr_bank (wr_bank),
      .i_wr_word (wr_word),
      .i_wr_lane (wr_lane),
      .i_wr_data (wr_data),
      .i_rd_bank (bank),
      .i_rd_word (fft_slot[0]),
      .o_rd_data (coef)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_valid_r  <= 1'b0;
      block_good_r <= 1'b0;
      mul_valid_r  <= '0;
    end else begin
      if (fft_valid[0] && fft_slot[0] == '0) block_good_r <= bank_valid;
      bin_valid_r <= fft_valid[0] && (fft_slot[0] == '0 ? bank_valid : block_good_r);
      mul_valid_r <= {mul_valid_r[0], bin_valid_r};
    end
    bin_slot_r <= fft_slot[0];
    mul_slot_r <= {mul_slot_r[0], bin_slot_r};
  end

  // OUTPUT
  assign o_valid = out_valid[0];
  assign o_x = pol_out[0];
  assign o_y = pol_out[1];

  // MOVE MARK
  // Blocks are numbered as they enter the bin product and again as they leave the output
  // buffer, which sends every block as BEATS consecutive beats. The first block after a
  // swap reads the new bank, and its number is kept for the mark.
  logic [BLOCK_W-1:0] in_block_r;
  logic [BLOCK_W-1:0] out_block_r;
  logic [BLOCK_W-1:0] swap_block_r;
  logic [BLOCK_W-1:0] mark_block_r;
  logic [BEAT_W-1:0] out_beat_r;
  logic mark_wait_r;
  logic signed [3:0] mark_symbols_r;
  logic block_in;
  logic block_out;

  assign block_in  = fft_valid[0] && fft_slot[0] == '0 && bank_valid;
  assign block_out = o_valid && out_beat_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_block_r   <= '0;
      out_block_r  <= '0;
      swap_block_r <= '0;
      out_beat_r   <= '0;
      mark_wait_r  <= 1'b0;
    end else begin
      if (block_in) in_block_r <= in_block_r + 1'b1;
      if (swap) swap_block_r <= in_block_r;
      if (o_valid) begin
        out_beat_r <= (out_beat_r == BEAT_W'(BEATS - 1)) ? '0 : out_beat_r + 1'b1;
      end
      if (block_out) out_block_r <= out_block_r + 1'b1;
      if (arm) begin
        mark_wait_r <= 1'b1;
        mark_block_r <= swap_block_r;
        mark_symbols_r <= arm_symbols;
      end else if (block_out && out_block_r == mark_block_r) begin
        mark_wait_r <= 1'b0;
      end
    end
  end

  always_comb begin
    o_move = '0;
    if (mark_wait_r && block_out && out_block_r == mark_block_r) begin
      o_move.valid   = 1'b1;
      o_move.symbols = mark_symbols_r;
    end
  end

  // ASSERTIONS
  initial assert (NEW % S == 0 && PAR * BEATS >= POINTS);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid[0] == out_valid[1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fft_valid[0] == fft_valid[1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fft_valid[0] || fft_slot[0] == fft_slot[1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !load || !feeding_r ||
      feed_slot_r == SLOT_BITS'(SLOTS - 1));

endmodule
