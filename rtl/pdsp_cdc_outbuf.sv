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

  // ROUNDING TO SAMPLES
  sample_t [PAR-1:0] rounded;

  for (genvar p = 0; p < PAR; p++) begin : g_round
    pdsp_cdc_outbuf_round u_round (
        .i_data  (i_data[p]),
        .o_sample(rounded[p])
    );
  end

  // PING-PONG STORE
  // Kept position q comes from block position OVERLAP + q, a fixed slot and lane, and leaves
  // in beat q / S at lane q % S.
  logic write_sel_r;
  logic read_sel_r;
  logic complete;
  logic [SLOTS-1:0] slot_hit;
  logic streaming_r;
  logic [BEAT_W-1:0] beat_r;
  sample_t [S-1:0] data_r;

  assign complete = i_valid && i_slot == SLOT_BITS'(SLOTS - 1);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    assign slot_hit[slot] = i_valid && i_slot == SLOT_BITS'(slot);
  end

  for (genvar l = 0; l < S; l++) begin : g_lane
    logic [BEATS-1:0] write;
    sample_t [BEATS-1:0] data;

    for (genvar b = 0; b < BEATS; b++) begin : g_kept
      localparam int Q = b * S + l;
      assign write[b] = slot_hit[(OVERLAP+Q)/PAR];
      assign data[b]  = rounded[(OVERLAP+Q)%PAR];
    end

    pdsp_cdc_outbuf_lane #(
        .BEATS (BEATS),
        .BEAT_W(BEAT_W)
    ) u_lane (
        .i_clk      (i_clk),
        .i_write_sel(write_sel_r),
        .i_write    (write),
        .i_data     (data),
        .i_read_sel (read_sel_r),
        .i_beat     (beat_r),
        .o_data     (data_r[l])
    );
  end

  // STREAM
  logic valid_r;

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

  assign o_valid = valid_r;
  assign o_data  = data_r;

  // ASSERTIONS
  // A new block completes only after the previous one has started to leave.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !complete || !streaming_r || beat_r == BEAT_W'(BEATS - 1));

endmodule
