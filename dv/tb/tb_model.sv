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

  // ---------------------------------------------------------------------------
  // Sine and cosine against the stated 1.2 LSB bound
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
    if (worst >= 1.2) fail($sformatf("sincos error %.3f LSB", worst));
  endtask

  // ---------------------------------------------------------------------------
  // Per-job constants against their float definitions
  // ---------------------------------------------------------------------------
  task automatic check_constants(int angle, int speed, int len, int demod);
    rdg_mig_model model = new();
    real theta = 2.0 * PI * angle / 65536.0;
    real cs = $cos(theta);
    real sn = $sin(theta);
    real pitch;
    real rate;
    real rho;
    real n_size;
    real a;
    real b;
    real slope;
    real d;
    real d0;
    real g;
    real ra;
    real rb;
    real rs;
    real rd;
    model.angle       = angle;
    model.sound_speed = speed;
    model.rec_len     = len;
    model.demod       = demod;
    model.band_lo     = -32;
    model.band_hi     = 31;
    model.job_constants();
    pitch  = model.pitch / (2.0 ** 24);
    rate   = model.rate * 1024.0;
    rho    = pitch * rate / 4.0 / speed;
    n_size = 2.0 ** model.log2_n;
    a      = 4.0 * (2.0 - cs) / ((1.0 + cs) * (1.0 + cs));
    b      = (n_size / (128.0 * rho)) ** 2 / (1.0 + cs + sn * sn);
    slope  = sn / (256.0 * rho * (2.0 - cs));
    d      = rho * sn;
    d0     = len / 2.0 - ((angle < 0) ? 63.0 : 0.0) * d;
    g      = demod / 16384.0 - 0.5;
    ra     = model.a_const / (2.0 ** 24);
    rb     = model.b_factor / (2.0 ** 24);
    rs     = $signed(model.p4_slope) / (2.0 ** 32);
    rd     = $signed(model.p1_inc_step) / (2.0 ** 32) * n_size;
    $display("constants angle %0d: a %.6f (%.6f), B %.4f (%.4f), S %.3e (%.3e), d %.6f (%.6f)",
             angle, ra, a, rb, b, rs, slope, rd, d);
    if (distance(ra, a) > 1e-4 * a) fail($sformatf("constant a %.6f, float %.6f", ra, a));
    if (distance(rb, b) > 1e-3 * b + 1e-6) fail($sformatf("constant B %.6f, float %.6f", rb, b));
    if (distance(rs, slope) > 1e-3 * distance(slope, 0.0) + 1e-9) fail($sformatf("constant S %.4e, float %.4e", rs, slope));
    if (distance(rd, d) > 1e-3 * distance(d, 0.0) + 1e-6) fail($sformatf("constant d %.6f, float %.6f", rd, d));
    if (distance(model.f_base / 256.0, g * n_size) > 1e-9) fail("constant F_base");

    // p1_inc0 is D0 / N modulo one turn
    rd = real'(model.p1_inc0) / (2.0 ** 32) - (d0 / n_size - $floor(d0 / n_size));
    if (distance(rd, 0.0) > 1e-5 && distance(rd, 1.0) > 1e-5 && distance(rd, -1.0) > 1e-5)
      fail($sformatf("constant D0 / N off by %.3e turn", rd));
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
    check_sincos();
    check_constants(0, 1540, 64, 16384);
    check_constants(1820, 1540, 64, 16384);
    check_constants(-3641, 1450, 512, 15000);
    check_constants(5461, 2000, 1024, 20000);
    check_constants(-5461, 1000, 100, 9000);
  endtask

  // ---------------------------------------------------------------------------
  // Accuracy against the float64 migration of the same record
  // ---------------------------------------------------------------------------
  task automatic test_accuracy(string case_name);
    rdg_mig_model model = new();
    cplx16_t      record[NUM_CH][$];
    logic [31:0]  words[NUM_CH*REC_LEN_MIN];
    int           file;
    int           angle;
    int           speed;
    int           demod;
    int           len;
    int           size;
    int           targets;
    int           target_col[$];
    int           target_row[$];
    real          ref_re[];
    real          ref_im[];
    real          scale;
    real          peak = 0.0;
    real          worst = 0.0;
    real          error_energy = 0.0;
    real          peak_energy = 0.0;
    int           worst_offset = 0;
    int           best_ref;
    int           best_model;
    int           pixel;
    real          max_ref;
    real          max_model;
    real          mag;
    int           col;
    int           row;
    string        dump_name;

    // Record and reference
    $readmemh({"dv/tests/cases/", case_name, "_record.hex"}, words);
    file = $fopen({"dv/tests/cases/", case_name, "_float.txt"}, "r");
    if (file == 0 || $isunknown(words[NUM_CH*REC_LEN_MIN-1])) begin
      fail($sformatf("case %s could not be read", case_name));
      return;
    end
    if ($fgets(dump_name, file) == 0 ||
        $fscanf(file, "%d %d %d %d %d %d", angle, speed, demod, len, size, targets) != 6) begin
      fail("reference header could not be parsed");
      return;
    end
    for (int t = 0; t < targets; t++) begin
      if ($fscanf(file, "%d %d", col, row) != 2) fail("target line could not be parsed");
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
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int m = 0; m < len; m++) record[ch].push_back(cplx16_t'(words[ch*len+m]));

    // Migrate twice: once to find the row exponent, then with OUT_EXP set
    // so that the image peak fills 15 bits
    model.angle       = angle;
    model.sound_speed = speed;
    model.demod       = demod;
    model.rec_len     = len;
    model.band_lo     = -size / 2;
    model.band_hi     = size / 2 - 1;
    model.pick_out_exp(record);
    model.run(record);
    $display("%s: pass exponents %0d %0d %0d, OUT_EXP %0d, saturations fft %0d steer %0d stolt %0d align %0d",
             case_name, model.align_exp[1], model.align_exp[2], model.align_exp[3], model.out_exp,
             model.fft_sat, model.steer_sat, model.stolt_sat, model.align_sat);

    // The hardware drops 1/N and 1/128 of the inverse transforms and halves
    // twice (Stolt weight and pass-4 rotation)
    scale = real'(size) * LAT_SIZE / 4.0 / (2.0 ** model.out_exp);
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

    // Peaks near each point target, model against float
    for (int t = 0; t < targets; t++) begin
      int offset;
      best_ref   = -1;
      best_model = -1;
      max_ref    = -1.0;
      max_model  = -1.0;
      for (int z = target_row[t] - 3; z <= target_row[t] + 3; z++) begin
        for (int x = target_col[t] - 3; x <= target_col[t] + 3; x++) begin
          pixel = z * LAT_SIZE + x;
          mag   = magnitude(ref_re[pixel], ref_im[pixel]);
          if (mag > max_ref) begin
            max_ref  = mag;
            best_ref = pixel;
          end
          mag = magnitude(model.image[pixel].re, model.image[pixel].im);
          if (mag > max_model) begin
            max_model  = mag;
            best_model = pixel;
          end
        end
      end
      offset = int'(distance(best_ref / LAT_SIZE, best_model / LAT_SIZE));
      if (distance(best_ref % LAT_SIZE, best_model % LAT_SIZE) > offset)
        offset = int'(distance(best_ref % LAT_SIZE, best_model % LAT_SIZE));
      $display("%s: target (%0d, %0d) float peak (%0d, %0d) model peak (%0d, %0d)", case_name,
               target_col[t], target_row[t], best_ref % LAT_SIZE, best_ref / LAT_SIZE,
               best_model % LAT_SIZE, best_model / LAT_SIZE);
      worst_offset = (offset > worst_offset) ? offset : worst_offset;
    end

    $display("ACCURACY %s: peak %.1f LSB, worst pixel error %.1f dB and RMS error %.1f dB below peak, error energy %.1f dB below image energy, worst peak offset %0d pixel",
             case_name, peak, 20.0 * $log10(peak / worst),
             20.0 * $log10(peak / $sqrt(error_energy / (size * LAT_SIZE))),
             10.0 * $log10(peak_energy / error_energy), worst_offset);
    if (20.0 * $log10(peak / worst) < 60.0)
      fail($sformatf("%s: image error %.1f dB below peak, target 60 dB", case_name, 20.0 * $log10(peak / worst)));
    if (worst_offset > 1) fail($sformatf("%s: a point peak is %0d pixels from the float model's", case_name, worst_offset));
  endtask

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
