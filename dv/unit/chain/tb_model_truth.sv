module tb_model_truth #(
    parameter int LANES = 16
);
  import pdsp_pkg::*;
  import pdsp_model_pkg::*;

  `include "chain_stim.svh"

  localparam int LEAD_IN = 3000;
  localparam real MAX_ERROR_RATE = 1.0e-3;

  chain_model #(LANES) model;
  chain_stim #(LANES) stim;
  eq_sample_t [LANES-1:0] x;
  eq_sample_t [LANES-1:0] y;
  frame_model #(LANES)::beat_t beat;
  egress_model #(LANES)::beat_t stream;
  int superframes, compared, errors, erased, stream_beats, stream_last, symbols;
  int unsigned s;
  longint unsigned count, latest;
  logic [1:0] sent;

  // The model alone, scored against the transmitted bits of output X.
  initial begin
    model = new(reset_cfg());
    stim = new(1);
    stim.if_rs = 0.03;
    stim.linewidth_rs = 0.001;
    stim.snr_db = 14.0;
    stim.sf_start = SF_LEN - LEAD_IN;
    stim.record = 1'b1;
    superframes = 0;
    compared = 0;
    errors = 0;
    erased = 0;
    stream_beats = 0;
    stream_last = 0;
    symbols = 0;

    for (int n = 0; n < (LEAD_IN + 4 * SF_LEN + 1000) / LANES; n++) begin
      stim.next_beat(x, y);
      model.push_beat(tag_t'(n), x, y);
      model.foe.out_q.delete();
      model.cpe.out_q.delete();
      model.unwrap.out_q.delete();
      model.unwrap.fb_q.delete();

      // payload of delivered superframes
      while (model.frame.out_q.size() != 0) begin
        beat = model.frame.out_q.pop_front();
        for (int lane = 0; lane < LANES; lane++) begin
          if (!beat.x[lane].keep) continue;
          s = (beat.index + lane) % SF_LEN;
          if (s == 0) superframes++;
          if (sym_class(sf_index_t'(s)) != SYM_PAYLOAD) continue;
          if (beat.x[lane].erase) begin
            erased++;
            continue;
          end
          // Take the latest symbol sent at this position, because the model lags by far less
          // than a superframe.
          latest = stim.count - 1;
          count  = latest - (latest + stim.sf_start + SF_LEN - s) % SF_LEN;
          if (!stim.sent_x.exists(count)) $fatal(1, "no transmitted symbol at count %0d", count);
          sent = stim.sent_x[count];
          compared++;
          if ((beat.x[lane].llr0 < 0) != sent[0] || (beat.x[lane].llr1 < 0) != sent[1]) errors++;
        end
      end

      // stream count per superframe
      while (model.egress.out_q.size() != 0) begin
        stream = model.egress.out_q.pop_front();
        stream_beats++;
        symbols += $countones(stream.keep) / 4;
        if (stream.last) begin
          if (symbols != PAYLOAD_PER_SF)
            $fatal(1, "superframe on the stream has %0d symbols, not %0d", symbols, PAYLOAD_PER_SF);
          stream_last++;
          symbols = 0;
        end
      end
    end

    $display("superframes %0d, payload symbols compared %0d, erased %0d, errors %0d", superframes,
             compared, erased, errors);
    $display("stream beats %0d, complete superframes %0d", stream_beats, stream_last);
    if (superframes < 2 || stream_last < 1) $fatal(1, "the model delivered too little");
    if (real'(errors) > MAX_ERROR_RATE * real'(compared))
      $fatal(1, "model decisions disagree with the transmitted bits");
    $display("TEST PASSED");
    $finish;
  end

endmodule
