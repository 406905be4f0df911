// =============================================================================
// rdg_health_model.svh : impulses, channel marks and pass-2 repair
// =============================================================================

class rdg_health_model;

  typedef bit [AXI_ADDR_W-1:0] addr_t;

  // Present in every build but the one without options
`ifdef RDG_BUILD_NOOPT
  static const bit BUILT = 1'b0;
`else
  static const bit BUILT = 1'b1;
`endif

  localparam int UNUSABLE_ABOVE = NUM_CH / 2;
  localparam int MEDIAN_WORD    = 104;

  // ---------------------------------------------------------------------------
  // Shadowed registers of one acquisition and the marks of its record
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned ovr_limit;
    int unsigned dead_ratio;
    int unsigned hot_ratio;
    int unsigned threshold;
    int unsigned floor;
  } params_t;

  typedef struct {
    bit          valid;
    int unsigned threshold;
    int unsigned energy[NUM_CH];
    int unsigned median;
    int          above;
    int          flagged;
    bit [63:0]   dead;
    bit [63:0]   hot;
    bit          unusable;
  } marks_t;

  static function params_t reset_params();
    params_t params;
    params.ovr_limit  = 32'hFFFF;
    params.dead_ratio = 0;
    params.hot_ratio  = 0;
    params.threshold  = 0;
    params.floor      = 0;
    return params;
  endfunction

  // ---------------------------------------------------------------------------
  // Impulse detector
  // ---------------------------------------------------------------------------
  // Mixer sign of sample n, which the branch values leave out
  static function longint branch_sign(int n);
    return (n % 4 < 2) ? 1 : -1;
  endfunction

  // Sorted by insertion, because Verilator 5.052 sorts a queue of signed
  // values as unsigned and then takes a wrong middle of mixed signs
  static function longint middle(longint values[$]);
    for (int i = 1; i < values.size(); i++) begin
      for (int j = i; j > 0 && values[j] < values[j-1]; j--) begin
        longint swap = values[j];
        values[j]   = values[j-1];
        values[j-1] = swap;
      end
    end
    return values[values.size()/2];
  endfunction

  static function longint magnitude(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // Replaces impulses in the corrected samples of one channel and returns the
  // number replaced. The samples of an aborted record stop where they stop,
  // and the later neighbours that never arrived are substituted as past the
  // end of the record.
  static function int replace_impulses(ref int e[$], input int blank, input int len, input int threshold);
    int     count = 0;
    int     delivered = (e.size() < 4 * len) ? e.size() : 4 * len;
    int     source[$] = e;
    longint limit = threshold;
    if (threshold == 0) return 0;
    for (int n = blank; n < delivered; n++) begin
      longint z = branch_sign(n) * source[n];
      longint h[4];
      longint f[5];
      longint q[$];
      longint m;
      longint p;
      longint choice;
      longint y;
      bit     u1;
      bit     u2;

      // Neighbours, with those outside the record substituted. The fourth
      // later input serves only the first sample of each branch.
      for (int k = 1; k <= 3; k++) h[k] = (n - 2 * k >= blank) ? branch_sign(n - 2 * k) * e[n-2*k] : 0;
      for (int k = 1; k <= 4; k++)
        f[k] = (n + 2 * k < delivered) ? branch_sign(n + 2 * k) * source[n+2*k] : ((n - 2 >= blank) ? h[1] : 0);
      if (n - 2 < blank) begin
        h[1] = middle('{z, f[1], f[2], f[3], f[4]});
        h[2] = h[1];
        h[3] = h[1];
      end else begin
        if (n - 4 < blank) h[2] = h[1];
        if (n - 6 < blank) h[3] = h[2];
      end

      // Predictions of 16 z
      q = '{11 * h[3] - 23 * h[2] + 28 * h[1], -8 * h[2] + 24 * h[1], -6 * h[2] + 15 * h[1] + 7 * f[1],
            -9 * h[2] + 20 * h[1] + 5 * f[2], -9 * h[2] + 22 * h[1] + 3 * f[3]};
      m = middle(q);
      p = 12 * (h[1] + f[1]) - 4 * (h[2] + f[2]);

      // Test and replacement
      if (magnitude(16 * z - m) <= 16 * limit) continue;
      u1 = magnitude(3 * f[1] - h[1] - 2 * f[2]) > 3 * limit;
      u2 = magnitude(2 * f[2] - f[1] - f[3]) > 2 * limit;
      choice = (!u1 && !u2) ? p : (!u1 ? q[2] : (!u2 ? q[3] : m));
      y = (magnitude(choice - m) <= 16 * limit) ? choice : m;
      y = branch_sign(n) * (y >>> 4);
      e[n] = int'((y > 8191) ? 8191 : ((y < -8192) ? -8192 : y));
      count++;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Energy, median and marks
  // ---------------------------------------------------------------------------
  static function int unsigned energy(cplx16_t samples[$], int len);
    longint sum = 0;
    for (int m = 0; m < len; m++)
      sum += longint'(samples[m].re) * longint'(samples[m].re) + longint'(samples[m].im) * longint'(samples[m].im);
    return int'(sum >> 10);
  endfunction

  // Rank (K - 1) div 2 of the energies at or above the floor, lower middle
  static function int unsigned median(int unsigned energies[NUM_CH], int unsigned floor, output int above);
    int unsigned kept[$];
    foreach (energies[c]) if (energies[c] >= floor) kept.push_back(energies[c]);
    above = kept.size();
    if (above == 0) return 0;
    kept.sort();
    return kept[(above-1)/2];
  endfunction

  static function marks_t mark(cplx16_t record[NUM_CH][$], int len, int unsigned ovr[NUM_CH], params_t params);
    marks_t marks;
    longint scaled;
    marks.valid     = 1'b1;
    marks.threshold = params.threshold;
    foreach (marks.energy[c]) marks.energy[c] = energy(record[c], len);
    marks.median  = median(marks.energy, params.floor, marks.above);
    marks.flagged = 0;
    marks.dead    = '0;
    marks.hot     = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      int unsigned overrange = (ovr[c] > 65535) ? 65535 : ovr[c];
      scaled = 256 * longint'(marks.energy[c]);
      marks.dead[c] = marks.energy[c] < params.floor ||
                      scaled < longint'(marks.median) * longint'(params.dead_ratio);
      marks.hot[c]  = !marks.dead[c] &&
                      ((params.hot_ratio != 0 && scaled > longint'(marks.median) * longint'(params.hot_ratio)) ||
                       overrange > params.ovr_limit);
      if (marks.dead[c] || marks.hot[c]) marks.flagged++;
    end
    marks.unusable = marks.flagged > UNUSABLE_ABOVE;
    return marks;
  endfunction

  // Header words 2 to 71 and 104; the build without the option writes 0
  static function void expect_words(rdg_scoreboard sb, addr_t base, marks_t marks);
    if (!BUILT) return;
    sb.expect_word(base + 8, marks.dead[31:0]);
    sb.expect_word(base + 12, marks.dead[63:32]);
    sb.expect_word(base + 16, marks.hot[31:0]);
    sb.expect_word(base + 20, marks.hot[63:32]);
    sb.expect_word(base + 24, marks.threshold);
    sb.expect_word(base + 28, {15'd0, marks.unusable, 1'b0, 7'(marks.flagged), 1'b0, 7'(marks.above)});
    for (int c = 0; c < NUM_CH; c++) sb.expect_word(base + addr_t'(32 + 4 * c), marks.energy[c]);
    sb.expect_word(base + addr_t'(4 * MEDIAN_WORD), marks.median);
  endfunction

  // A record the job may use, with the job's good channels
  static function bit usable(marks_t marks, bit [63:0] ch_mask);
    return !marks.unusable && $countones(ch_mask & ~(marks.dead | marks.hot)) >= 2;
  endfunction

  // ---------------------------------------------------------------------------
  // Pass-2 channel repair
  // ---------------------------------------------------------------------------
  localparam int CORDIC_STEPS = 14;
  localparam int PHASE_W      = 12;
  localparam int GAIN_INVERSE = 39797;

  static const int ATAN[CORDIC_STEPS] = '{8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1};

  static function longint sat16(longint value);
    return (value > 32767) ? 32767 : ((value < -32768) ? -32768 : value);
  endfunction

  // Phase in 2^-12 turn by vectoring, 0 for the zero element
  static function int phase(rdg_mig_model::cint_t v);
    longint x;
    longint y;
    longint z;
    if (v.re == 0 && v.im == 0) return 0;
    if (v.re >= 0) begin
      x = 16 * v.re;
      y = 16 * v.im;
      z = 0;
    end else begin
      x = -16 * v.re;
      y = -16 * v.im;
      z = 64'sd1 <<< 15;
    end
    for (int i = 0; i < CORDIC_STEPS; i++) begin
      longint x_next;
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y      = y - (x >>> i);
        z      = z + ATAN[i];
      end else begin
        x_next = x - (y >>> i);
        y      = y + (x >>> i);
        z      = z - ATAN[i];
      end
      x = x_next;
    end
    return int'(((z + 8) >>> 4) & ((64'sd1 <<< PHASE_W) - 1));
  endfunction

  // Element turned by a 12-bit phase, in units of 2^-20
  static function rdg_mig_model::cint_t rotation(rdg_mig_model::cint_t u, int d);
    rdg_mig_model::cint_t product;
    longint x;
    longint y;
    longint z;
    int     e;
    if (d[11:10] == 2'd1 || d[11:10] == 2'd2) begin
      x = -16 * u.re;
      y = -16 * u.im;
      e = (d + (1 << 11)) % (1 << PHASE_W);
    end else begin
      x = 16 * u.re;
      y = 16 * u.im;
      e = d;
    end
    z = (e < (1 << 11)) ? 16 * e : 16 * e - (64'sd1 <<< 16);
    for (int i = 0; i < CORDIC_STEPS; i++) begin
      longint x_next;
      if (z >= 0) begin
        x_next = x - (y >>> i);
        y      = y + (x >>> i);
        z      = z - ATAN[i];
      end else begin
        x_next = x + (y >>> i);
        y      = y - (x >>> i);
        z      = z + ATAN[i];
      end
      x = x_next;
    end
    product.re = GAIN_INVERSE * x;
    product.im = GAIN_INVERSE * y;
    return product;
  endfunction

  // The nearer good element turned by its phase step from the farther one
  static function rdg_mig_model::cint_t step_estimate(rdg_mig_model::cint_t nearer, rdg_mig_model::cint_t farther);
    return rotation(nearer, (phase(nearer) - phase(farther)) & ((1 << PHASE_W) - 1));
  endfunction

  static function longint reciprocal(int d);
    return ((64'sd1 <<< 17) + longint'(d)) / (2 * longint'(d));
  endfunction

  static function longint between(longint low, longint high, int d, int k);
    longint w = longint'(k) * reciprocal(d);
    return low + ((w * (high - low) + (64'sd1 <<< 15)) >>> 16);
  endfunction

  // Linear interpolation between the nearest good positions, or the nearest
  // one at an edge
  static function rdg_mig_model::cint_t interpolate(rdg_mig_model::cint_t source[NUM_CH], bit [63:0] good, int x);
    rdg_mig_model::cint_t value;
    int a = -1;
    int b = -1;
    for (int p = x - 1; p >= 0 && a < 0; p--) if (good[p]) a = p;
    for (int p = x + 1; p < NUM_CH && b < 0; p++) if (good[p]) b = p;
    if (a >= 0 && b >= 0) begin
      value.re = between(source[a].re, source[b].re, b - a, x - a);
      value.im = between(source[a].im, source[b].im, b - a, x - a);
    end else if (b >= 0) begin
      value = source[b];
    end else if (a >= 0) begin
      value = source[a];
    end else begin
      value.re = 0;
      value.im = 0;
    end
    return value;
  endfunction

  // Replaces every position of the channel axis that is not good from the
  // good elements as received
  static function void repair(ref rdg_mig_model::cint_t line[], input bit [63:0] good);
    rdg_mig_model::cint_t source[NUM_CH];
    for (int x = 0; x < NUM_CH; x++) source[x] = line[x];
    for (int x = 0; x < NUM_CH; x++) begin
      bit                   forward;
      bit                   backward;
      rdg_mig_model::cint_t pf;
      rdg_mig_model::cint_t pb;
      if (good[x]) continue;
      forward  = x >= 2 && good[x-1] && good[x-2];
      backward = x <= NUM_CH - 3 && good[x+1] && good[x+2];
      if (forward) pf = step_estimate(source[x-1], source[x-2]);
      if (backward) pb = step_estimate(source[x+1], source[x+2]);
      if (forward && backward) begin
        line[x].re = sat16((pf.re + pb.re + (64'sd1 <<< 20)) >>> 21);
        line[x].im = sat16((pf.im + pb.im + (64'sd1 <<< 20)) >>> 21);
      end else if (forward) begin
        line[x].re = sat16((pf.re + (64'sd1 <<< 19)) >>> 20);
        line[x].im = sat16((pf.im + (64'sd1 <<< 19)) >>> 20);
      end else if (backward) begin
        line[x].re = sat16((pb.re + (64'sd1 <<< 19)) >>> 20);
        line[x].im = sat16((pb.im + (64'sd1 <<< 19)) >>> 20);
      end else begin
        line[x] = interpolate(source, good, x);
      end
    end
  endfunction

endclass
