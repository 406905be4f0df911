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
  bit [9:0] sched[4]    = '{10'h3FE, 10'h3FE, 10'h3FE, 10'h3FE};
  int       out_exp;
  int       angle;
  int       sound_speed = 1540;
  int       rec_len     = REC_LEN_MIN;
  int       demod       = 16384;
  int       band_lo     = -32;
  int       band_hi     = 31;
  bit [63:0] ch_mask    = '1;
  bit [63:0] flagged;
  /* verilator lint_on UNDRIVEN */

  // ---------------------------------------------------------------------------
  // Per-job constants
  // ---------------------------------------------------------------------------
  int       log2_n;
  int       size_n;
  phase_t   p1_start0;
  phase_t   p1_start_step;
  phase_t   p1_inc0;
  phase_t   p1_inc_step;
  phase_t   p4_slope;
  longint   a_const;
  longint   b_factor;
  longint   f_base;
  int       row_lo;
  int       row_hi;
  int       rstep;

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // Matrices are row-major: m1 is 64 x N, m2 is N x 128, m3 is 128 x N and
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
  static longint sine_table [1025];
  static bit     tables_ready;

  function new();
    if (!tables_ready) build_tables();
  endfunction

  static function void build_tables();
    real two_pi = 2.0 * 3.14159265358979323846;
    for (int k = 0; k < 256; k++) begin
      twiddle_cos[k] = longint'($floor(65536.0 * $cos(two_pi * k / 1024.0) + 0.5));
      twiddle_sin[k] = longint'($floor(65536.0 * $sin(two_pi * k / 1024.0) + 0.5));
    end
    for (int i = 0; i <= 1024; i++)
      sine_table[i] = longint'($floor(262144.0 * $sin(two_pi * i / 4096.0) + 0.5));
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

  static function longint isqrt(longint v);
    longint root = 0;
    longint bit_value = 64'sd1 <<< 60;
    while (bit_value > v) bit_value = bit_value >>> 2;
    while (bit_value != 0) begin
      if (v >= root + bit_value) begin
        v    = v - (root + bit_value);
        root = (root >>> 1) + bit_value;
      end else begin
        root = root >>> 1;
      end
      bit_value = bit_value >>> 2;
    end
    return root;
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
  static function void sincos(phase_t phase, output longint cos_out, output longint sin_out);
    bit [23:0] u = 24'(phase >> 8) + 24'd2048;
    int        index = int'(u[23:12]);
    longint    residual = longint'(u[11:0]) - 2048;
    int        quadrant = index >> 10;
    int        j = index % 1024;
    longint    c0;
    longint    s0;
    longint    e;
    case (quadrant)
      0: begin
        c0 = sine_table[1024-j];
        s0 = sine_table[j];
      end
      1: begin
        c0 = -sine_table[j];
        s0 = sine_table[1024-j];
      end
      2: begin
        c0 = -sine_table[1024-j];
        s0 = -sine_table[j];
      end
      default: begin
        c0 = sine_table[j];
        s0 = -sine_table[1024-j];
      end
    endcase
    e       = rnd(residual * 25736, 12);
    sin_out = s0 + rnd(e * c0, 24);
    cos_out = c0 - rnd(e * s0, 24);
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
    longint yc, yu, yv, yg, yr;
    int     ec, eu, ev, eg, er;
    longint rho;
    longint d;
    longint d0;
    longint gd;
    longint u_val;
    longint v_val;
    longint g_val;
    longint t1, t2, t3;
    longint xref = (angle < 0) ? 63 : 0;
    int     n;

    log2_n = axial_log2(rec_len);
    size_n = 1 << log2_n;
    n      = log2_n;

    sincos(phase_t'(longint'(angle) <<< 16), cs, sn);
    pr  = longint'(pitch) * longint'(rate);
    rcp(longint'(sound_speed), yc, ec);
    rho = (pr * yc) >>> (9 + ec);
    d   = (rho * sn) >>> 16;
    d0  = (longint'(rec_len) <<< 33) - xref * d;
    gd  = 2 * longint'(demod) - 16384;
    p1_inc_step   = phase_t'(d >>> (n + 2));
    p1_inc0       = phase_t'(d0 >>> (n + 2));
    p1_start_step = phase_t'((gd * d) >>> 17);
    p1_start0     = phase_t'((gd * d0) >>> 17);
    u_val = (64'sd1 <<< 18) + cs + ((sn * sn) >>> 18);
    rcp(u_val, yu, eu);
    v_val = (64'sd1 <<< 18) + cs;
    rcp(v_val, yv, ev);
    g_val = (64'sd1 <<< 19) - cs;
    rcp(g_val, yg, eg);
    rcp(rho, yr, er);
    t1       = (yv * yv) >>> 24;
    a_const  = (g_val * t1) >>> (2 * ev - 18);
    t2       = (yr * yr) >>> 25;
    b_factor = (yu * t2) >>> (2 * er + eu - 2 * n - 42);
    t3       = (yr * yg) >>> 25;
    p4_slope = phase_t'((sn * t3) >>> (er + eg - 31));
    f_base   = (gd <<< n) >>> 7;
    row_lo   = band_lo + (1 << (n - 1));
    row_hi   = band_hi + (1 << (n - 1));
    rstep    = rec_len << (10 - n);
  endfunction

  // ---------------------------------------------------------------------------
  // Stolt interpolation of one column (kx index m), aligned input in column
  // ---------------------------------------------------------------------------
  function void stolt_column(ref cint_t column[], input int m, ref cint_t out[]);
    out = new[size_n];
    for (int k = 0; k < size_n; k++) begin
      longint fo = f_base + 256 * longint'(k);
      // The product is formed wide, and in range its upper half is zero
      /* verilator lint_off UNUSEDSIGNAL */
      logic signed [127:0] wide = (128'(a_const) * 128'(fo) * 128'(fo)) >>> 16;
      /* verilator lint_on UNUSEDSIGNAL */
      longint r_val = longint'(wide) + longint'(m * m) * b_factor;
      longint fs = isqrt(r_val);
      longint js = fs - 16 * f_base;
      longint j0 = js >>> 12;
      longint mu = js - (j0 <<< 12);
      longint y;
      longint w;
      int     e;
      cint_t  x0;
      cint_t  x1;
      cint_t  u;
      phase_t pr;
      out[k].re = 0;
      out[k].im = 0;
      if (fo <= 0 || j0 < longint'(row_lo) || j0 > longint'(row_hi)) continue;

      // Obliquity
      e = leading_one(fs);
      y = (64'sd1 <<< 49) / (fs <<< (24 - e));
      w = (fo * y) >>> (4 + e);

      // Linear interpolation
      x0 = column[j0];
      if (j0 + 1 > longint'(row_hi)) begin
        x1.re = 0;
        x1.im = 0;
      end else begin
        x1 = column[j0+1];
      end
      u.re = rnd((4096 * x0.re + (x1.re - x0.re) * mu) * w, 30);
      u.im = rnd((4096 * x0.im + (x1.im - x0.im) * mu) * w, 30);

      // Centring phase
      pr     = phase_t'(-((fs * longint'(rstep)) <<< 9));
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
    n         = log2_n;
    size      = size_n;
    fft_sat   = 0;
    steer_sat = 0;
    stolt_sat = 0;
    align_sat = 0;
    comp_sat  = 0;
    det_sat   = 0;
    m1        = new[NUM_CH * size];
    m2        = new[size * lat];
    m3        = new[lat * size];
    image     = new[size * lat];
    exp1      = new[NUM_CH];
    exp2      = new[size];
    exp3      = new[lat];

    // Pass 1: axial FFT per channel, pass-1 offset, steering ramp and band window
    shifts = ones_below(sched[0], n);
    for (int x = 0; x < NUM_CH; x++) begin
      line = new[size];
      for (int p = 0; p < size; p++) begin
        line[p].re = (p < rec_len) ? longint'(record[x][p].re) : 0;
        line[p].im = (p < rec_len) ? longint'(record[x][p].im) : 0;
      end
      fft(line, n, 1'b0, sched[0], fft_sat);
      exp1[x] = normalize(line, 15, 0, shifts, fft_sat);
      for (int k = 0; k < size; k++) begin
        cint_t  v = line[(k+size/2)%size];
        phase_t start = p1_start0 + phase_t'(x) * p1_start_step;
        phase_t inc = p1_inc0 + phase_t'(x) * p1_inc_step;
        if (k < row_lo || k > row_hi) begin
          m1[x*size+k].re = 0;
          m1[x*size+k].im = 0;
        end else begin
          m1[x*size+k] = rotate(v, start + phase_t'(k) * inc, 0, steer_sat);
        end
      end
    end
    align_exp[0] = 0;

    // Pass 2: lateral FFT per frequency row, aperture padded to 128
    align_exp[1] = exp1[0];
    foreach (exp1[x]) if (exp1[x] > align_exp[1]) align_exp[1] = exp1[x];
    shifts = ones_below(sched[1], LOG2_LAT);
    for (int k = 0; k < size; k++) begin
      line = new[lat];
      for (int p = 0; p < lat; p++) begin
        line[p].re = 0;
        line[p].im = 0;
        if (p < NUM_CH && ch_mask[p]) line[p] = align(m1[p*size+k], align_exp[1], exp1[p]);
      end
      if (rdg_health_model::BUILT) rdg_health_model::repair(line, ch_mask & ~flagged);
      fft(line, LOG2_LAT, 1'b0, sched[1], fft_sat);
      exp2[k] = normalize(line, 16, align_exp[1], shifts, fft_sat);
      for (int q = 0; q < lat; q++) m2[k*lat+q] = line[q];
    end

    // Pass 3: Stolt interpolation, inverse axial FFT, (-1)^n sign
    align_exp[2] = exp2[0];
    foreach (exp2[k]) if (exp2[k] > align_exp[2]) align_exp[2] = exp2[k];
    shifts = ones_below(sched[2], n);
    for (int q = 0; q < lat; q++) begin
      int m = (q < lat / 2) ? q : q - lat;
      line = new[size];
      for (int k = 0; k < size; k++) line[k] = align(m2[k*lat+q], align_exp[2], exp2[k]);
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

    // Pass 4: lateral correction, inverse lateral FFT, alignment to OUT_EXP
    align_exp[3] = exp3[0];
    foreach (exp3[q]) if (exp3[q] > align_exp[3]) align_exp[3] = exp3[q];
    shifts     = ones_below(sched[3], LOG2_LAT);
    image_peak = 0;
    for (int z = 0; z < size; z++) begin
      int d = out_exp - (align_exp[3] + shifts);
      line = new[lat];
      for (int q = 0; q < lat; q++) begin
        phase_t inc = phase_t'(z) * p4_slope;
        phase_t phase = phase_t'(q) * inc - ((q >= lat / 2) ? phase_t'(lat) * inc : '0);
        line[q] = rotate(align(m3[q*size+z], align_exp[3], exp3[q]), phase, 1, steer_sat);
      end
      fft(line, LOG2_LAT, 1'b1, sched[3], fft_sat);
      for (int x = 0; x < lat; x++) begin
        cint_t v = line[x];
        if (d >= 0) begin
          v.re = sat(rnd_even(v.re, d), SAMPLE_W, align_sat);
          v.im = sat(rnd_even(v.im, d), SAMPLE_W, align_sat);
        end else begin
          v.re = sat(v.re <<< -d, SAMPLE_W, align_sat);
          v.im = sat(v.im <<< -d, SAMPLE_W, align_sat);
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
    out_exp = 127;
    run(record);
    out_exp = pass4_exponent() + 2;
    run(record);
    out_exp = out_exp + image_peak - 15;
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
