// CORDIC
typedef struct {
  int unsigned angle;  // 1,024 steps per turn
  int unsigned coarse;  // z after six iterations, 256 steps per turn
  int unsigned z6;  // z after six iterations, 16,384 steps per turn
  int unsigned mag;
  int unsigned z;  // accumulator after ten iterations, 16,384 steps per turn
} polar_result_t;

// Signed value of the low bits of v, as a register of that width holds it.
function automatic longint wrap_signed(longint v, int width);
  longint m;
  m = v & ((64'sd1 <<< width) - 1);
  if (m >= (64'sd1 <<< (width - 1))) m -= (64'sd1 <<< width);
  return m;
endfunction

function automatic longint wrap_unsigned(longint v, int width);
  return v & ((64'sd1 <<< width) - 1);
endfunction

function automatic polar_result_t cordic_vector(longint re, longint im, int in_width);
  int steps [10] = '{2048, 1209, 639, 324, 163, 81, 41, 20, 10, 5};
  int width;
  longint x, y, z, x_old, y_old;
  polar_result_t result;
  width = in_width + 4;
  if (re < 0) begin
    x = -4 * re;
    y = -4 * im;
    z = 8192;
  end else begin
    x = 4 * re;
    y = 4 * im;
    z = 0;
  end
  x = wrap_signed(x, width);
  y = wrap_signed(y, width);
  for (int i = 0; i < 10; i++) begin
    x_old = x;
    y_old = y;
    if (y_old >= 0) begin
      x = x_old + (y_old >>> i);
      y = y_old - (x_old >>> i);
      z = z + steps[i];
    end else begin
      x = x_old - (y_old >>> i);
      y = y_old + (x_old >>> i);
      z = z - steps[i];
    end
    x = wrap_signed(x, width);
    y = wrap_signed(y, width);
    z = wrap_unsigned(z, 14);
    if (i == 5) begin
      result.coarse = int'(z >> 6);
      result.z6 = int'(z);
    end
  end
  result.z = int'(z);
  result.angle = int'(((z + 8) >> 4) % 1024);
  result.mag = int'(x >>> 3);
  return result;
endfunction

// Positive remainder
function automatic longint modulo(longint v, longint m);
  longint r;
  r = v % m;
  return r < 0 ? r + m : r;
endfunction

function automatic longint abs_value(longint v);
  return v < 0 ? -v : v;
endfunction

// SINE AND COSINE TABLE
function automatic int cos_table(int j);
  return int'($floor(255.0 * $cos(3.14159265358979323846 * real'(j) / 512.0) + 0.5));
endfunction

// Signed 9-bit cosine and sine of a 10-bit angle
function automatic void cos_sin(int unsigned angle, output int c, output int s);
  int quadrant, i;
  quadrant = int'((angle >> 8) & 3);
  i = int'(angle & 255);
  case (quadrant)
    0: begin
      c = cos_table(i);
      s = cos_table(256 - i);
    end
    1: begin
      c = -cos_table(256 - i);
      s = cos_table(i);
    end
    2: begin
      c = -cos_table(i);
      s = -cos_table(256 - i);
    end
    default: begin
      c = cos_table(256 - i);
      s = -cos_table(i);
    end
  endcase
endfunction

// KNOWN SYMBOLS
// Header and pilot bits {b1, b0} in LFSR order from the seed, x^15 + x^14 + 1
function automatic void known_symbols(logic [14:0] seed,
                                      output logic [1:0] bits[HDR_LEN+PILOTS_PER_SF]);
  logic [14:0] state;
  logic b0, b1;
  state = seed;
  for (int i = 0; i < HDR_LEN + PILOTS_PER_SF; i++) begin
    b0 = state[14];
    state = {state[13:0], state[14] ^ state[13]};
    b1 = state[14];
    state = {state[13:0], state[14] ^ state[13]};
    bits[i] = {b1, b0};
  end
endfunction
