// Link monitor: EVM, tap moments, slip and erasure counts, capture RAM.
module pdsp_mon
  import pdsp_pkg::*;
#(
    parameter int LANES = 80,
    parameter int TAPS  = 15
) (
    input logic i_clk,
    input logic i_rst_n,
    input mon_cfg_t i_cfg,

    input logic                             i_eq_valid,
    input eq_sample_t [LANES-1:0]           i_eq_x,
    input eq_sample_t [LANES-1:0]           i_eq_y,
    input tap_t       [      3:0][TAPS-1:0] i_taps,

    input logic                 i_cpe_valid,
    input cpe_sym_t [LANES-1:0] i_cpe_x,
    input cpe_sym_t [LANES-1:0] i_cpe_y,

    input logic                  i_soft_valid,
    input soft_sym_t [LANES-1:0] i_soft_x,
    input soft_sym_t [LANES-1:0] i_soft_y,

    input logic                   i_frame_valid,
    input frame_sym_t [LANES-1:0] i_frame_x,
    input frame_sym_t [LANES-1:0] i_frame_y,

    /* verilator lint_off UNUSEDSIGNAL */  // only the frame events are counted
    input status_t i_status,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic        i_cap_arm,
    input logic        i_cap_read,
    input logic [12:0] i_cap_addr,

    output mon_status_t o_status
);

  localparam int SYMBOLS = 2 * LANES;
  localparam int CAP_SYMBOLS = 4096;
  localparam int CAP_DEPTH = (CAP_SYMBOLS + LANES - 1) / LANES;
  localparam int CAP_ADDR_W = (CAP_DEPTH > 1) ? $clog2(CAP_DEPTH) : 1;
  localparam int FIELD_W = 10;
  localparam int CAP_WORD_W = SYMBOLS * 2 * FIELD_W;
  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int EVM_TERM_W = 24;
  localparam int EVM_SUM_W = EVM_TERM_W + $clog2(SYMBOLS);
  localparam int ACC_W = 48;
  localparam int ACC_SHIFT = 16;
  localparam int AMP_FRAC = 4;  // fraction bits of the running amplitude
  localparam int AMP_W = MAG_W + AMP_FRAC;
  localparam int DEV_W = AMP_W + 2;
  localparam int DEV_SUM_W = DEV_W + $clog2(SYMBOLS);
  localparam int AMP_SHIFT = $clog2(SYMBOLS) + 4;
  localparam int ERASE_SUM_W = $clog2(SYMBOLS + 1) + 1;
  localparam int SUM_STAGES = 3;  // adder tree depth, groups of eight per stage
  // Index to beat: beat = (index * RECIPROCAL) >> RECIPROCAL_SHIFT is exact for index < 4,096.
  localparam int RECIPROCAL_SHIFT = 20;
  localparam int RECIPROCAL = ((1 << RECIPROCAL_SHIFT) + LANES - 1) / LANES;

  // EVM PER SYMBOL
  cpe_sym_t [SYMBOLS-1:0] evm_in;
  logic [2:0] evm_valid_r;
  logic [SYMBOLS-1:0][EVM_TERM_W-1:0] err_term;
  logic [SYMBOLS-1:0][EVM_TERM_W-1:0] sig_term;
  logic signed [SYMBOLS-1:0][DEV_W-1:0] dev_term;
  logic [AMP_W-1:0] amplitude_r;
  logic [AMP_W-1:0] amplitude_clipped;
  logic evm_sum_valid;

  assign evm_in = {i_cpe_y, i_cpe_x};

  for (genvar s = 0; s < SYMBOLS; s++) begin : g_evm
    pdsp_mon_evm #(
        .AMP_FRAC(AMP_FRAC),
        .TERM_W  (EVM_TERM_W)
    ) u_evm (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_sym           (evm_in[s]),
        .i_amplitude_load(evm_sum_valid),
        .i_amplitude_next(amplitude_clipped),
        .o_err_term      (err_term[s]),
        .o_sig_term      (sig_term[s]),
        .o_dev_term      (dev_term[s])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) evm_valid_r <= '0;
    else evm_valid_r <= {evm_valid_r[1:0], i_cpe_valid};
  end

  // EVM SUMS
  logic [SUM_STAGES-1:0] evm_sum_valid_r;
  logic signed [EVM_SUM_W:0] err_sum;
  logic signed [EVM_SUM_W:0] sig_sum;
  logic signed [DEV_SUM_W-1:0] dev_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) evm_sum_valid_r <= '0;
    else evm_sum_valid_r <= {evm_sum_valid_r[SUM_STAGES-2:0], evm_valid_r[2]};
  end

  assign evm_sum_valid = evm_sum_valid_r[SUM_STAGES-1];

  pdsp_adder_tree #(
      .N     (SYMBOLS),
      .IN_W  (EVM_TERM_W + 1),
      .OUT_W (EVM_SUM_W + 1),
      .STAGES(SUM_STAGES)
  ) u_err_sum (
      .i_clk  (i_clk),
      .i_terms(zero_extend(err_term)),
      .o_sum  (err_sum)
  );

  pdsp_adder_tree #(
      .N     (SYMBOLS),
      .IN_W  (EVM_TERM_W + 1),
      .OUT_W (EVM_SUM_W + 1),
      .STAGES(SUM_STAGES)
  ) u_sig_sum (
      .i_clk  (i_clk),
      .i_terms(zero_extend(sig_term)),
      .o_sum  (sig_sum)
  );

  pdsp_adder_tree #(
      .N     (SYMBOLS),
      .IN_W  (DEV_W),
      .OUT_W (DEV_SUM_W),
      .STAGES(SUM_STAGES)
  ) u_dev_sum (
      .i_clk  (i_clk),
      .i_terms(dev_term),
      .o_sum  (dev_sum)
  );

  function automatic logic [SYMBOLS-1:0][EVM_TERM_W:0] zero_extend(
      input logic [SYMBOLS-1:0][EVM_TERM_W-1:0] terms);
    for (int s = 0; s < SYMBOLS; s++) zero_extend[s] = {1'b0, terms[s]};
  endfunction

  // RUNNING AMPLITUDE AND WINDOW
  // The amplitude follows the mean in-phase projection by a first-order loop, so
  // no divider is needed.
  logic [ACC_W-1:0] err_acc_r;
  logic [ACC_W-1:0] sig_acc_r;
  logic [31:0] err_power_r;
  logic [31:0] sig_power_r;
  logic [31:0] window_count_r;
  logic window_end;
  logic signed [AMP_W+1:0] amplitude_next;

  // A commit may shorten the window below the count already reached, which then ends it.
  assign window_end = evm_sum_valid && (window_count_r >= (32'd1 << i_cfg.accum_shift) - 32'd1);
  assign amplitude_next = $signed({2'b00, amplitude_r}) + (AMP_W + 2)'(dev_sum >>> AMP_SHIFT);

  always_comb begin
    if (amplitude_next < 0) amplitude_clipped = '0;
    else if (amplitude_next > (AMP_W + 2)'({AMP_W{1'b1}})) amplitude_clipped = '1;
    else amplitude_clipped = amplitude_next[AMP_W-1:0];
  end

  function automatic logic [31:0] saturate_report(input logic [ACC_W-1:0] value);
    logic [ACC_W-1:0] shifted;
    shifted = value >> ACC_SHIFT;
    return (shifted > ACC_W'(32'hFFFF_FFFF)) ? 32'hFFFF_FFFF : shifted[31:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      amplitude_r <= '0;
      err_acc_r <= '0;
      sig_acc_r <= '0;
      err_power_r <= '0;
      sig_power_r <= '0;
      window_count_r <= '0;
    end else begin
      if (evm_sum_valid) amplitude_r <= amplitude_clipped;
      if (evm_sum_valid) begin
        if (window_end) begin
          err_power_r <= saturate_report(err_acc_r + ACC_W'(err_sum));
          sig_power_r <= saturate_report(sig_acc_r + ACC_W'(sig_sum));
          err_acc_r <= '0;
          sig_acc_r <= '0;
          window_count_r <= '0;
        end else begin
          err_acc_r <= err_acc_r + ACC_W'(err_sum);
          sig_acc_r <= sig_acc_r + ACC_W'(sig_sum);
          window_count_r <= window_count_r + 32'd1;
        end
      end
    end
  end

  // TAP MOMENTS
  logic signed [31:0] cd_num;
  logic [31:0] cd_den;
  logic signed [31:0] dgd_num;
  logic [31:0] dgd_den;

  pdsp_mon_taps #(
      .TAPS     (TAPS),
      .ACC_W    (ACC_W),
      .ACC_SHIFT(ACC_SHIFT)
  ) u_taps (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_taps   (i_taps),
      .o_cd_num (cd_num),
      .o_cd_den (cd_den),
      .o_dgd_num(dgd_num),
      .o_dgd_den(dgd_den)
  );

  // COUNTERS
  logic [1:0][15:0] slips_r;
  logic [31:0] erased_r;
  logic erase_sum_valid;
  logic signed [ERASE_SUM_W-1:0] erase_sum;
  logic [SYMBOLS-1:0][1:0] erase_terms;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_erase
    assign erase_terms[lane] = {1'b0, i_frame_x[lane].erase && i_frame_x[lane].keep};
    assign erase_terms[LANES+lane] = {1'b0, i_frame_y[lane].erase && i_frame_y[lane].keep};
  end

  logic [SUM_STAGES-1:0] erase_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) erase_valid_r <= '0;
    else erase_valid_r <= {erase_valid_r[SUM_STAGES-2:0], i_frame_valid};
  end

  assign erase_sum_valid = erase_valid_r[SUM_STAGES-1];

  pdsp_adder_tree #(
      .N     (SYMBOLS),
      .IN_W  (2),
      .OUT_W (ERASE_SUM_W),
      .STAGES(SUM_STAGES)
  ) u_erase_sum (
      .i_clk  (i_clk),
      .i_terms(erase_terms),
      .o_sum  (erase_sum)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slips_r  <= '0;
      erased_r <= '0;
    end else begin
      for (int pol = 0; pol < 2; pol++) begin
        logic [16:0] sum;
        sum = {1'b0, slips_r[pol]} + 17'(i_status.frame.slip[pol]);
        slips_r[pol] <= sum[16] ? '1 : sum[15:0];
      end
      if (erase_sum_valid) begin
        erased_r <= (33'(erased_r) + 33'(unsigned'(erase_sum)) > 33'h0_FFFF_FFFF) ? '1 :
            erased_r + 32'(unsigned'(erase_sum));
      end
    end
  end

  // CAPTURE
  typedef enum logic [1:0] {
    CAP_IDLE,
    CAP_ARMED,
    CAP_RUN,
    CAP_DONE
  } capture_e;

  capture_e cap_state_r;
  logic [CAP_ADDR_W-1:0] cap_beat_r;
  logic cap_tap_valid;
  logic [CAP_WORD_W-1:0] cap_word;
  logic cap_trigger;
  logic cap_write;
  logic ram_en;
  logic [CAP_ADDR_W-1:0] ram_addr;
  logic [CAP_WORD_W-1:0] ram_rd_data;
  logic [11:0] read_index;
  logic [31:0] read_product;
  logic [CAP_ADDR_W-1:0] read_beat;
  logic [LANE_W-1:0] read_lane;
  logic [LANE_W-1:0] read_lane_r;
  logic read_pol_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_cap_word
    logic [3:0][FIELD_W-1:0] fields;

    always_comb begin
      unique case (i_cfg.tap_point)
        2'd0: begin
          fields[0] = i_eq_x[lane].re[EQ_W-1-:FIELD_W];
          fields[1] = i_eq_x[lane].im[EQ_W-1-:FIELD_W];
          fields[2] = i_eq_y[lane].re[EQ_W-1-:FIELD_W];
          fields[3] = i_eq_y[lane].im[EQ_W-1-:FIELD_W];
        end
        2'd1: begin
          fields[0] = i_cpe_x[lane].psi;
          fields[1] = {2'b00, i_cpe_x[lane].phi};
          fields[2] = i_cpe_y[lane].psi;
          fields[3] = {2'b00, i_cpe_y[lane].phi};
        end
        2'd2: begin
          fields[0] = FIELD_W'(i_soft_x[lane].llr0);
          fields[1] = FIELD_W'(i_soft_x[lane].llr1);
          fields[2] = FIELD_W'(i_soft_y[lane].llr0);
          fields[3] = FIELD_W'(i_soft_y[lane].llr1);
        end
        default: begin
          fields[0] = {i_frame_x[lane].keep, i_frame_x[lane].erase, i_frame_x[lane].llr0};
          fields[1] = {i_frame_x[lane].keep, i_frame_x[lane].erase, i_frame_x[lane].llr1};
          fields[2] = {i_frame_y[lane].keep, i_frame_y[lane].erase, i_frame_y[lane].llr0};
          fields[3] = {i_frame_y[lane].keep, i_frame_y[lane].erase, i_frame_y[lane].llr1};
        end
      endcase
    end

    // X pair in the lower half of the word, Y pair in the upper half
    assign cap_word[lane*2*FIELD_W+:2*FIELD_W] = {fields[0], fields[1]};
    assign cap_word[(LANES+lane)*2*FIELD_W+:2*FIELD_W] = {fields[2], fields[3]};
  end

  always_comb begin
    unique case (i_cfg.tap_point)
      2'd0: cap_tap_valid = i_eq_valid;
      2'd1: cap_tap_valid = i_cpe_valid;
      2'd2: cap_tap_valid = i_soft_valid;
      default: cap_tap_valid = i_frame_valid;
    endcase
    unique case (i_cfg.trigger)
      2'd0: cap_trigger = 1'b1;
      2'd1: cap_trigger = |i_status.frame.slip;
      2'd2: cap_trigger = |i_status.frame.erased;
      default: cap_trigger = i_status.frame.lock_found;
    endcase
  end

  assign cap_write = (cap_state_r == CAP_RUN) && cap_tap_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_state_r <= CAP_IDLE;
      cap_beat_r  <= '0;
    end else if (i_cap_arm) begin
      cap_state_r <= CAP_ARMED;
      cap_beat_r  <= '0;
    end else begin
      unique case (cap_state_r)
        CAP_ARMED: if (cap_trigger) cap_state_r <= CAP_RUN;
        CAP_RUN: begin
          if (cap_write) begin
            cap_beat_r <= cap_beat_r + 1'b1;
            if (cap_beat_r == CAP_ADDR_W'(CAP_DEPTH - 1)) cap_state_r <= CAP_DONE;
          end
        end
        default:   ;
      endcase
    end
  end

  // CAPTURE READ
  // The read address is a symbol index, split into beat and lane by a constant
  // reciprocal, so the RAM is read in the clock after the address register is written.
  assign read_index = i_cap_addr[11:0];
  assign read_product = 32'(read_index) * 32'(RECIPROCAL);
  assign read_beat = CAP_ADDR_W'(read_product >> RECIPROCAL_SHIFT);
  assign read_lane = LANE_W'(32'(read_index) - 32'(read_beat) * 32'(LANES));
  assign ram_en = cap_write || (i_cap_read && cap_state_r != CAP_RUN);
  assign ram_addr = cap_write ? cap_beat_r : read_beat;

  always_ff @(posedge i_clk) begin
    if (i_cap_read && cap_state_r != CAP_RUN) begin
      read_lane_r <= read_lane;
      read_pol_r  <= i_cap_addr[12];
    end
  end

  pdsp_ram_1p #(
      .WIDTH(CAP_WORD_W),
      .DEPTH(CAP_DEPTH)
  ) u_capture (
      .i_clk    (i_clk),
      .i_en     (ram_en),
      .i_wr     (cap_write),
      .i_addr   (ram_addr),
      .i_wr_data(cap_word),
      .o_rd_data(ram_rd_data)
  );

  // OUTPUTS
  assign o_status.err_power = err_power_r;
  assign o_status.sig_power = sig_power_r;
  assign o_status.cd_num = cd_num;
  assign o_status.cd_den = cd_den;
  assign o_status.dgd_num = dgd_num;
  assign o_status.dgd_den = dgd_den;
  assign o_status.slips = slips_r;
  assign o_status.erased = erased_r;
  assign o_status.cap_done = (cap_state_r == CAP_DONE);
  assign o_status.cap_data = {
    12'd0, ram_rd_data[(32'(read_pol_r)*LANES+32'(read_lane_r))*2*FIELD_W+:2*FIELD_W]
  };

  // ASSERTIONS
  a_capture_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_write |-> 32'(cap_beat_r) < CAP_DEPTH);

  a_no_read_during_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_en && !cap_write |-> cap_state_r != CAP_RUN);

  a_read_lane_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cap_read |-> 32'(read_lane) < LANES);

endmodule
