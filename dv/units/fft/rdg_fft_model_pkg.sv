// =============================================================================
// rdg_fft_model_pkg.sv : bit-exact and double-precision FFT reference
// =============================================================================

package rdg_fft_model_pkg;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef struct {
    longint re;
    longint im;
  } cval_t;

  typedef struct {
    real re;
    real im;
  } creal_t;

  typedef cval_t cline_t[];

  localparam real PI = 3.14159265358979323846;

  // ---------------------------------------------------------------------------
  // Operators
  // ---------------------------------------------------------------------------
  // Division by 2^k, rounded to nearest with ties to the even quotient
  function automatic longint rnd(longint value, int k);
    longint quotient;
    longint remainder;
    longint half;
    if (k <= 0) return value;
    quotient  = value >>> k;
    remainder = value - (quotient <<< k);
    half      = 64'sd1 <<< (k - 1);
    if ((remainder > half) || ((remainder == half) && (quotient[0] == 1'b1))) begin
      return quotient + 1;
    end
    return quotient;
  endfunction

  function automatic longint sat(longint value, int width, ref int count);
    longint top = (64'sd1 <<< (width - 1)) - 1;
    longint bottom = -(64'sd1 <<< (width - 1));
    if (value > top) begin
      count++;
      return top;
    end
    if (value < bottom) begin
      count++;
      return bottom;
    end
    return value;
  endfunction

  function automatic int bits_of(longint value);
    longint magnitude = (value < 0) ? -value - 1 : value;
    int count = 0;
    while (magnitude != 0) begin
      count++;
      magnitude = magnitude >>> 1;
    end
    return count;
  endfunction

  function automatic int reverse(int value, int n);
    int result = 0;
    for (int b = 0; b < n; b++) begin
      if (((value >> b) & 1) != 0) result |= 1 << (n - 1 - b);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Twiddle factors
  // ---------------------------------------------------------------------------
  function automatic longint table_value(real value);
    return longint'($floor(65536.0 * value + 0.5));
  endfunction

  function automatic cval_t twiddle(int e, bit inverse);
    cval_t  w;
    int     q = e / 256;
    int     k = e % 256;
    real    angle = 2.0 * PI * k / 1024.0;
    longint c = table_value($cos(angle));
    longint s = table_value($sin(angle));
    case (q)
      0: begin
        w.re = c;
        w.im = -s;
      end
      1: begin
        w.re = -s;
        w.im = -c;
      end
      2: begin
        w.re = -c;
        w.im = s;
      end
      default: $fatal(1, "twiddle exponent %0d out of range", e);
    endcase
    if (inverse) w.im = -w.im;
    return w;
  endfunction

  // ---------------------------------------------------------------------------
  // Radix-2^2 transform of one line, result in natural bin order
  // ---------------------------------------------------------------------------
  function automatic void transform(input cval_t line[], input int n, input bit inverse,
                                    input logic [9:0] schedule, output cval_t result[],
                                    ref int sat_count);
    int size = 1 << n;
    cval_t x[] = new[size];
    cval_t y[] = new[size];
    for (int i = 0; i < size; i++) x[i] = line[i];
    for (int s = 0; s < n; s++) begin
      int r = n - s;
      int h = 1 << (r - 1);
      int shift = int'(schedule[s]);
      for (int b = 0; b < size; b += 2 * h) begin
        for (int j = 0; j < h; j++) begin
          cval_t a = x[b+j];
          cval_t c = x[b+j+h];
          if ((r % 2 == 1) && (s > 0) && ((((b + j + h) >> r) & 1) != 0)) begin
            longint t = c.re;
            if (inverse) begin
              c.re = -c.im;
              c.im = t;
            end else begin
              c.re = c.im;
              c.im = -t;
            end
          end
          y[b+j].re   = sat(rnd(a.re + c.re, shift), 18, sat_count);
          y[b+j].im   = sat(rnd(a.im + c.im, shift), 18, sat_count);
          y[b+j+h].re = sat(rnd(a.re - c.re, shift), 18, sat_count);
          y[b+j+h].im = sat(rnd(a.im - c.im, shift), 18, sat_count);
        end
      end
      x = y;
      y = new[size];
      if ((r % 2 == 1) && (r >= 3)) begin
        for (int i = 0; i < size; i++) begin
          int    n3 = i % (1 << (r - 1));
          int    k1 = (i >> r) & 1;
          int    k2 = (i >> (r - 1)) & 1;
          int    e = (n3 * (k1 + 2 * k2)) << (9 - r);
          cval_t w = twiddle(e, inverse);
          cval_t v = x[i];
          x[i].re = sat(rnd(v.re * w.re - v.im * w.im, 16), 18, sat_count);
          x[i].im = sat(rnd(v.re * w.im + v.im * w.re, 16), 18, sat_count);
        end
      end
    end
    result = new[size];
    for (int i = 0; i < size; i++) result[reverse(i, n)] = x[i];
  endfunction

  function automatic int shift_total(logic [9:0] schedule, int n);
    int total = 0;
    for (int s = 0; s < n; s++) total += int'(schedule[s]);
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Output normalization (passes 1 to 3) and alignment (pass 4)
  // ---------------------------------------------------------------------------
  function automatic void normalize(input cval_t spectrum[], input int fill, input int base,
                                    output cval_t result[], output int exponent, ref int sat_count);
    int width = 0;
    int shift;
    result = new[spectrum.size()];
    foreach (spectrum[i]) begin
      if (bits_of(spectrum[i].re) > width) width = bits_of(spectrum[i].re);
      if (bits_of(spectrum[i].im) > width) width = bits_of(spectrum[i].im);
    end
    shift = fill - 1 - width;
    foreach (spectrum[i]) begin
      if (shift >= 0) begin
        result[i].re = spectrum[i].re <<< shift;
        result[i].im = spectrum[i].im <<< shift;
      end else begin
        result[i].re = sat(rnd(spectrum[i].re, -shift), 16, sat_count);
        result[i].im = sat(rnd(spectrum[i].im, -shift), 16, sat_count);
      end
    end
    exponent = base - shift;
    if (exponent > 127) exponent = 127;
    if (exponent < -128) exponent = -128;
  endfunction

  function automatic longint align_component(longint value, int d, ref int sat_count);
    if (d >= 0) return sat(rnd(value, (d > 40) ? 40 : d), 16, sat_count);
    return sat(value <<< ((-d > 40) ? 40 : -d), 16, sat_count);
  endfunction

  // ---------------------------------------------------------------------------
  // Double-precision DFT
  // ---------------------------------------------------------------------------
  function automatic void dft(input creal_t line[], input bit inverse, output creal_t result[]);
    int  size = line.size();
    real sign = inverse ? 1.0 : -1.0;
    result = new[size];
    for (int k = 0; k < size; k++) begin
      real acc_re = 0.0;
      real acc_im = 0.0;
      for (int m = 0; m < size; m++) begin
        real angle = sign * 2.0 * PI * real'((longint'(m) * k) % longint'(size)) / size;
        acc_re += line[m].re * $cos(angle) - line[m].im * $sin(angle);
        acc_im += line[m].re * $sin(angle) + line[m].im * $cos(angle);
      end
      result[k].re = acc_re;
      result[k].im = acc_im;
    end
  endfunction

  // Radix-2 transform in double precision, natural order in and out
  function automatic void fft_double(input creal_t line[], input bit inverse,
                                     output creal_t result[]);
    int  size = line.size();
    int  bits = $clog2(size);
    real sign = inverse ? 1.0 : -1.0;
    result = new[size];
    for (int i = 0; i < size; i++) result[reverse(i, bits)] = line[i];
    for (int span = 1; span < size; span *= 2) begin
      for (int j = 0; j < span; j++) begin
        real angle = sign * PI * j / span;
        real wr = $cos(angle);
        real wi = $sin(angle);
        for (int b = 0; b < size; b += 2 * span) begin
          creal_t a = result[b+j];
          creal_t c = result[b+j+span];
          creal_t t;
          t.re = c.re * wr - c.im * wi;
          t.im = c.re * wi + c.im * wr;
          result[b+j].re = a.re + t.re;
          result[b+j].im = a.im + t.im;
          result[b+j+span].re = a.re - t.re;
          result[b+j+span].im = a.im - t.im;
        end
      end
    end
  endfunction

  // Worst-case norm of the error vector of one transform in absolute units,
  // for input norm input_norm at exponent base, by the triangle inequality:
  // rounding of every shifted stage and twiddle multiplier, the quantization of
  // the twiddle factors, each grown by sqrt 2 per later butterfly, and the final
  // 16-bit rounding at the line exponent.
  function automatic real error_bound(int n, logic [9:0] schedule, int base, int line_exp,
                                      real input_norm);
    int  size = 1 << n;
    real half_lsb_norm = 0.5 * $sqrt(2.0 * size);
    real bound = 0.0;
    int  scale = base;
    for (int s = 0; s < n; s++) begin
      int  r = n - s;
      real growth = $pow($sqrt(2.0), n - 1 - s);
      scale += int'(schedule[s]);
      if (schedule[s]) bound += half_lsb_norm * $pow(2.0, scale) * growth;
      if ((r % 2 == 1) && (r >= 3)) begin
        bound += half_lsb_norm * $pow(2.0, scale) * growth;
        bound += 1.1e-5 * input_norm * $pow($sqrt(2.0), s + 1) * growth;
      end
    end
    bound += half_lsb_norm * $pow(2.0, line_exp);
    return bound;
  endfunction

endpackage
