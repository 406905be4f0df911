// =============================================================================
// rdg_stolt_model_pkg.sv : bit-exact model of the steering and Stolt arithmetic
// =============================================================================

package rdg_stolt_model_pkg;

  typedef logic signed [127:0] wide_t;

  typedef struct {
    int re;
    int im;
  } cplx_t;

  // ---------------------------------------------------------------------------
  // Basic operators
  // ---------------------------------------------------------------------------
  function automatic longint rnd(input wide_t value, input int shift);
    wide_t half;
    half = wide_t'(1) <<< (shift - 1);
    return longint'((value + half) >>> shift);
  endfunction

  function automatic int sat16(input longint value, inout int count);
    if (value > 32767) begin
      count++;
      return 32767;
    end
    if (value < -32768) begin
      count++;
      return -32768;
    end
    return int'(value);
  endfunction

  function automatic int msb_index(input longint unsigned value);
    int index;
    index = 0;
    for (int b = 0; b < 64; b++) begin
      if (value[b]) index = b;
    end
    return index;
  endfunction

  // Reciprocal of the normalized mantissa, floor(2^49 / M)
  function automatic longint unsigned recip(input longint unsigned mant);
    return (64'd1 << 49) / mant;
  endfunction

  // ---------------------------------------------------------------------------
  // Sine and cosine
  // ---------------------------------------------------------------------------
  function automatic int table_value(input int index);
    real pi;
    pi = 3.14159265358979323846;
    return int'($floor(
        1048576.0 * (1.0 - (pi / 1024.0) ** 2 / 4.0) * $sin(2.0 * pi * (index + 0.5) / 1024.0) + 0.5
    ));
  endfunction

  function automatic void sincos(input longint unsigned phase, output int cos_out,
                                 output int sin_out);
    int quadrant;
    int index;
    int resid;
    longint up;
    longint down;
    longint cos0;
    longint sin0;
    longint angle;
    quadrant = int'((phase >> 30) & 3);
    index    = int'((phase >> 22) & 255);
    resid    = int'((phase >> 6) & 16'hFFFF) - 32768;
    up       = table_value(index);
    down     = table_value(255 - index);
    case (quadrant)
      0: begin
        cos0 = down;
        sin0 = up;
      end
      1: begin
        cos0 = -up;
        sin0 = down;
      end
      2: begin
        cos0 = -down;
        sin0 = -up;
      end
      default: begin
        cos0 = up;
        sin0 = -down;
      end
    endcase
    angle   = rnd(wide_t'(resid) * 25736, 14);
    sin_out = int'(rnd((wide_t'(sin0) <<< 24) + wide_t'(angle) * cos0, 26));
    cos_out = int'(rnd((wide_t'(cos0) <<< 24) - wide_t'(angle) * sin0, 26));
  endfunction

  function automatic cplx_t rotate(input cplx_t x, input int cos_in, input int sin_in,
                                   input int half, inout int sat_count);
    cplx_t y;
    wide_t re;
    wide_t im;
    re   = wide_t'(x.re) * cos_in - wide_t'(x.im) * sin_in;
    im   = wide_t'(x.re) * sin_in + wide_t'(x.im) * cos_in;
    y.re = sat16(rnd(re, 18 + half), sat_count);
    y.im = sat16(rnd(im, 18 + half), sat_count);
    return y;
  endfunction

  // ---------------------------------------------------------------------------
  // Six-tap windowed-sinc weights, from their definition
  // ---------------------------------------------------------------------------
  localparam int SINC_ROWS = 128;
  localparam int SINC_TAPS = 6;

  typedef int sinc_table_t[SINC_ROWS][SINC_TAPS];

  function automatic real bessel_i0(input real x);
    real total;
    real term;
    int k;
    total = 1.0;
    term = 1.0;
    k = 1;
    while (term > 1.0e-17 * total) begin
      term = term * ((x / (2.0 * k)) ** 2);
      total = total + term;
      k++;
    end
    return total;
  endfunction

  function automatic real sinc_kernel(input real d);
    real pi;
    real sinc;
    real arg;
    pi = 3.14159265358979323846;
    sinc = (d == 0.0) ? 1.0 : $sin(pi * d) / (pi * d);
    arg = 1.0 - (d / 3.0) ** 2;
    if (arg < 0.0) arg = 0.0;
    return sinc * bessel_i0(5.0 * $sqrt(arg)) / bessel_i0(5.0);
  endfunction

  function automatic sinc_table_t sinc_table();
    sinc_table_t rows;
    for (int p = 0; p < SINC_ROWS; p++) begin
      real h[SINC_TAPS];
      real total;
      int sum;
      int big;
      total = 0.0;
      big = 0;
      for (int t = 0; t < SINC_TAPS; t++) begin
        h[t] = sinc_kernel(t - 2 - (p + 0.5) / 256.0);
        total = total + h[t];
        if ((h[t] < 0.0 ? -h[t] : h[t]) > (h[big] < 0.0 ? -h[big] : h[big])) big = t;
      end
      sum = 0;
      for (int t = 0; t < SINC_TAPS; t++) begin
        rows[p][t] = int'($floor(16384.0 * h[t] / total + 0.5));
        sum += rows[p][t];
      end
      rows[p][big] += 16384 - sum;
    end
    return rows;
  endfunction

  // ---------------------------------------------------------------------------
  // Stolt output bin
  // ---------------------------------------------------------------------------
  typedef struct {
    longint co;
    longint sq;
    longint bq;
    longint f_base;
    int     band_start;
    int     band_last;
    longint rstep;
    bit     sinc;
  } stolt_const_t;

  typedef struct {
    bit    prop;
    bit    valid;
    int    r0;
    int    mu;
    longint w;
    cplx_t y;
    cplx_t u;
  } stolt_bin_t;

  function automatic cplx_t row_of(input cplx_t column[], input int r, input int band_last);
    if (r < 0 || r > band_last) return '{0, 0};
    return column[r];
  endfunction

  function automatic stolt_bin_t stolt_bin(input stolt_const_t k, input sinc_table_t rows,
                                           input int pos, input int kx, input cplx_t column[],
                                           inout int sat_count);
    stolt_bin_t result;
    longint fo;
    wide_t num;
    wide_t den;
    longint fs;
    wide_t slope;
    longint js;
    int mu;
    int p8;
    int weight[SINC_TAPS];
    longint s_re;
    longint s_im;
    int e;
    wide_t mant;
    wide_t ws;
    longint unsigned y;
    longint obliquity;
    longint unsigned phase;
    int cos_v;
    int sin_v;

    // Mapping, steps 1 to 7
    fo  = k.f_base + 256 * pos;
    num = 256 * wide_t'(fo) * wide_t'(fo) + wide_t'(kx * kx) * k.bq;
    den = wide_t'(fo) * k.co + wide_t'(kx) * k.sq;
    if (den > 0 && num < 32 * den) begin
      fs = longint'((num <<< 20) / den);
    end else begin
      fs = (64'd1 << 25) - 1;
    end
    slope        = (wide_t'(fo) <<< 29) - wide_t'(k.co) * (fs + 1);
    js           = 2 * fs + 1 - 32 * k.f_base - 4096 * longint'(k.band_start);
    result.r0    = int'(js >>> 12);
    mu           = int'(js & 4095);
    result.mu    = mu;
    result.w     = 0;
    result.prop  = (fo > 0) && (den > 0) && (slope >= 0);
    result.valid = result.prop && (result.r0 >= 0) && (result.r0 <= k.band_last);
    result.y     = '{0, 0};
    result.u     = '{0, 0};
    if (!result.valid) return result;

    // Weights of rows r0 - 2 + t
    for (int t = 0; t < SINC_TAPS; t++) weight[t] = 0;
    if (k.sinc) begin
      p8 = mu >> 4;
      for (int t = 0; t < SINC_TAPS; t++) begin
        weight[t] = (p8 < 128) ? rows[p8][t] : rows[255-p8][5-t];
      end
    end else begin
      weight[2] = 4 * (4096 - mu);
      weight[3] = 4 * mu;
    end
    s_re = 0;
    s_im = 0;
    for (int t = 0; t < SINC_TAPS; t++) begin
      cplx_t x;
      x = row_of(column, result.r0 - 2 + t, k.band_last);
      s_re += longint'(weight[t]) * x.re;
      s_im += longint'(weight[t]) * x.im;
    end

    // Weight, normalized by the leading one of the divisor
    e = msb_index(longint'(den));
    if (e <= 24) begin
      mant = den <<< (24 - e);
      ws   = slope <<< (24 - e);
    end else begin
      mant = den >>> (e - 24);
      ws   = slope >>> (e - 24);
    end
    y         = recip(longint'(mant));
    obliquity = longint'((ws * wide_t'(y)) >>> 36);
    result.w  = obliquity;
    result.u.re = int'(rnd(wide_t'(s_re) * longint'(obliquity), 32));
    result.u.im = int'(rnd(wide_t'(s_im) * longint'(obliquity), 32));

    phase  = (-(((2 * fs + 1) * k.rstep) << 8)) & 64'hFFFF_FFFF;
    sincos(phase, cos_v, sin_v);
    result.y = rotate(result.u, cos_v, sin_v, 0, sat_count);
    return result;
  endfunction

endpackage
