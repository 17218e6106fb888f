// Clock-tone products of both polarizations, summed over a detector block.
module pdsp_tr_ted
  import pdsp_pkg::*;
#(
    parameter int DETECT  = 16,  // elements per word
    parameter int BLOCK   = 8,   // words per block
    parameter int SUM_W   = 32,
    parameter int HISTORY = 5    // 2 * EDGE_TAPS - 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    input logic i_valid,
    input sample_t [DETECT-1:0][1:0] i_data,  // elements 0 .. DETECT-1
    input sample_t [HISTORY-1:0][1:0] i_history,  // samples before element 0, newest last
    output logic o_valid,
    output logic signed [7:0][SUM_W-1:0] o_sums
);

  localparam int PROD_W = 2 * SAMPLE_W + 2;
  localparam int PARTS = 8;
  localparam int TREE_GROUP = 8;
  localparam int TREE_STAGES = 3;
  localparam int BLOCK_W = $clog2(BLOCK);

  // Lag sum indices, in the part order of pdsp_tr_ted_element
  localparam int L_XX = 2;
  localparam int L_YY = 3;
  localparam int L_RE = 6;
  localparam int L_IM = 7;

  typedef logic signed [PROD_W-1:0] prod_t;

  // BAND-EDGE PREFILTER
  // The clock tone comes only from the roll-off band, so the detector first weights the
  // band edges, which lowers the noise of the band centre. The filter is kept wide
  // because a carrier offset of up to 3.5 GHz still shifts the band edges at this point.
  localparam int EDGE_TAPS = 3;
  localparam int EDGE_SHIFT = 2;  // the weights sum to 2^2
  localparam int EDGE_W = SAMPLE_W + EDGE_SHIFT + 2;
  localparam int SEQUENCE = HISTORY + DETECT;
  localparam int WEIGHT[EDGE_TAPS] = '{1, 2, 1};

  typedef logic signed [EDGE_W-1:0] edge_t;

  if (HISTORY != 2 * EDGE_TAPS - 1) begin : g_history_check
    $error("HISTORY must be %0d", 2 * EDGE_TAPS - 1);
  end

  // Taps at offsets 0, -2 and -4 from the newest sample with alternating signs
  function automatic logic signed [SAMPLE_W-1:0] band_edge(
      input logic signed [EDGE_TAPS-1:0][SAMPLE_W-1:0] taps
  );  // taps[k] is 2k samples back
    edge_t acc;
    edge_t rounded;
    logic signed [SAMPLE_W-1:0] result;
    acc = '0;
    for (int k = 0; k < EDGE_TAPS; k++) begin
      if (k % 2 == 0) acc += edge_t'(WEIGHT[k]) * edge_t'($signed(taps[k]));
      else acc -= edge_t'(WEIGHT[k]) * edge_t'($signed(taps[k]));
    end
    rounded = (acc + edge_t'(1 << (EDGE_SHIFT - 1))) >>> EDGE_SHIFT;
    if (rounded > edge_t'((1 << (SAMPLE_W - 1)) - 1)) result = SAMPLE_W'((1 << (SAMPLE_W - 1)) - 1);
    else if (rounded < -edge_t'(1 << (SAMPLE_W - 1))) result = SAMPLE_W'(-(1 << (SAMPLE_W - 1)));
    else result = rounded[SAMPLE_W-1:0];
    return result;
  endfunction

  sample_t [SEQUENCE-1:0][1:0] sequence_in;
  logic valid0_r;
  sample_t [DETECT:0][1:0] filtered_r;  // element m at index m + 1

  always_comb begin
    for (int i = 0; i < HISTORY; i++) sequence_in[i] = i_history[i];
    for (int m = 0; m < DETECT; m++) sequence_in[HISTORY+m] = i_data[m];
  end

  always_ff @(posedge i_clk) begin
    for (int m = 0; m <= DETECT; m++) begin
      for (int p = 0; p < 2; p++) begin
        logic signed [EDGE_TAPS-1:0][SAMPLE_W-1:0] re_taps;
        logic signed [EDGE_TAPS-1:0][SAMPLE_W-1:0] im_taps;
        for (int k = 0; k < EDGE_TAPS; k++) begin
          re_taps[k] = sequence_in[HISTORY-1+m-2*k][p].re;
          im_taps[k] = sequence_in[HISTORY-1+m-2*k][p].im;
        end
        filtered_r[m][p].re <= band_edge(re_taps);
        filtered_r[m][p].im <= band_edge(im_taps);
      end
    end
  end

  // PRODUCTS
  logic valid1_r;
  prod_t [DETECT-1:0][PARTS-1:0] products;

  for (genvar m = 0; m < DETECT; m++) begin : g_element
    pdsp_tr_ted_element #(
        .PROD_W(PROD_W)
    ) u_element (
        .i_clk     (i_clk),
        .i_sample  (filtered_r[m+1]),
        .i_earlier (filtered_r[m]),
        .o_products(products[m])
    );
  end

  // ALTERNATING SUMS
  // Zero-lag terms of element m carry (-1)^m. The lag term stored at m belongs to
  // the pair starting at m-1, so it carries the opposite sign. A negative term enters
  // the tree inverted, and the ones that the inversions leave out come back as one
  // constant term, so no stage holds a negation.
  logic signed [PARTS-1:0][SUM_W-1:0] word_sum;

  function automatic bit is_negative(input int m, input int part);
    return (m % 2 == 1) ^ (part == L_XX || part == L_YY || part == L_RE || part == L_IM);
  endfunction

  function automatic int negatives(input int part);
    int count;
    count = 0;
    for (int m = 0; m < DETECT; m++) if (is_negative(m, part)) count++;
    return count;
  endfunction

  for (genvar s = 0; s < PARTS; s++) begin : g_sum
    prod_t [DETECT:0] terms;

    always_comb begin
      for (int m = 0; m < DETECT; m++)
      terms[m] = is_negative(m, s) ? ~products[m][s] : products[m][s];
      terms[DETECT] = PROD_W'(negatives(s));
    end

    pdsp_adder_tree #(
        .N     (DETECT + 1),
        .IN_W  (PROD_W),
        .OUT_W (SUM_W),
        .GROUP (TREE_GROUP),
        .STAGES(TREE_STAGES)
    ) u_tree (
        .i_clk  (i_clk),
        .i_terms(terms),
        .o_sum  (word_sum[s])
    );
  end

  logic valid2_r;
  logic valid3_r;
  logic valid4_r;

  // BLOCK ACCUMULATION
  logic [BLOCK_W-1:0] words_r;
  logic signed [PARTS-1:0][SUM_W-1:0] block_r;
  logic signed [PARTS-1:0][SUM_W-1:0] sums_r;
  logic sums_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid0_r <= 1'b0;
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
      valid3_r <= 1'b0;
      valid4_r <= 1'b0;
      words_r <= '0;
      block_r <= '0;
      sums_valid_r <= 1'b0;
    end else begin
      valid0_r <= i_valid;
      valid1_r <= valid0_r;
      valid2_r <= valid1_r;
      valid3_r <= valid2_r;
      valid4_r <= valid3_r;
      sums_valid_r <= 1'b0;
      if (valid4_r) begin
        if (words_r == BLOCK_W'(BLOCK - 1)) begin
          words_r <= '0;
          block_r <= '0;
          sums_valid_r <= 1'b1;
        end else begin
          words_r <= words_r + 1'b1;
          for (int s = 0; s < PARTS; s++) block_r[s] <= $signed(block_r[s]) + $signed(word_sum[s]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid4_r && words_r == BLOCK_W'(BLOCK - 1)) begin
      for (int s = 0; s < PARTS; s++) sums_r[s] <= $signed(block_r[s]) + $signed(word_sum[s]);
    end
  end

  assign o_valid = sums_valid_r;
  assign o_sums  = sums_r;

endmodule
