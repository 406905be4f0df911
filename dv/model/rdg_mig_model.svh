// =============================================================================
// rdg_mig_model.svh : bit-exact migration of one job
// =============================================================================

class rdg_mig_model;

  typedef bit [AXI_ADDR_W-1:0] addr_t;
  typedef bit [31:0] phase_t;

  typedef struct {
    longint re;
    longint im;
  } cint_t;

  // ---------------------------------------------------------------------------
  // Registers and descriptor fields of the job
  // ---------------------------------------------------------------------------
  // Set by the tests through the class handle, which the usage check does not follow
  /* verilator lint_off UNDRIVEN */
  int       pitch       = 5033;
  int       rate        = 19531;
  bit [9:0] sched[4]    = '{10'h3E0, 10'h3F8, 10'h3F8, 10'h3FC};
  int       out_exp;
  int       angle;
  int       sound_speed = 1540;
  int       rec_len     = REC_LEN_MIN;
  int       demod       = 16384;
  int       band_lo     = -64;
  int       band_hi     = 63;
  int       time_offset;
  bit       sinc;
  bit       sinc_en     = 1'b1;
  bit [63:0] ch_mask    = '1;
  bit [63:0] flagged;
  /* verilator lint_on UNDRIVEN */

  // ---------------------------------------------------------------------------
  // Per-job constants
  // ---------------------------------------------------------------------------
  int       log2_n;
  int       size_n;
  int       band_w;
  longint   d_step;
  longint   d_zero;
  phase_t   p1_inc;
  phase_t   p2_start0;
  phase_t   p2_start_step;
  phase_t   p2_start_jump;
  phase_t   p2_inc0;
  phase_t   p2_inc_step;
  phase_t   p2_inc_jump;
  longint   co;
  longint   sq;
  longint   bq;
  longint   f_base;
  int       rstep;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // Matrices are row-major: m1 is 64 x B, m2 is B x 128, m3 is 128 x N and
  // image is N x 128 (depth rows of pass 4 before the compounder)
  cint_t    m1   [];
  cint_t    m2   [];
  cint_t    m3   [];
  cint_t    image[];
  int       exp1 [];
  int       exp2 [];
  int       exp3 [];
  int       align_exp[4];
  int       fft_sat;
  int       steer_sat;
  int       stolt_sat;
  int       align_sat;
  int       image_peak;

  // Frame registers of the shadow, set by the tests through the class handle
  /* verilator lint_off UNDRIVEN */
  int       det_gain    = -1289;
  int       det_range   = 6550;
  int       cplx_shift;
  bit       compound_en = 1'b1;
  bit       pass4_empty;
  /* verilator lint_on UNDRIVEN */

  // Accumulator of the open frame and the images, N x 128 row-major
  longint   accum_re[];
  longint   accum_im[];
  byte unsigned bmode[];
  cint_t    cplx[];
  int       comp_sat;
  int       det_sat;
  static int log_table[256];

  // ---------------------------------------------------------------------------
  // Tables, computed from their formulas
  // ---------------------------------------------------------------------------
  static longint twiddle_cos[256];
  static longint twiddle_sin[256];
  static longint sine_table [256];
  static bit     tables_ready;

  function new();
    if (!tables_ready) build_tables();
  endfunction

  static function void build_tables();
    real two_pi = 2.0 * 3.14159265358979323846;
    real gain = 1.0 - (two_pi / 2048.0) * (two_pi / 2048.0) / 4.0;
    for (int k = 0; k < 256; k++) begin
      twiddle_cos[k] = longint'($floor(65536.0 * $cos(two_pi * k / 1024.0) + 0.5));
      twiddle_sin[k] = longint'($floor(65536.0 * $sin(two_pi * k / 1024.0) + 0.5));
    end
    for (int i = 0; i < 256; i++)
      sine_table[i] = longint'($floor(1048576.0 * gain * $sin(two_pi * (i + 0.5) / 1024.0) + 0.5));
    tables_ready = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Number operators
  // ---------------------------------------------------------------------------
  static function longint rnd(longint v, int k);
    if (k <= 0) return v;
    return (v + (64'sd1 <<< (k - 1))) >>> k;
  endfunction

  // Half to even, for every right shift of the FFT engine and the aligner
  static function longint rnd_even(longint v, int k);
    longint kept;
    bit     guard;
    bit     sticky;
    if (k <= 0) return v;
    kept   = v >>> k;
    guard  = v[k-1];
    sticky = (k > 1) && ((v & ((64'sd1 <<< (k - 1)) - 1)) != 0);
    return kept + longint'(guard && (sticky || kept[0]));
  endfunction

  static function longint sat(longint v, int width, ref int count);
    longint high = (64'sd1 <<< (width - 1)) - 1;
    longint low = -(64'sd1 <<< (width - 1));
    if (v > high) begin
      count++;
      return high;
    end
    if (v < low) begin
      count++;
      return low;
    end
    return v;
  endfunction

  static function int bits_of(longint v);
    longint m = (v < 0) ? -v - 1 : v;
    int b = 0;
    while (m != 0) begin
      b++;
      m = m >>> 1;
    end
    return b;
  endfunction

  static function int leading_one(longint v);
    int e = -1;
    for (int i = 0; i < 63; i++) if (v[i]) e = i;
    return e;
  endfunction

  static function int reverse_bits(int v, int width);
    int r = 0;
    for (int i = 0; i < width; i++) r = (r << 1) | ((v >> i) & 1);
    return r;
  endfunction

  static function int ones_below(bit [9:0] value, int width);
    int count = 0;
    for (int i = 0; i < width; i++) count += value[i];
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Sine and cosine of a 32-bit phase
  // ---------------------------------------------------------------------------
  // First-order expansion about the midpoint of one of 256 segments a quadrant
  static function void sincos(phase_t phase, output longint cos_out, output longint sin_out);
    int     quadrant = int'(phase[31:30]);
    int     i = int'(phase[29:22]);
    longint r = longint'(phase[21:6]) - 32768;
    longint c0;
    longint s0;
    longint e;
    case (quadrant)
      0: begin
        c0 = sine_table[255-i];
        s0 = sine_table[i];
      end
      1: begin
        c0 = -sine_table[i];
        s0 = sine_table[255-i];
      end
      2: begin
        c0 = -sine_table[255-i];
        s0 = -sine_table[i];
      end
      default: begin
        c0 = sine_table[i];
        s0 = -sine_table[255-i];
      end
    endcase
    e       = rnd(r * 25736, 14);
    sin_out = rnd((s0 <<< 24) + e * c0, 26);
    cos_out = rnd((c0 <<< 24) - e * s0, 26);
  endfunction

  static function cint_t rotate(cint_t x, phase_t phase, int half, ref int count);
    longint c;
    longint s;
    cint_t  y;
    sincos(phase, c, s);
    y.re = sat(rnd(x.re * c - x.im * s, 18 + half), 16, count);
    y.im = sat(rnd(x.re * s + x.im * c, 18 + half), 16, count);
    return y;
  endfunction

  // ---------------------------------------------------------------------------
  // FFT of one line: natural order in and out, stage by stage
  // ---------------------------------------------------------------------------
  static function void twiddle(int e, bit inverse, output longint wr, output longint wi);
    int       q = e / 256;
    bit [7:0] k = 8'(e % 256);
    case (q)
      0: begin
        wr = twiddle_cos[k];
        wi = -twiddle_sin[k];
      end
      1: begin
        wr = -twiddle_sin[k];
        wi = -twiddle_cos[k];
      end
      default: begin
        wr = -twiddle_cos[k];
        wi = twiddle_sin[k];
      end
    endcase
    if (inverse) wi = -wi;
  endfunction

  static function void fft(ref cint_t x[], input int n, input bit inverse, input bit [9:0] schedule,
                           ref int count);
    int    size = 1 << n;
    cint_t scrambled[];
    for (int s = 0; s < n; s++) begin
      int r = n - s;
      int h = 1 << (r - 1);
      int shift = int'(schedule[s]);

      // Butterflies
      for (int b = 0; b < size; b += 2 * h) begin
        for (int j = 0; j < h; j++) begin
          int    i0 = b + j;
          int    i1 = b + j + h;
          cint_t a = x[i0];
          cint_t c = x[i1];
          if (r % 2 == 1 && s > 0 && ((i1 >> r) & 1) == 1) begin
            cint_t rotated;
            rotated.re = inverse ? -c.im : c.im;
            rotated.im = inverse ? c.re : -c.re;
            c = rotated;
          end
          x[i0].re = sat(rnd_even(a.re + c.re, shift), DATA_W, count);
          x[i0].im = sat(rnd_even(a.im + c.im, shift), DATA_W, count);
          x[i1].re = sat(rnd_even(a.re - c.re, shift), DATA_W, count);
          x[i1].im = sat(rnd_even(a.im - c.im, shift), DATA_W, count);
        end
      end

      // Twiddle multiplication
      if (r % 2 == 1 && r >= 3) begin
        for (int i = 0; i < size; i++) begin
          int     n3 = i % (1 << (r - 1));
          int     k1 = (i >> r) & 1;
          int     k2 = (i >> (r - 1)) & 1;
          int     e = n3 * (k1 + 2 * k2) * (1 << (9 - r));
          longint wr;
          longint wi;
          cint_t  y;
          twiddle(e, inverse, wr, wi);
          y.re = sat(rnd_even(x[i].re * wr - x[i].im * wi, 16), DATA_W, count);
          y.im = sat(rnd_even(x[i].re * wi + x[i].im * wr, 16), DATA_W, count);
          x[i] = y;
        end
      end
    end

    // Bin k sits at index rev(k)
    scrambled = x;
    for (int k = 0; k < size; k++) x[k] = scrambled[reverse_bits(k, n)];
  endfunction

  // ---------------------------------------------------------------------------
  // Output buffer: normalization of passes 1 to 3, returns the line exponent
  // ---------------------------------------------------------------------------
  static function int normalize(ref cint_t x[], input int fill, input int common, input int shifts,
                                ref int count);
    int width = 0;
    int shift;
    foreach (x[i]) begin
      width = (bits_of(x[i].re) > width) ? bits_of(x[i].re) : width;
      width = (bits_of(x[i].im) > width) ? bits_of(x[i].im) : width;
    end
    shift = fill - 1 - width;
    foreach (x[i]) begin
      if (shift >= 0) begin
        x[i].re = x[i].re <<< shift;
        x[i].im = x[i].im <<< shift;
      end else begin
        x[i].re = sat(rnd_even(x[i].re, -shift), SAMPLE_W, count);
        x[i].im = sat(rnd_even(x[i].im, -shift), SAMPLE_W, count);
      end
    end
    begin
      int unused = 0;
      return int'(sat(longint'(common) + longint'(shifts) - longint'(shift), EXP_W, unused));
    end
  endfunction

  // Input alignment to the common exponent of the pass
  static function cint_t align(cint_t v, int common, int line_exp);
    int    shift = (common - line_exp > 16) ? 16 : common - line_exp;
    cint_t y;
    y.re = rnd_even(v.re, shift);
    y.im = rnd_even(v.im, shift);
    return y;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-job constants
  // ---------------------------------------------------------------------------
  // Pass 1 halves every line in its rotation but starts from exponent 0, so
  // every exponent after it is one below the scale of the record
  localparam int PASS1_EXP = 0;

  // Taylor coefficients of the angle's cosine and sine
  localparam longint COS_C1 = 64'sd43406979202188;
  localparam longint COS_C2 = 64'sd35700809414326;
  localparam longint COS_C3 = 64'sd23490191047872;
  localparam longint COS_C4 = 64'sd33119841849787;
  localparam longint SIN_T0 = 64'sd27633741218861;
  localparam longint SIN_T1 = 64'sd22727841162686;
  localparam longint SIN_T2 = 64'sd22431480116651;
  localparam longint SIN_T3 = 64'sd21084746179262;
  localparam longint SIN_T4 = 64'sd23122011520744;

  // Signed product floored by a right shift, formed on 128 bits
  static function longint mul_shift(longint x, longint y, int shift);
    logic signed [127:0] product = 128'(x) * 128'(y);
    return longint'(product >>> shift);
  endfunction

  // Cosine and sine of the angle, 26 fractional bits, Horner steps in ANGLE^2
  static function void angle_sincos(longint angle_code, output longint cs, output longint sn);
    longint w = angle_code * angle_code;
    longint h;
    h  = COS_C3 - mul_shift(w, COS_C4, 33);
    h  = COS_C2 - mul_shift(w, h, 31);
    h  = COS_C1 - mul_shift(w, h, 30);
    cs = (64'sd1 <<< 26) - mul_shift(w, h, 47);
    h  = SIN_T3 - mul_shift(w, SIN_T4, 33);
    h  = SIN_T2 - mul_shift(w, h, 32);
    h  = SIN_T1 - mul_shift(w, h, 31);
    h  = SIN_T0 - mul_shift(w, h, 29);
    sn = mul_shift(h, angle_code, 32);
  endfunction

  static function void rcp(longint x, output longint y, output int e);
    longint mant;
    e    = leading_one(x);
    mant = (e <= 24) ? x <<< (24 - e) : x >>> (e - 24);
    y    = (64'sd1 <<< 49) / mant;
  endfunction

  static function int axial_log2(int len);
    int n = LOG2_N_MIN;
    while ((1 << n) < len) n++;
    return n;
  endfunction

  function void job_constants();
    longint cs;
    longint sn;
    longint pr;
    longint yc, yr;
    int     ec, er;
    longint rho;
    longint gd;
    longint fb;
    longint bm;
    longint xref = (angle < 0) ? 63 : 0;
    int     n;

    log2_n = axial_log2(rec_len);
    size_n = 1 << log2_n;
    n      = log2_n;
    band_w = band_hi - band_lo + 1;

    // Steering delay per channel and advance of channel 0, 34 fractional bits
    angle_sincos(longint'(angle), cs, sn);
    pr     = longint'(pitch) * longint'(rate);
    rcp(longint'(sound_speed), yc, ec);
    rho    = (pr * yc) >>> (9 + ec);
    d_step = (rho * sn) >>> 24;
    d_zero = (longint'(rec_len) <<< 33) + (longint'(time_offset) <<< 28) - xref * d_step;

    // Pass-1 half-bin step and pass-2 ramps. FB is 2^13 F2(BAND_LO) and BM is
    // 1 - B. Only the low 64 bits of the products are kept, which hold every
    // bit of a phase modulo 2^32.
    fb            = (longint'(demod) <<< n) + (longint'(band_lo) <<< 13);
    bm            = longint'(band_lo - band_hi);
    p1_inc        = phase_t'((64'sd1 <<< 32) - (64'sd1 <<< (31 - n)));
    p2_inc0       = phase_t'((fb * d_step) >>> (n + 16));
    p2_start0     = phase_t'((fb * d_zero) >>> (n + 16));
    p2_inc_jump   = phase_t'((bm * d_step) >>> (n + 3));
    p2_start_jump = phase_t'((bm * d_zero) >>> (n + 3));
    p2_inc_step   = phase_t'(d_step >>> (n + 2));
    p2_start_step = phase_t'(d_zero >>> (n + 2));
    gd            = 2 * longint'(demod) - 16384;
    f_base        = (gd <<< n) >>> 7;

    // Stolt constants: cos, N sin / (256 rho) and (N / (256 rho))^2
    rcp(rho, yr, er);
    bq    = (yr * yr) >>> (2 * er - 2 * n - 22);
    sq    = (yr * sn) >>> (er - n - 5);
    co    = cs >>> 2;
    rstep = rec_len << (10 - n);
  endfunction

  // 2N-grid bin of pass-2 line c, the half-grids stored one after the other
  function int line_bin(int c);
    return (c < band_w / 2) ? band_lo + 2 * c : band_lo + 2 * (c - band_w / 2) + 1;
  endfunction

  // Pass-2 steering phase of line c at channel p, the NCO ramp of the line
  function phase_t pass2_phase(int c, int p);
    bit     odd = c >= band_w / 2;
    phase_t start = p2_start0 + phase_t'(c) * p2_start_step + (odd ? p2_start_jump : '0);
    phase_t inc = p2_inc0 + phase_t'(c) * p2_inc_step + (odd ? p2_inc_jump : '0);
    return start + phase_t'(p) * inc;
  endfunction

  // Pass-1 rotation of sample q of line l, -q / 2N turns on the odd half-grid
  function phase_t pass1_phase(int l, int q);
    return (l >= NUM_CH) ? phase_t'(q) * p1_inc : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Kaiser-windowed sinc weights, 14 fractional bits, each row summing to 2^14
  // ---------------------------------------------------------------------------
  localparam int SINC_TAPS = 6;
  localparam int SINC_ROWS = 128;

  static int sinc_table[SINC_ROWS][SINC_TAPS];

  static function real bessel_i0(real x);
    real term = 1.0;
    real sum = 1.0;
    for (int k = 1; k < 40; k++) begin
      term = term * (x / (2.0 * k)) * (x / (2.0 * k));
      sum += term;
    end
    return sum;
  endfunction

  static function void build_sinc_table();
    real pi = 3.14159265358979323846;
    for (int p = 0; p < SINC_ROWS; p++) begin
      real w[SINC_TAPS];
      real total = 0.0;
      int  sum = 0;
      int  largest = 0;
      for (int t = 0; t < SINC_TAPS; t++) begin
        real d = real'(t - 2) - (p + 0.5) / 256.0;
        w[t] = $sin(pi * d) / (pi * d) * bessel_i0(5.0 * $sqrt(1.0 - (d / 3.0) * (d / 3.0))) / bessel_i0(5.0);
        total += w[t];
      end
      for (int t = 0; t < SINC_TAPS; t++) begin
        sinc_table[p][t] = int'($floor(16384.0 * w[t] / total + 0.5));
        sum += sinc_table[p][t];
        if ((w[t] < 0.0 ? -w[t] : w[t]) > (w[largest] < 0.0 ? -w[largest] : w[largest])) largest = t;
      end
      sinc_table[p][largest] += 16384 - sum;
    end
  endfunction

  // Weight of row r0 - 2 + tap at fraction mu, the upper half mirrored
  static function longint sinc_weight(longint mu, int tap);
    int row = int'(mu >>> 4);
    return (row < SINC_ROWS) ? longint'(sinc_table[row][tap]) : longint'(sinc_table[255-row][SINC_TAPS-1-tap]);
  endfunction

  // ---------------------------------------------------------------------------
  // Stolt interpolation of one column (kx index m), aligned input in 2N-grid
  // order from BAND_LO, so column[s] is bin BAND_LO + s
  // ---------------------------------------------------------------------------
  // Largest source frequency, taken where the quotient leaves 25 bits
  localparam longint FS_TOP = (64'sd1 <<< 25) - 1;

  typedef struct {
    longint fo;
    longint den;
    longint fs;
    longint wn;
    longint js;
  } source_t;

  // Output frequency, mapping denominator, source frequency (12 fractional
  // bits), weight numerator and source row (12 fractional bits) of bin k
  function source_t source(int k, int m);
    source_t             s;
    longint              num;
    logic signed [127:0] quotient;
    s.fo  = f_base + 256 * longint'(k);
    num   = 256 * s.fo * s.fo + longint'(m * m) * bq;
    s.den = s.fo * co + longint'(m) * sq;
    if (s.den > 0 && num < 32 * s.den) begin
      quotient = (128'(num) <<< 20) / 128'(s.den);
      s.fs     = longint'(quotient);
    end else begin
      s.fs = FS_TOP;
    end
    s.wn = (s.fo <<< 29) - co * (s.fs + 1);
    s.js = 2 * s.fs + 1 - 32 * f_base - (longint'(size_n + band_lo) <<< 12);
    return s;
  endfunction

  // Source row of output bin k, 12 fractional bits, half a unit of Fs above
  // the truncated quotient
  function longint source_index(int k, int m);
    source_t s = source(k, m);
    return s.js;
  endfunction

  // State of a bin: 0 valid, 1 evanescent, 2 source off the band window
  function int source_state(source_t s);
    if (s.fo <= 0 || s.den <= 0 || s.wn < 0) return 1;
    if ((s.js >>> 12) < 0 || (s.js >>> 12) >= longint'(band_w)) return 2;
    return 0;
  endfunction

  function int bin_state(int k, int m);
    return source_state(source(k, m));
  endfunction

  // Obliquity weight of a valid bin, 17 fractional bits. DEN and WN share
  // the normalization shift of the reciprocal.
  static function longint obliquity(longint den, longint wn);
    int     e = leading_one(den);
    longint mant = (e <= 24) ? den <<< (24 - e) : den >>> (e - 24);
    longint scaled = (e <= 24) ? wn <<< (24 - e) : wn >>> (e - 24);
    longint y = (64'sd1 <<< 49) / mant;
    return (scaled * y) >>> 36;
  endfunction

  function void stolt_column(ref cint_t column[], input int m, ref cint_t out[]);
    out = new[size_n];
    for (int k = 0; k < size_n; k++) begin
      source_t s = source(k, m);
      longint  j0 = s.js >>> 12;
      longint  mu = s.js - (j0 <<< 12);
      longint  w;
      cint_t   t;
      cint_t   u;
      phase_t  pr;
      out[k].re = 0;
      out[k].im = 0;
      if (source_state(s) != 0) continue;
      w = obliquity(s.den, s.wn);

      // Interpolation with weights of 14 fractional bits
      t.re = 0;
      t.im = 0;
      for (int tap = 0; tap < (sinc ? SINC_TAPS : 2); tap++) begin
        longint row = sinc ? j0 + tap - 2 : j0 + tap;
        longint weight = sinc ? sinc_weight(mu, tap) : ((tap == 0) ? 4 * (4096 - mu) : 4 * mu);
        if (row < 0 || row >= longint'(band_w)) continue;
        t.re += weight * column[row].re;
        t.im += weight * column[row].im;
      end
      u.re = rnd(t.re * w, 32);
      u.im = rnd(t.im * w, 32);

      // Centring phase at the source frequency of js, half a unit of Fs up
      pr     = phase_t'(-(((2 * s.fs + 1) * longint'(rstep)) <<< 8));
      out[k] = rotate(u, pr, 0, stolt_sat);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // The four passes
  // ---------------------------------------------------------------------------
  function void run(cplx16_t record[NUM_CH][$]);
    int     lat = LAT_SIZE;
    int     n;
    int     size;
    int     shifts;
    cint_t  line[];
    cint_t  out[];
    int     width;

    job_constants();
    if (sinc_table[0][2] == 0) build_sinc_table();
    if (sine_table[255] == 0) build_tables();
    n         = log2_n;
    size      = size_n;
    fft_sat   = 0;
    steer_sat = 0;
    stolt_sat = 0;
    align_sat = 0;
    comp_sat  = 0;
    det_sat   = 0;
    m1        = new[NUM_CH * band_w];
    m2        = new[band_w * lat];
    m3        = new[lat * size];
    image     = new[size * lat];
    exp1      = new[2 * NUM_CH];
    exp2      = new[band_w];
    exp3      = new[lat];

    // Pass 1: axial FFT per channel and half-grid, band window out
    shifts = ones_below(sched[0], n);
    for (int l = 0; l < 2 * NUM_CH; l++) begin
      int x = l % NUM_CH;
      int h = l / NUM_CH;
      line = new[size];
      for (int q = 0; q < size; q++) begin
        line[q].re = (q < rec_len) ? longint'(record[x][q].re) : 0;
        line[q].im = (q < rec_len) ? longint'(record[x][q].im) : 0;
        if (h == 1) begin
          line[q] = rotate(line[q], pass1_phase(l, q), 1, steer_sat);
        end else begin
          line[q].re = rnd(line[q].re, 1);
          line[q].im = rnd(line[q].im, 1);
        end
      end
      fft(line, n, 1'b0, sched[0], fft_sat);

      // Only the band bins are read out, and only they set the line width
      out = new[band_w / 2];
      foreach (out[c]) out[c] = line[(band_lo/2+c)&(size-1)];
      exp1[l] = normalize(out, 15, PASS1_EXP, shifts, fft_sat);
      foreach (out[c]) m1[x*band_w+h*band_w/2+c] = out[c];
    end
    align_exp[0] = PASS1_EXP;

    // Pass 2: lateral FFT per source bin, steering in, aperture padded to 128
    align_exp[1] = exp1[0];
    foreach (exp1[l]) if (exp1[l] > align_exp[1]) align_exp[1] = exp1[l];
    shifts = ones_below(sched[1], LOG2_LAT);
    for (int c = 0; c < band_w; c++) begin
      int h = (c < band_w / 2) ? 0 : 1;
      line = new[lat];
      for (int p = 0; p < lat; p++) begin
        line[p].re = 0;
        line[p].im = 0;
        if (p < NUM_CH && ch_mask[p]) line[p] = align(m1[p*band_w+c], align_exp[1], exp1[p+NUM_CH*h]);
      end
      if (rdg_health_model::BUILT) rdg_health_model::repair(line, ch_mask & ~flagged);
      for (int p = 0; p < NUM_CH; p++) line[p] = rotate(line[p], pass2_phase(c, p), 0, steer_sat);
      fft(line, LOG2_LAT, 1'b0, sched[1], fft_sat);
      exp2[c] = normalize(line, 16, align_exp[1], shifts, fft_sat);
      for (int q = 0; q < lat; q++) m2[c*lat+q] = line[q];
    end

    // Pass 3: Stolt interpolation, inverse axial FFT, (-1)^n sign
    align_exp[2] = exp2[0];
    foreach (exp2[c]) if (exp2[c] > align_exp[2]) align_exp[2] = exp2[c];
    shifts = ones_below(sched[2], n);
    for (int q = 0; q < lat; q++) begin
      int m = (q < lat / 2) ? q : q - lat;
      line = new[band_w];
      for (int c = 0; c < band_w; c++) line[line_bin(c)-band_lo] = align(m2[c*lat+q], align_exp[2], exp2[c]);
      stolt_column(line, m, out);
      fft(out, n, 1'b1, sched[2], fft_sat);
      exp3[q] = normalize(out, 16, align_exp[2], shifts, fft_sat);
      for (int z = 0; z < size; z++) begin
        if (z % 2 == 1) begin
          out[z].re = sat(-out[z].re, SAMPLE_W, stolt_sat);
          out[z].im = sat(-out[z].im, SAMPLE_W, stolt_sat);
        end
        m3[q*size+z] = out[z];
      end
    end

    // Pass 4: halving, inverse lateral FFT, alignment to OUT_EXP
    align_exp[3] = exp3[0];
    foreach (exp3[q]) if (exp3[q] > align_exp[3]) align_exp[3] = exp3[q];
    if (pass4_empty) return;
    shifts     = ones_below(sched[3], LOG2_LAT);
    image_peak = 0;
    for (int z = 0; z < size; z++) begin
      int d = out_exp - (align_exp[3] + shifts);
      line = new[lat];
      for (int q = 0; q < lat; q++) begin
        line[q]    = align(m3[q*size+z], align_exp[3], exp3[q]);
        line[q].re = rnd(line[q].re, 1);
        line[q].im = rnd(line[q].im, 1);
      end
      fft(line, LOG2_LAT, 1'b1, sched[3], fft_sat);
      for (int x = 0; x < lat; x++) begin
        cint_t v = line[x];
        if (d >= 0) begin
          v.re = sat(rnd_even(v.re, d), SAMPLE_W, align_sat);
          v.im = sat(rnd_even(v.im, d), SAMPLE_W, align_sat);
        end else begin
          // A row component is below 2^17, so any shift past 17 saturates
          // the same way and the product stays within 64 bits
          v.re = sat(v.re <<< ((-d > 20) ? 20 : -d), SAMPLE_W, align_sat);
          v.im = sat(v.im <<< ((-d > 20) ? 20 : -d), SAMPLE_W, align_sat);
        end
        image[z*lat+x] = v;
        width = bits_of(v.re) > bits_of(v.im) ? bits_of(v.re) : bits_of(v.im);
        if (width > image_peak) image_peak = width;
      end
    end
  endfunction

  // Exponent of the pass-4 rows before alignment
  function int pass4_exponent();
    return align_exp[3] + ones_below(sched[3], LOG2_LAT);
  endfunction

  // Sets out_exp so that the image peak fills 15 bits. The first run keeps
  // two bits of headroom, which an 18-bit row cannot exceed after alignment.
  function void pick_out_exp(cplx16_t record[NUM_CH][$]);
    bit empty = pass4_empty;
    pass4_empty = 1'b0;
    out_exp = 127;
    run(record);
    out_exp = pass4_exponent() + 2;
    run(record);
    out_exp = out_exp + image_peak - 15;
    pass4_empty = empty;
  endfunction

  function int saturations();
    return fft_sat + steer_sat + stolt_sat + align_sat + comp_sat + det_sat;
  endfunction

  // ---------------------------------------------------------------------------
  // Compounder and detector
  // ---------------------------------------------------------------------------

  static function void build_log_table();
    for (int j = 0; j < 256; j++)
      log_table[j] = int'($floor(256.0 * $ln(1.0 + (2.0 * j + 1.0) / 512.0) / $ln(2.0) + 0.5));
  endfunction

  // Level D = 256 log2 |(re, im)| of section 5 of the compounder arithmetic
  static function int level(longint re, longint im);
    longint mag_re = (re < 0) ? -re : re;
    longint mag_im = (im < 0) ? -im : im;
    longint larger = (mag_re > mag_im) ? mag_re : mag_im;
    longint smaller = (mag_re > mag_im) ? mag_im : mag_re;
    int     zeros;
    int     e;
    int     q;
    longint x;
    longint y;
    bit [7:0] j;
    if (larger == 0) larger = 1;
    zeros = 31 - leading_one(larger);
    e     = 12 - zeros;
    x     = 4 * ((larger <<< zeros) >>> 12);
    y     = 4 * ((smaller <<< zeros) >>> 12);
    for (int i = 0; i < 12; i++) begin
      longint x_next = (y >= 0) ? x + (y >>> i) : x - (y >>> i);
      longint y_next = (y >= 0) ? y - (x >>> i) : y + (x >>> i);
      x = x_next;
      y = y_next;
    end
    q = leading_one(x);
    j = 8'((x >>> (q - 8)) - 256);
    return 256 * (q - 2 + e) + log_table[j] - 184;
  endfunction

  function byte unsigned pixel(longint re, longint im);
    longint t = longint'(level(re, im)) + longint'(det_gain);
    longint u = (t * longint'(det_range) + 32768) >>> 16;
    if (u < 0 || u > 255) det_sat++;
    return byte'((u < 0) ? 0 : ((u > 255) ? 255 : u));
  endfunction

  // One angle through the compounder, in its place in the frame
  function void compound(bit first, bit last, bit bmode_en, bit cplx_en);
    int pixels = size_n * LAT_SIZE;
    if (log_table[255] == 0) build_log_table();
    comp_sat = 0;
    det_sat  = 0;
    if (pass4_empty) begin
      bmode = new[0];
      cplx  = new[0];
      return;
    end

    // Without the compounder every angle writes its pass-4 rows unchanged
    if (!compound_en) begin
      bmode = new[0];
      cplx  = new[cplx_en ? pixels : 0];
      foreach (cplx[i]) cplx[i] = image[i];
      return;
    end

    if (first) begin
      accum_re = new[pixels];
      accum_im = new[pixels];
    end
    bmode = new[bmode_en && last ? pixels : 0];
    cplx  = new[cplx_en && last ? pixels : 0];
    for (int i = 0; i < pixels; i++) begin
      longint s_re = first ? image[i].re : sat(accum_re[i] + image[i].re, ACC_W, comp_sat);
      longint s_im = first ? image[i].im : sat(accum_im[i] + image[i].im, ACC_W, comp_sat);
      accum_re[i] = s_re;
      accum_im[i] = s_im;
      if (last && bmode_en) bmode[i] = pixel(s_re, s_im);
      if (last && cplx_en) begin
        cplx[i].re = sat(rnd(s_re, cplx_shift), SAMPLE_W, det_sat);
        cplx[i].im = sat(rnd(s_im, cplx_shift), SAMPLE_W, det_sat);
      end
    end
  endfunction

  // Sets every accumulator pixel to the same value in the model and in
  // memory, for a later angle of the frame to add to
  function void preset_accum(rdg_axi_mem mem, addr_t base, longint re, longint im);
    for (int z = 0; z < size_n; z++)
      for (int x = 0; x < LAT_SIZE; x++) begin
        int    offset = ((z / 4) * LAT_SIZE + x) * 32 + (z % 4) * 8;
        addr_t addr = base + addr_t'(offset);
        accum_re[z*LAT_SIZE+x] = re;
        accum_im[z*LAT_SIZE+x] = im;
        mem.poke32(addr, 32'(re));
        mem.poke32(addr + 4, 32'(im));
      end
  endfunction

  function void expect_accum(rdg_scoreboard sb, addr_t base);
    for (int z = 0; z < size_n; z++)
      for (int x = 0; x < LAT_SIZE; x++) begin
        int    offset = ((z / 4) * LAT_SIZE + x) * 32 + (z % 4) * 8;
        addr_t addr = base + addr_t'(offset);
        sb.expect_word_later(addr, 32'(accum_re[z*LAT_SIZE+x]));
        sb.expect_word_later(addr + 4, 32'(accum_im[z*LAT_SIZE+x]));
      end
  endfunction

  function void expect_images(rdg_scoreboard sb, addr_t bmode_base, addr_t cplx_base);
    for (int i = 0; i < bmode.size(); i += 4) begin
      addr_t addr = bmode_base + addr_t'(i);
      sb.expect_word_later(addr, {bmode[i+3], bmode[i+2], bmode[i+1], bmode[i]});
    end
    foreach (cplx[i]) sb.expect_word_later(cplx_base + addr_t'(4 * i), pack(cplx[i]));
  endfunction

  // ---------------------------------------------------------------------------
  // Job fields and expected scratch matrices
  // ---------------------------------------------------------------------------
  function void set_job(rdg_job_model::desc_t desc);
    angle       = int'(desc.angle);
    sound_speed = int'(desc.sound_speed);
    rec_len     = int'(desc.rec_len);
    demod       = int'(desc.demod);
    band_lo     = int'(desc.band_lo);
    band_hi     = int'(desc.band_hi);
    time_offset = int'(desc.time_offset);
    sinc        = desc.sinc && sinc_en;
    ch_mask     = desc.ch_mask;
    // A job that writes nothing in pass 4 leaves the pass empty
    pass4_empty = compound_en ? (desc.last && !desc.bmode_en && !desc.cplx_en) : !desc.cplx_en;
  endfunction

  // M1 and M3 share SCRATCH_A, so every word is queued behind earlier ones
  function void expect_scratch(rdg_scoreboard sb, addr_t scratch_a, addr_t scratch_b);
    expect_matrix(sb, scratch_a, m1, NUM_CH, band_w, 1'b1);
    expect_matrix(sb, scratch_b, m2, band_w, LAT_SIZE, 1'b1);
    expect_matrix(sb, scratch_a, m3, LAT_SIZE, size_n, 1'b1);
  endfunction

  // ---------------------------------------------------------------------------
  // Memory image in the tile format
  // ---------------------------------------------------------------------------
  static function addr_t tile_addr(addr_t base, int row, int col, int cols);
    int tile = (row / TILE_DIM) * (cols / TILE_DIM) + col / TILE_DIM;
    int offset = tile * TILE_BYTES + 64 * (row % TILE_DIM) + 4 * (col % TILE_DIM);
    return base + addr_t'(offset);
  endfunction

  static function bit [31:0] pack(cint_t v);
    return {16'(v.im), 16'(v.re)};
  endfunction

  // later = 1 queues the words behind an earlier expectation at the same address
  static function void expect_matrix(rdg_scoreboard sb, addr_t base, ref cint_t m[], input int rows,
                                     input int cols, input bit later);
    for (int r = 0; r < rows; r++)
      for (int c = 0; c < cols; c++) begin
        addr_t addr = tile_addr(base, r, c, cols);
        if (later) sb.expect_word_later(addr, pack(m[r*cols+c]));
        else sb.expect_word(addr, pack(m[r*cols+c]));
      end
  endfunction

endclass
