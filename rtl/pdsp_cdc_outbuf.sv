// Output buffer that turns each block's kept samples back into a steady beat stream.
module pdsp_cdc_outbuf
  import pdsp_pkg::*;
  import pdsp_cdc_pkg::*;
#(
    parameter int LANES  = 16,
    parameter int POINTS = 1024,
    parameter int PAR    = 64
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_valid,
    input  logic    [$clog2(POINTS/PAR)-1:0] i_slot,
    input  cpx_t    [               PAR-1:0] i_data,
    output logic                             o_valid,
    output sample_t [           2*LANES-1:0] o_data
);

  localparam int S = 2 * LANES;
  localparam int SLOTS = POINTS / PAR;
  localparam int SLOT_BITS = $clog2(SLOTS);
  localparam int OVERLAP = 3 * POINTS / 8;
  localparam int NEW = 5 * POINTS / 8;
  localparam int BEATS = NEW / S;
  localparam int BEAT_W = $clog2(BEATS + 1);
  localparam int SAMPLE_MAX = 2 ** (SAMPLE_W - 1) - 1;

  // ROUNDING TO SAMPLES
  function automatic logic signed [SAMPLE_W-1:0] to_sample(input logic signed [FFT_W-1:0] value);
    logic signed [FFT_W:0] rounded;
    rounded = ((FFT_W + 1)'(value) + (FFT_W + 1)'(1 << (FRAC_W - 1))) >>> FRAC_W;
    if (rounded > (FFT_W + 1)'(SAMPLE_MAX)) return SAMPLE_W'(SAMPLE_MAX);
    if (rounded < -(FFT_W + 1)'(SAMPLE_MAX + 1)) return SAMPLE_W'(-(SAMPLE_MAX + 1));
    return rounded[SAMPLE_W-1:0];
  endfunction

  // PING-PONG STORE
  // Kept position q comes from block position OVERLAP + q, a fixed slot and lane, and leaves
  // in beat q / S at lane q % S.
  sample_t [1:0][BEATS-1:0][S-1:0] store_r;
  logic write_sel_r;
  logic read_sel_r;
  logic complete;

  assign complete = i_valid && i_slot == SLOT_BITS'(SLOTS - 1);

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar q = 0; q < NEW; q++) begin : g_kept
      always_ff @(posedge i_clk) begin
        if (i_valid && write_sel_r == bank && i_slot == SLOT_BITS'((OVERLAP + q) / PAR)) begin
          store_r[bank][q/S][q%S].re <= to_sample(i_data[(OVERLAP+q)%PAR].re);
          store_r[bank][q/S][q%S].im <= to_sample(i_data[(OVERLAP+q)%PAR].im);
        end
      end
    end
  end

  // STREAM
  logic streaming_r;
  logic [BEAT_W-1:0] beat_r;
  logic valid_r;
  sample_t [S-1:0] data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_sel_r <= 1'b0;
      read_sel_r <= 1'b0;
      streaming_r <= 1'b0;
      beat_r <= '0;
      valid_r <= 1'b0;
    end else begin
      valid_r <= streaming_r;
      if (complete) begin
        write_sel_r <= !write_sel_r;
        read_sel_r <= write_sel_r;
        streaming_r <= 1'b1;
        beat_r <= '0;
      end else if (streaming_r) begin
        if (beat_r == BEAT_W'(BEATS - 1)) begin
          streaming_r <= 1'b0;
          beat_r <= '0;
        end else begin
          beat_r <= beat_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= store_r[read_sel_r][beat_r];
  end

  assign o_valid = valid_r;
  assign o_data  = data_r;

  // ASSERTIONS
  // A new block completes only after the previous one has started to leave.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !complete || !streaming_r || beat_r == BEAT_W'(BEATS - 1));

endmodule
