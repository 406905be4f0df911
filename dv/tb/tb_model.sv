// =============================================================================
// tb_model.sv : migration model self-checks and accuracy
// =============================================================================

module tb_model;

  import rdg_pkg::*;
  import rdg_model_pkg::*;

  typedef rdg_mig_model::cint_t cint_t;
  typedef rdg_mig_model::phase_t phase_t;

  localparam real PI = 3.14159265358979323846;

  int    errors;
  string test_name;

  // The checks run in zero time, and the watchdog guards against a hang
  logic clk;
  int   max_cycles = 1000;
  initial clk = 1'b0;
  always #5ns clk = ~clk;
  initial begin
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    repeat (max_cycles) @(posedge clk);
    $display("TEST FAILED: watchdog expired after %0d cycles", max_cycles);
    $fatal(1, "cycle watchdog");
  end

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $error("%s", text);
  endtask

  function automatic real magnitude(real re, real im);
    return $sqrt(re * re + im * im);
  endfunction

  function automatic real distance(real a, real b);
    return (a > b) ? a - b : b - a;
  endfunction

  // ---------------------------------------------------------------------------
  // FFT stages against a float DFT
  // ---------------------------------------------------------------------------
  // The default schedule shifts every stage but the first, so the result is
  // the DFT divided by 2^(n-1). The bound covers one unit of rounding per
  // stage and per twiddle product, grown through the later stages.
  task automatic check_fft(int n, bit inverse, int amplitude);
    int    size = 1 << n;
    cint_t line[];
    cint_t source[];
    real   worst = 0.0;
    int    sat_count = 0;
    real   bound = 2.0 * n + 2.0;
    real   re;
    real   im;
    real   angle;
    line = new[size];
    foreach (line[i]) begin
      line[i].re = longint'($urandom_range(2 * amplitude, 0)) - longint'(amplitude);
      line[i].im = longint'($urandom_range(2 * amplitude, 0)) - longint'(amplitude);
    end
    source = line;
    rdg_mig_model::fft(line, n, inverse, 10'h3FE, sat_count);
    for (int k = 0; k < size; k++) begin
      re = 0.0;
      im = 0.0;
      for (int m = 0; m < size; m++) begin
        angle = (inverse ? 2.0 : -2.0) * PI * real'((m * k) % size) / size;
        re += source[m].re * $cos(angle) - source[m].im * $sin(angle);
        im += source[m].re * $sin(angle) + source[m].im * $cos(angle);
      end
      re = re / (2.0 ** (n - 1));
      im = im / (2.0 ** (n - 1));
      if (magnitude(line[k].re - re, line[k].im - im) > worst)
        worst = magnitude(line[k].re - re, line[k].im - im);
    end
    $display("fft n=%0d %s amplitude %0d: worst error %.2f LSB, bound %.1f, %0d saturations", n,
             inverse ? "inverse" : "forward", amplitude, worst, bound, sat_count);
    if (worst > bound) fail($sformatf("fft n=%0d error %.2f above %.1f", n, worst, bound));
    if (sat_count != 0) fail($sformatf("fft n=%0d saturated under the default schedule", n));
  endtask

  // A model with the per-job constants of one job
  function automatic rdg_mig_model job_model(int angle, int speed, int len, int demod, int band_lo, int band_hi,
                                             int time_offset);
    rdg_mig_model model = new();
    model.angle       = angle;
    model.sound_speed = speed;
    model.rec_len     = len;
    model.demod       = demod;
    model.band_lo     = band_lo;
    model.band_hi     = band_hi;
    model.time_offset = time_offset;
    model.job_constants();
    return model;
  endfunction

  // ---------------------------------------------------------------------------
  // Sine and cosine against the stated 1.27 LSB bound
  // ---------------------------------------------------------------------------
  task automatic check_sincos();
    real    worst = 0.0;
    phase_t phase;
    longint c;
    longint s;
    real    turns;
    for (int i = 0; i < 20000; i++) begin
      phase = (i < 16) ? phase_t'(i) << 28 : phase_t'($urandom);
      turns = real'(phase) / (2.0 ** 32);
      rdg_mig_model::sincos(phase, c, s);
      if (distance(c, 262144.0 * $cos(2.0 * PI * turns)) > worst) worst = distance(c, 262144.0 * $cos(2.0 * PI * turns));
      if (distance(s, 262144.0 * $sin(2.0 * PI * turns)) > worst) worst = distance(s, 262144.0 * $sin(2.0 * PI * turns));
    end
    $display("sincos: worst error %.3f LSB over 20000 phases", worst);
    if (worst >= 1.27) fail($sformatf("sincos error %.3f LSB", worst));
  endtask

  // ---------------------------------------------------------------------------
  // Cosine and sine of the angle within 2 LSB of 2^26 (cos, sin) to 30 degrees
  // ---------------------------------------------------------------------------
  task automatic check_angle_sincos();
    real    worst = 0.0;
    longint c;
    longint s;
    real    theta;
    for (int angle = -5461; angle <= 5461; angle++) begin
      theta = 2.0 * PI * angle / 65536.0;
      rdg_mig_model::angle_sincos(longint'(angle), c, s);
      if (distance(c, (2.0 ** 26) * $cos(theta)) > worst) worst = distance(c, (2.0 ** 26) * $cos(theta));
      if (distance(s, (2.0 ** 26) * $sin(theta)) > worst) worst = distance(s, (2.0 ** 26) * $sin(theta));
    end
    $display("angle sincos: worst error %.3f LSB over every angle to 30 degrees", worst);
    if (worst > 2.0) fail($sformatf("angle sincos error %.3f LSB", worst));
  endtask

  // ---------------------------------------------------------------------------
  // Sinc weights: every row sums to 2^14, largest magnitude sum as specified
  // ---------------------------------------------------------------------------
  task automatic check_sinc_table();
    int largest = 0;
    rdg_mig_model::build_sinc_table();
    for (int p = 0; p < rdg_mig_model::SINC_ROWS; p++) begin
      int sum = 0;
      int magnitude_sum = 0;
      for (int t = 0; t < 6; t++) begin
        sum += rdg_mig_model::sinc_table[p][t];
        magnitude_sum += (rdg_mig_model::sinc_table[p][t] < 0) ? -rdg_mig_model::sinc_table[p][t] :
                                                                  rdg_mig_model::sinc_table[p][t];
      end
      if (sum != 16384) fail($sformatf("sinc row %0d sums to %0d", p, sum));
      largest = (magnitude_sum > largest) ? magnitude_sum : largest;
    end
    $display("sinc table: rows sum to 16384, largest magnitude sum %0d", largest);
    if (largest != 24078) fail($sformatf("largest sinc magnitude sum %0d, specified 24078", largest));
  endtask

  // ---------------------------------------------------------------------------
  // Parseval per line: output energy against input energy over the gain
  // ---------------------------------------------------------------------------
  // The default schedule makes the transform the DFT over 2^(n-1), so the
  // output norm is sqrt(N) / 2^(n-1) times the input norm. Each output element
  // is within the stage bound of check_fft, so the norms differ by at most
  // sqrt(N) times that bound.
  task automatic check_parseval(int n, bit inverse, int lines);
    int    size = 1 << n;
    cint_t line[];
    real   worst = 0.0;
    real   bound = (2.0 * n + 2.0) * $sqrt(real'(size));
    int    sat_count = 0;
    for (int l = 0; l < lines; l++) begin
      real energy_in = 0.0;
      real energy_out = 0.0;
      int  amplitude = 32767 >> $urandom_range(12, 0);
      line = new[size];
      foreach (line[i]) begin
        line[i].re = longint'($urandom_range(2 * amplitude, 0)) - longint'(amplitude);
        line[i].im = longint'($urandom_range(2 * amplitude, 0)) - longint'(amplitude);
        energy_in += real'(line[i].re * line[i].re + line[i].im * line[i].im);
      end
      rdg_mig_model::fft(line, n, inverse, 10'h3FE, sat_count);
      foreach (line[i]) energy_out += real'(line[i].re * line[i].re + line[i].im * line[i].im);
      if (distance($sqrt(energy_out), $sqrt(energy_in * size) / (2.0 ** (n - 1))) > worst)
        worst = distance($sqrt(energy_out), $sqrt(energy_in * size) / (2.0 ** (n - 1)));
    end
    $display("parseval n=%0d %s: worst norm difference %.1f LSB over %0d lines, bound %.1f", n,
             inverse ? "inverse" : "forward", worst, lines, bound);
    if (worst > bound) fail($sformatf("parseval n=%0d norm difference %.1f above %.1f", n, worst, bound));
    if (sat_count != 0) fail($sformatf("parseval n=%0d saturated", n));
  endtask

  // ---------------------------------------------------------------------------
  // Forward then inverse, both half-grids, through the output normalization
  // ---------------------------------------------------------------------------
  // A line of L samples goes through the pass-1 path of its half-grid (halving
  // rotation, by -q / 2N for half-grid 1, forward FFT, 15-bit fill from
  // exponent 0) and back (inverse FFT, 16-bit fill, rotation by +q / 2N for
  // half-grid 1). With line exponents E1 and E2 the result is N x / 2^(E1 +
  // E2 + 1), the extra halving being that of the pass-1 rotation. The RMS error bound is the stage bound of the inverse, the forward
  // stage bound grown by sqrt(N) over 2^E2, and half a unit for each
  // rotation, in units of the result.
  task automatic check_round_trip(int n, int len, int half);
    rdg_mig_model model = job_model(0, 1540, len, 16384, -64, 63, 0);
    int    size = 1 << n;
    cint_t line[];
    cint_t source[];
    int    e1;
    int    e2;
    int    sat_count = 0;
    real   gain;
    real   error = 0.0;
    real   bound;
    line = new[size];
    foreach (line[q]) begin
      line[q].re = (q < len) ? longint'($urandom_range(40000, 0)) - 20000 : 0;
      line[q].im = (q < len) ? longint'($urandom_range(40000, 0)) - 20000 : 0;
    end
    source = line;
    foreach (line[q])
      if (half == 1) begin
        line[q] = rdg_mig_model::rotate(line[q], model.pass1_phase(NUM_CH, q), 1, sat_count);
      end else begin
        line[q].re = rdg_mig_model::rnd(line[q].re, 1);
        line[q].im = rdg_mig_model::rnd(line[q].im, 1);
      end
    rdg_mig_model::fft(line, n, 1'b0, 10'h3FE, sat_count);
    e1 = rdg_mig_model::normalize(line, 15, rdg_mig_model::PASS1_EXP, n - 1, sat_count);
    rdg_mig_model::fft(line, n, 1'b1, 10'h3FE, sat_count);
    e2 = rdg_mig_model::normalize(line, 16, 0, n - 1, sat_count);
    if (half == 1) foreach (line[q]) line[q] = rdg_mig_model::rotate(line[q], -model.pass1_phase(NUM_CH, q), 0, sat_count);
    gain = real'(size) / (2.0 ** (e1 + e2 + 1 - rdg_mig_model::PASS1_EXP));
    foreach (line[q]) begin
      real re = line[q].re - gain * source[q].re;
      real im = line[q].im - gain * source[q].im;
      error += re * re + im * im;
    end
    error = $sqrt(error / size);
    bound = (2.0 * n + 2.0) * (1.0 + $sqrt(real'(size)) / (2.0 ** e2)) + 0.5 + 0.5 * gain;
    $display("round trip n=%0d L=%0d half-grid %0d: exponents %0d %0d, RMS error %.2f LSB, bound %.2f", n, len,
             half, e1, e2, error, bound);
    if (error > bound) fail($sformatf("round trip n=%0d half-grid %0d error %.2f above %.2f", n, half, error, bound));
    if (sat_count != 0) fail($sformatf("round trip n=%0d half-grid %0d saturated", n, half));
  endtask

  // ---------------------------------------------------------------------------
  // Source index monotonic in kz for every column
  // ---------------------------------------------------------------------------
  // Also checks the row bound r0 >= 2 k - D - 1 that the single column buffer
  // relies on, and counts the bins whose source leaves the window and the
  // columns with no valid bin, which the corner-case jobs must produce
  task automatic check_monotonic(int angle, int len, int demod, int band_lo, int band_hi, int min_off_band = 0,
                                 int min_dead = 0);
    rdg_mig_model model = job_model(angle, 1540, len, demod, band_lo, band_hi, 0);
    int steps = 0;
    int largest = 0;
    int off_band = 0;
    int dead = 0;
    for (int q = 0; q < LAT_SIZE; q++) begin
      int     m = (q < LAT_SIZE / 2) ? q : q - LAT_SIZE;
      longint last = 0;
      bit     seen = 1'b0;
      int     valid = 0;
      for (int k = 0; k < model.size_n; k++) begin
        int     state = model.bin_state(k, m);
        longint j0 = model.source_index(k, m) >>> 12;
        valid += int'(state == 0);
        off_band += int'(state == 2);
        if (state == 1) continue;
        if (state == 0 && j0 < 2 * k - (model.size_n + band_lo) - 1)
          fail($sformatf("column %0d: source row %0d at k %0d below the load bound", m, j0, k));
        if (seen && j0 < last) fail($sformatf("column %0d: source index falls from %0d to %0d at k %0d", m, last, j0, k));
        if (seen && j0 - last > largest) largest = int'(j0 - last);
        last = j0;
        seen = 1'b1;
        steps++;
      end
      dead += (valid == 0);
    end
    $display("monotonic source index angle %0d N %0d DEMOD %0d band %0d..%0d: %0d propagating bins, largest advance %0d, %0d bins off the window, %0d columns without a valid bin",
             angle, model.size_n, demod, band_lo, band_hi, steps, largest, off_band, dead);
    if (largest > 3) fail($sformatf("source index advances by %0d bins in one output", largest));
    if (off_band < min_off_band || dead < min_dead) fail("the window does not produce the corner case");
  endtask

  // ---------------------------------------------------------------------------
  // Source frequency and weight against the float mapping
  // ---------------------------------------------------------------------------
  // F_src = (F^2 + K^2) / (F cos + K sin) and w = (2 F - F_src cos) / (F cos +
  // K sin) with K = m N / (256 rho), from the angle and geometry. Fs truncates
  // to 2^-12, and the tolerance of 2^-12 + 1e-4 F_src bins leaves room for the
  // rounding of the constants. The weight takes F_src at the top of the
  // truncated interval, so its error grows as the denominator shrinks, and it
  // is compared where the denominator is at least one bin. A bin whose float
  // numerator 2 F - F_src cos lies within 2^-10 of zero may take either state.
  task automatic check_mapping(int angle, int speed, int len, int demod);
    rdg_mig_model model = job_model(angle, speed, len, demod, -len, len - 1, 0);
    real theta = 2.0 * PI * angle / 65536.0;
    real rho = (model.pitch / (2.0 ** 24)) * model.rate * 256.0 / speed;
    real worst_source = 0.0;
    real worst_weight = 0.0;
    int  propagating = 0;
    int  disagree = 0;
    for (int q = 0; q < LAT_SIZE; q++) begin
      int  m = (q < LAT_SIZE / 2) ? q : q - LAT_SIZE;
      real lateral = m * model.size_n / (256.0 * rho);
      for (int k = 0; k < model.size_n; k++) begin
        rdg_mig_model::source_t s = model.source(k, m);
        real f_out = model.f_base / 256.0 + k;
        real den = f_out * $cos(theta) + lateral * $sin(theta);
        real f_src = (den > 0.0) ? (f_out * f_out + lateral * lateral) / den : 0.0;
        real slope = 2.0 * f_out - f_src * $cos(theta);
        bit  float_on = f_out > 0.0 && den > 0.0 && slope >= 0.0;
        bit  model_on = model.source_state(s) != 1;
        if (float_on != model_on) begin
          if (distance(slope, 0.0) > 2.0 ** -10 || den <= 0.0) disagree++;
          continue;
        end
        if (!model_on) continue;
        propagating++;
        if (distance(s.fs / 4096.0, f_src) / (2.0 ** -12 + 1e-4 * f_src) > worst_source)
          worst_source = distance(s.fs / 4096.0, f_src) / (2.0 ** -12 + 1e-4 * f_src);
        if (den >= 1.0 && distance(rdg_mig_model::obliquity(s.den, s.wn) / (2.0 ** 17), slope / den) > worst_weight)
          worst_weight = distance(rdg_mig_model::obliquity(s.den, s.wn) / (2.0 ** 17), slope / den);
      end
    end
    $display("mapping angle %0d speed %0d N %0d DEMOD %0d: %0d propagating bins, source error %.3f of its bound, weight error %.2e, %0d bins in another state than the float mapping",
             angle, speed, model.size_n, demod, propagating, worst_source, worst_weight, disagree);
    if (worst_source > 1.0) fail($sformatf("source frequency off by %.3f of its bound", worst_source));
    if (worst_weight > 1e-3) fail($sformatf("weight off by %.2e", worst_weight));
    if (disagree != 0) fail($sformatf("%0d bins propagate in one mapping only", disagree));
  endtask

  // ---------------------------------------------------------------------------
  // Per-job constants against their float definitions
  // ---------------------------------------------------------------------------
  task automatic check_constants(int angle, int speed, int len, int demod, int time_offset);
    rdg_mig_model model = job_model(angle, speed, len, demod, -64, 63, time_offset);
    real theta = 2.0 * PI * angle / 65536.0;
    real cs = $cos(theta);
    real sn = $sin(theta);
    real pitch;
    real rate;
    real rho;
    real n_size;
    real lateral;
    real d;
    real d0;
    real rc;
    real rs;
    real rb;
    real rd;
    real worst = 0.0;
    pitch   = model.pitch / (2.0 ** 24);
    rate    = model.rate * 1024.0;
    rho     = pitch * rate / 4.0 / speed;
    n_size  = 2.0 ** model.log2_n;
    lateral = n_size / (256.0 * rho);
    d       = rho * sn;
    d0      = len / 2.0 + time_offset / 64.0 - ((angle < 0) ? 63.0 : 0.0) * d;
    rc      = model.co / (2.0 ** 24);
    rs      = model.sq / (2.0 ** 32);
    rb      = model.bq / (2.0 ** 24);
    rd      = model.d_step / (2.0 ** 34);
    $display("constants angle %0d: cos %.7f (%.7f), N sin / 256 rho %.7f (%.7f), (N / 256 rho)^2 %.7f (%.7f), d %.6f (%.6f)",
             angle, rc, cs, rs, lateral * sn, rb, lateral * lateral, rd, d);
    if (distance(rc, cs) > 2.0 ** -23) fail($sformatf("constant co %.8f, float %.8f", rc, cs));
    if (distance(rs, lateral * sn) > 1e-6 * lateral + 2.0 ** -31)
      fail($sformatf("constant sq %.8f, float %.8f", rs, lateral * sn));
    if (distance(rb, lateral * lateral) > 1e-6 * lateral * lateral + 2.0 ** -23)
      fail($sformatf("constant bq %.8f, float %.8f", rb, lateral * lateral));
    if (distance(rd, d) > 1e-5) fail($sformatf("constant d %.6f, float %.6f", rd, d));
    if (distance(model.d_zero / (2.0 ** 34), d0) > 1e-3) fail($sformatf("constant D0 %.6f, float %.6f", model.d_zero / (2.0 ** 34), d0));
    if (distance(model.f_base / 256.0, (demod / 16384.0 - 0.5) * n_size) > 1e-9) fail("constant F_base");

    // Pass-2 phases against F2 (d p + D0) / 2N with the model's own d and D0.
    // Each of the three terms of a line's start and increment is truncated to
    // 2^-32 turn, and line c scales one of them by c, so the ramp of line c
    // is off by less than (c + 2) (p + 1) units at channel p.
    for (int c = 0; c < model.band_w; c += 7)
      for (int p = 0; p < NUM_CH; p += 9) begin
        real f2 = 2.0 * n_size * demod / 16384.0 + model.line_bin(c);
        real exact = f2 * (model.d_step * p + model.d_zero) / (2.0 ** 34) / (2.0 * n_size);
        real seen = real'(model.pass2_phase(c, p)) / (2.0 ** 32);
        real gap = seen - (exact - $floor(exact));
        gap = distance(gap, $floor(gap + 0.5)) / ((c + 2.0) * (p + 1.0));
        worst = (gap > worst) ? gap : worst;
      end
    if (worst > 2.0 ** -32) fail($sformatf("pass-2 phase off by %.2e turn per unit of its bound", worst));
  endtask

  // ---------------------------------------------------------------------------
  // Detection level against 256 log2 of the magnitude
  // ---------------------------------------------------------------------------
  task automatic check_level();
    real    worst = 0.0;
    longint re;
    longint im;
    real    exact;
    rdg_mig_model::build_log_table();
    for (int i = 0; i < 20000; i++) begin
      re = longint'($signed($urandom)) >>> $urandom_range(31, 0);
      im = longint'($signed($urandom)) >>> $urandom_range(31, 0);
      if (re == 0 && im == 0) continue;
      exact = 256.0 * $ln(magnitude(re, im)) / $ln(2.0);
      if (distance(rdg_mig_model::level(re, im), exact) > worst)
        worst = distance(rdg_mig_model::level(re, im), exact);
    end
    $display("detection level: worst error %.2f units of 1/256 octave", worst);
    if (worst > 2.0) fail($sformatf("detection level error %.2f", worst));
    for (int n = 0; n < 31; n++)
      if (distance(rdg_mig_model::level(longint'(1) <<< n, 0), 256.0 * n) > 1.0)
        fail($sformatf("level of 2^%0d is %0d", n, rdg_mig_model::level(longint'(1) <<< n, 0)));
  endtask

  task automatic test_selftest();
    check_level();
    for (int n = 6; n <= 10; n++) begin
      check_fft(n, 1'b0, 32767);
      check_fft(n, 1'b1, 32767);
    end
    check_fft(7, 1'b0, 300);
    for (int n = 6; n <= 10; n++) begin
      check_parseval(n, 1'b0, 40);
      check_parseval(n, 1'b1, 40);
    end
    for (int half = 0; half < 2; half++) begin
      check_round_trip(6, 64, half);
      check_round_trip(7, 100, half);
      check_round_trip(9, 512, half);
      check_round_trip(10, 1024, half);
    end
    check_sincos();
    check_angle_sincos();
    check_sinc_table();
    check_constants(0, 1540, 64, 16384, 0);
    check_constants(1820, 1540, 64, 16384, 248);
    check_constants(-3641, 1450, 512, 15000, -1000);
    check_constants(5461, 2000, 1024, 20000, 32767);
    check_constants(-5461, 1000, 100, 9000, -32768);
    check_monotonic(0, 64, 16384, -64, 63);
    check_monotonic(0, 1024, 24000, -1024, 1023);
    check_monotonic(5461, 512, 16384, -384, 383);
    check_monotonic(-5461, 1024, 20000, -1024, 1023);
    check_monotonic(2000, 128, 9000, -96, 31);
    check_monotonic(5461, 128, 16384, -32, 31, 1, 0);
    check_monotonic(-5461, 128, 16384, -32, 31, 1, 0);
    check_monotonic(0, 128, 4096, -32, -1, 0, 1);
    check_mapping(0, 1540, 128, 16384);
    check_mapping(5461, 1540, 128, 16384);
    check_mapping(-5461, 1540, 512, 16384);
    check_mapping(3641, 1000, 1024, 30000);
    check_mapping(-1820, 2000, 64, 4000);
  endtask

  // ---------------------------------------------------------------------------
  // Accuracy against the float64 migration of the same record
  // ---------------------------------------------------------------------------
  // The case is generated into build/cases by the float model first
  task automatic test_accuracy(string case_name);
    rdg_mig_model model = new();
    cplx16_t      record[NUM_CH][$];
    logic [31:0]  words[];
    string        base = {"build/cases/", case_name};
    int           file;
    int           status;
    int           angle;
    int           speed;
    int           demod;
    int           len;
    int           size;
    int           band_lo;
    int           band_hi;
    int           time_offset;
    int           sinc;
    int           targets;
    real          target_col[$];
    real          target_row[$];
    real          ref_re[];
    real          ref_im[];
    real          scale;
    real          peak = 0.0;
    real          worst = 0.0;
    real          error_energy = 0.0;
    real          peak_energy = 0.0;
    real          worst_offset = 0.0;
    real          mag;
    real          col;
    real          row;
    string        dump_name;

    status = $system({"python3 dv/py/gen_mig_cases.py ", case_name, " --out build/cases"});
    if (status != 0) begin
      fail($sformatf("case %s could not be generated (exit %0d)", case_name, status));
      return;
    end

    // Header, targets and reference image
    file = $fopen({base, "_float.txt"}, "r");
    if (file == 0 || $fscanf(file, "%d %d %d %d %d %d %d %d %d %d", angle, speed, demod, len, size, band_lo,
                             band_hi, time_offset, sinc, targets) != 10) begin
      fail($sformatf("reference of case %s could not be read", case_name));
      return;
    end
    for (int t = 0; t < targets; t++) begin
      if ($fscanf(file, "%f %f", col, row) != 2) fail("target line could not be parsed");
      target_col.push_back(col);
      target_row.push_back(row);
    end
    ref_re = new[size * LAT_SIZE];
    ref_im = new[size * LAT_SIZE];
    for (int i = 0; i < size * LAT_SIZE; i++)
      if ($fscanf(file, "%f %f", ref_re[i], ref_im[i]) != 2) begin
        fail($sformatf("reference pixel %0d could not be parsed", i));
        return;
      end
    $fclose(file);
    words = new[NUM_CH * len];
    file  = $fopen({base, "_record.hex"}, "r");
    foreach (words[i])
      if (file == 0 || $fscanf(file, "%h", words[i]) != 1) begin
        fail($sformatf("record of case %s could not be read", case_name));
        return;
      end
    $fclose(file);
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int m = 0; m < len; m++) record[ch].push_back(cplx16_t'(words[ch*len+m]));

    // Migrate twice: once to find the row exponent, then with OUT_EXP set
    // so that the image peak fills 15 bits
    model.angle       = angle;
    model.sound_speed = speed;
    model.demod       = demod;
    model.rec_len     = len;
    model.band_lo     = band_lo;
    model.band_hi     = band_hi;
    model.time_offset = time_offset;
    model.sinc        = sinc != 0;
    void'($value$plusargs("SCHED_P1=%h", model.sched[0]));
    void'($value$plusargs("SCHED_P2=%h", model.sched[1]));
    void'($value$plusargs("SCHED_P3=%h", model.sched[2]));
    void'($value$plusargs("SCHED_P4=%h", model.sched[3]));
    model.pick_out_exp(record);
    model.run(record);
    $display("%s: pass exponents %0d %0d %0d, OUT_EXP %0d, saturations fft %0d steer %0d stolt %0d align %0d",
             case_name, model.align_exp[1], model.align_exp[2], model.align_exp[3], model.out_exp,
             model.fft_sat, model.steer_sat, model.stolt_sat, model.align_sat);

    // The hardware drops 1/N and 1/128 of the inverse transforms and halves
    // three times (pass-1 rotation, Stolt weight and pass-4 rotation), of
    // which the exponents see none when pass 1 starts from exponent 0
    scale = real'(size) * LAT_SIZE / 4.0 / (2.0 ** (model.out_exp + 1 - rdg_mig_model::PASS1_EXP));
    foreach (ref_re[i]) begin
      mag = magnitude(ref_re[i] * scale, ref_im[i] * scale);
      peak = (mag > peak) ? mag : peak;
      peak_energy += mag * mag;
      mag = magnitude(model.image[i].re - ref_re[i] * scale, model.image[i].im - ref_im[i] * scale);
      worst = (mag > worst) ? mag : worst;
      error_energy += mag * mag;
    end

    // Optional dump of the model image for offline study
    if ($value$plusargs("DUMP=%s", dump_name)) begin
      file = $fopen(dump_name, "w");
      foreach (model.image[i]) $fdisplay(file, "%0d %0d", model.image[i].re, model.image[i].im);
      $fdisplay(file, "%0d", model.out_exp);
      $fclose(file);
    end

    // Optional dump of the matrices of passes 2 and 3 for the error split by stage
    if ($value$plusargs("DUMP_STAGES=%s", dump_name)) begin
      file = $fopen(dump_name, "w");
      $fdisplay(file, "%0d %0d %0d", model.band_w, size, model.out_exp);
      foreach (model.exp2[c]) $fdisplay(file, "%0d", model.exp2[c]);
      foreach (model.m2[i]) $fdisplay(file, "%0d %0d", model.m2[i].re, model.m2[i].im);
      foreach (model.exp3[q]) $fdisplay(file, "%0d", model.exp3[q]);
      foreach (model.m3[i]) $fdisplay(file, "%0d %0d", model.m3[i].re, model.m3[i].im);
      foreach (model.image[i]) $fdisplay(file, "%0d %0d", model.image[i].re, model.image[i].im);
      $fclose(file);
    end

    // Peaks near each point target against its true position
    for (int t = 0; t < targets; t++) begin
      int  best_model = -1;
      int  best_ref = -1;
      real max_model = -1.0;
      real max_ref = -1.0;
      real offset;
      for (int z = int'(target_row[t]) - 4; z <= int'(target_row[t]) + 5; z++) begin
        for (int x = int'(target_col[t]) - 4; x <= int'(target_col[t]) + 5; x++) begin
          int pixel = z * LAT_SIZE + x;
          if (z < 0 || z >= size || x < 0 || x >= LAT_SIZE) continue;
          mag = magnitude(model.image[pixel].re, model.image[pixel].im);
          if (mag > max_model) begin
            max_model  = mag;
            best_model = pixel;
          end
          mag = magnitude(ref_re[pixel], ref_im[pixel]);
          if (mag > max_ref) begin
            max_ref  = mag;
            best_ref = pixel;
          end
        end
      end
      offset = distance(best_model / LAT_SIZE, target_row[t]);
      if (distance(best_model % LAT_SIZE, target_col[t]) > offset) offset = distance(best_model % LAT_SIZE, target_col[t]);
      $display("%s: target (%.1f, %.1f) float peak (%0d, %0d) model peak (%0d, %0d)", case_name, target_col[t],
               target_row[t], best_ref % LAT_SIZE, best_ref / LAT_SIZE, best_model % LAT_SIZE, best_model / LAT_SIZE);
      worst_offset = (offset > worst_offset) ? offset : worst_offset;
    end

    $display("ACCURACY %s: peak %.1f LSB, worst pixel error %.1f dB and RMS error %.1f dB below peak, error energy %.1f dB below image energy, worst peak offset %.1f pixel",
             case_name, peak, 20.0 * $log10(peak / worst),
             20.0 * $log10(peak / $sqrt(error_energy / (size * LAT_SIZE))),
             10.0 * $log10(peak_energy / error_energy), worst_offset);
    if (20.0 * $log10(peak / worst) < 60.0)
      fail($sformatf("%s: image error %.1f dB below peak, target 60 dB", case_name, 20.0 * $log10(peak / worst)));
    if (worst_offset > 1.0)
      fail($sformatf("%s: a point peak is %.1f pixels from its true position", case_name, worst_offset));
  endtask

  `include "rdg_model_afe.svh"

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  initial begin
    string case_name;
    rdg_mig_model::build_tables();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "selftest";
    $display("TEST %s", test_name);
    if (test_name == "selftest") test_selftest();
    else if (test_name == "accuracy" && $value$plusargs("CASE=%s", case_name)) test_accuracy(case_name);
    else if (test_name == "accuracy_afe" && $value$plusargs("CASE=%s", case_name))
      test_accuracy_afe(case_name);
    else fail($sformatf("unknown test %s or no CASE", test_name));
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "test failed");
    end
  end

endmodule
