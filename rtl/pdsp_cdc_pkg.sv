// Number formats and helper functions of the dispersion compensator.
package pdsp_cdc_pkg;

  // WIDTHS
  localparam int FFT_W = 16;  // transform component
  localparam int FRAC_W = 4;  // sample fraction bits inside the transforms
  localparam int TW_W = 16;  // twiddle component
  localparam int TW_SHIFT = 14;  // twiddle 1.0
  localparam int COEF_W = 12;  // dispersion coefficient component
  localparam int COEF_SHIFT = 11;  // coefficient product scaling
  localparam int COEF_FULL = 2047;
  localparam int PHASE_W = 32;  // recursion phase, 2^-32 turn
  localparam int ANGLE_IN_W = 16;  // phase bits taken by the sin/cos stage
  localparam int DELAY_W = 40;  // group delay measure |KD|*|k|
  localparam int GROUP_W = DELAY_W + 1;  // the same measure signed, |KD|*(k-k0)
  localparam int COEF_LANES = 4;  // recursion lanes per direction
  localparam int TAPER_STEPS = 16;

  // Dispersion constant at 1,024 points, 2^-56 turn per ps/nm per bin squared
  localparam longint K_Q = 64'd1039429302;
  localparam int K_FRAC = 24;

  // SIN/COS STAGE
  localparam int TRIG_W = 14;  // shared table output, 8191 full scale
  localparam int AMP_W = 13;  // taper amplitude
  localparam int AMP_SHIFT = 14;
  localparam int SINCOS_DEPTH = 3;

  typedef struct packed {
    logic signed [FFT_W-1:0] re;
    logic signed [FFT_W-1:0] im;
  } cpx_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] re;
    logic signed [COEF_W-1:0] im;
  } coef_t;

  typedef struct packed {
    logic signed [TW_W-1:0] re;
    logic signed [TW_W-1:0] im;
  } twiddle_t;

  typedef struct packed {
    logic signed [2*FFT_W-1:0] rr;
    logic signed [2*FFT_W-1:0] ii;
    logic signed [2*FFT_W-1:0] ri;
    logic signed [2*FFT_W-1:0] ir;
  } product_t;

  // SIZES
  function automatic int fft_par(input int lanes, input int points);
    int par;
    int beats;
    beats = (points * 5 / 8) / (2 * lanes);
    par   = 1;
    while (par * beats < points) par = par * 2;
    return par;
  endfunction

  function automatic int bitrev(input int value, input int width);
    int result;
    result = 0;
    for (int i = 0; i < width; i++) if (value[i]) result = result | (1 << (width - 1 - i));
    return result;
  endfunction

  // CONSTANT TABLES
  // Evaluated at elaboration only, exp(-j*2*pi*m/n), conjugated for the inverse.
  function automatic twiddle_t twiddle(input int m, input int n, input bit inverse);
    twiddle_t result;
    real angle;
    angle = 2.0 * 3.14159265358979323846 * real'(m) / real'(n);
    result.re = TW_W'(int'($floor(real'(1 << TW_SHIFT) * $cos(angle) + 0.5)));
    result.im = TW_W'(int'($floor(-real'(1 << TW_SHIFT) * $sin(angle) + 0.5)));
    if (inverse) result.im = -result.im;
    return result;
  endfunction

  // Taper amplitude for step z, scaled so that a full-scale sine times it gives 2047*a(z)
  function automatic int taper_amplitude(input int z);
    real amplitude;
    amplitude = 0.5 * (1.0 + $cos(3.14159265358979323846 * real'(z) / real'(TAPER_STEPS)));
    if (z >= TAPER_STEPS) return 0;
    return int'($floor(
        amplitude * real'(COEF_FULL) / real'((1 << (TRIG_W - 1)) - 1) * real'(1 << AMP_SHIFT) + 0.5
    ));
  endfunction

  // ARITHMETIC
  function automatic logic signed [FFT_W-1:0] clip(input logic signed [2*FFT_W:0] value);
    if (value > (2 * FFT_W + 1)'(2 ** (FFT_W - 1) - 1)) return (FFT_W)'(2 ** (FFT_W - 1) - 1);
    if (value < -(2 * FFT_W + 1)'(2 ** (FFT_W - 1))) return (FFT_W)'(-(2 ** (FFT_W - 1)));
    return value[FFT_W-1:0];
  endfunction

  function automatic logic signed [FFT_W-1:0] saturate(input logic signed [FFT_W+1:0] value);
    if (value > (2 ** (FFT_W - 1) - 1)) return (FFT_W)'(2 ** (FFT_W - 1) - 1);
    if (value < -(2 ** (FFT_W - 1))) return (FFT_W)'(-(2 ** (FFT_W - 1)));
    return value[FFT_W-1:0];
  endfunction

  // Butterfly leg a + b or a - b, halved with round-half-up when shift is set
  function automatic cpx_t butterfly(input cpx_t a, input cpx_t b, input bit subtract,
                                     input bit shift);
    logic signed [FFT_W+1:0] re;
    logic signed [FFT_W+1:0] im;
    cpx_t result;
    re = subtract ? (FFT_W + 2)'(a.re) - (FFT_W + 2)'(b.re) : (FFT_W + 2)'(a.re) + (FFT_W + 2)'(b.re);
    im = subtract ? (FFT_W + 2)'(a.im) - (FFT_W + 2)'(b.im) : (FFT_W + 2)'(a.im) + (FFT_W + 2)'(b.im);
    if (shift) begin
      re = (re + 1) >>> 1;
      im = (im + 1) >>> 1;
    end
    result.re = saturate(re);
    result.im = saturate(im);
    return result;
  endfunction

  // Product with the twiddle -j (forward) or +j (inverse), equal to multiply and accumulate
  // with that table entry, including the clip of a negated -2^15
  function automatic cpx_t quarter_turn(input cpx_t a, input bit inverse);
    cpx_t result;
    if (inverse) begin
      result.re = saturate(-(FFT_W + 2)'(a.im));
      result.im = a.re;
    end else begin
      result.re = a.im;
      result.im = saturate(-(FFT_W + 2)'(a.re));
    end
    return result;
  endfunction

  // Complex multiply, first stage: the four partial products
  function automatic product_t multiply(input cpx_t a, input logic signed [FFT_W-1:0] b_re,
                                        input logic signed [FFT_W-1:0] b_im);
    product_t result;
    result.rr = a.re * b_re;
    result.ii = a.im * b_im;
    result.ri = a.re * b_im;
    result.ir = a.im * b_re;
    return result;
  endfunction

  // Complex multiply, second stage: sums rounded half up by 2^shift and saturated
  function automatic cpx_t accumulate(input product_t p, input int shift);
    logic signed [2*FFT_W:0] re;
    logic signed [2*FFT_W:0] im;
    logic signed [2*FFT_W:0] half;
    cpx_t result;
    half = (2 * FFT_W + 1)'(1) <<< (shift - 1);
    re = ((2 * FFT_W + 1)'(p.rr) - (2 * FFT_W + 1)'(p.ii) + half) >>> shift;
    im = ((2 * FFT_W + 1)'(p.ri) + (2 * FFT_W + 1)'(p.ir) + half) >>> shift;
    result.re = clip(re);
    result.im = clip(im);
    return result;
  endfunction

endpackage
