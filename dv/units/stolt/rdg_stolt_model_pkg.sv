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

  function automatic longint unsigned isqrt(input longint unsigned value);
    longint unsigned low;
    longint unsigned high;
    longint unsigned mid;
    low  = 0;
    high = 64'd1 << 26;
    while (low < high) begin
      mid = (low + high + 1) / 2;
      if (mid * mid <= value) low = mid;
      else high = mid - 1;
    end
    return low;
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
  // Stolt output bin
  // ---------------------------------------------------------------------------
  typedef struct {
    longint a;
    longint b_factor;
    longint f_base;
    int     row_lo;
    int     row_hi;
    longint rstep;
  } stolt_const_t;

  typedef struct {
    bit    valid;
    int    j0;
    cplx_t y;
  } stolt_bin_t;

  function automatic stolt_bin_t stolt_bin(input stolt_const_t k, input int pos, input int kx,
                                           input cplx_t column[], inout int sat_count);
    stolt_bin_t result;
    longint fo;
    longint unsigned radicand;
    longint unsigned fs;
    longint js;
    int j0;
    int mu;
    cplx_t x0;
    cplx_t x1;
    longint t_re;
    longint t_im;
    int e;
    longint unsigned mant;
    longint unsigned y;
    longint unsigned weight;
    cplx_t u;
    longint unsigned phase;
    int cos_v;
    int sin_v;
    wide_t a_term;

    fo           = k.f_base + 256 * pos;
    a_term       = (wide_t'(k.a) * (wide_t'(fo) * wide_t'(fo))) >>> 16;
    radicand     = longint'(a_term) + longint'(kx * kx) * k.b_factor;
    fs           = isqrt(radicand);
    js           = longint'(fs) - 16 * k.f_base;
    j0           = int'(js >>> 12);
    mu           = int'(js & 4095);
    result.j0    = j0;
    result.valid = (fo > 0) && (j0 >= k.row_lo) && (j0 <= k.row_hi);
    result.y     = '{0, 0};
    if (!result.valid) return result;

    x0     = column[j0];
    x1     = (j0 + 1 <= k.row_hi) ? column[j0+1] : '{0, 0};
    t_re   = 4096 * longint'(x0.re) + longint'(x1.re - x0.re) * mu;
    t_im   = 4096 * longint'(x0.im) + longint'(x1.im - x0.im) * mu;

    e      = msb_index(fs);
    mant   = fs << (24 - e);
    y      = recip(mant);
    weight = (longint'(fo) * y) >> (4 + e);
    u.re   = int'(rnd(wide_t'(t_re) * longint'(weight), 30));
    u.im   = int'(rnd(wide_t'(t_im) * longint'(weight), 30));

    phase  = (-((fs * k.rstep) << 9)) & 64'hFFFF_FFFF;
    sincos(phase, cos_v, sin_v);
    result.y = rotate(u, cos_v, sin_v, 0, sat_count);
    return result;
  endfunction

endpackage
