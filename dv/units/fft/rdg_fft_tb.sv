// =============================================================================
// rdg_fft_tb.sv : FFT engine testbench against the reference model
// =============================================================================

module rdg_fft_tb #(
    parameter int NUM_LANES    = 4,
    parameter int FFT_MAX_LOG2 = 10
);

  import rdg_pkg::*;
  import rdg_fft_pkg::*;
  import rdg_fft_model_pkg::*;

  localparam int INTERLEAVE = LINES_IN_FLIGHT / NUM_LANES;
  localparam int GROUP = 4 / NUM_LANES;

  // ---------------------------------------------------------------------------
  // Test configuration
  // ---------------------------------------------------------------------------
  typedef struct {
    int         pass;
    int         log2_n;
    int         lines;
    bit         inverse;
    logic [9:0] schedule;
    int         out_exp;
    int         align_exp;
    int         band_lo;
    int         band_bins;
  } pass_cfg_t;

  typedef enum int {
    DATA_RANDOM,
    DATA_FULL,
    DATA_SCALED,
    DATA_TONE
  } data_mode_e;

  int                           stall_in = 0;
  int                           stall_out = 0;
  data_mode_e                   data_mode = DATA_SCALED;
  int                           errors = 0;
  longint                       cycle;
  longint                       watchdog_limit = 0;
  int                           last_sats = 0;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                         clk;
  logic                         rst_n = 1'b0;
  logic                         start = 1'b0;
  logic                         flush = 1'b0;
  pass_e                        pass = PASS_AXIAL;
  logic       [   LOG2_N_W-1:0] log2_n = 4'd6;
  logic                         inverse = 1'b0;
  logic       [    SCHED_W-1:0] schedule = 10'h3fe;
  exp_t                         out_exp = '0;
  exp_t                         align_exp = '0;
  logic       [    LINES_W-1:0] lines = 12'd16;
  logic       [     GRID_W-1:0] band_lo = '0;
  logic       [    LINES_W-1:0] band_bins = '0;
  logic                         done;
  logic                         in_valid = 1'b0;
  logic                         in_ready;
  cplx16_t                      in_data                 [NUM_LANES];
  logic       [    STRIP_W-1:0] in_strip = '0;
  logic       [     LINE_W-1:0] in_line = '0;
  logic       [      POS_W-1:0] in_pos = '0;
  logic                         in_last = 1'b0;
  logic                         out_valid;
  logic                         out_ready = 1'b0;
  cplx16_t                      out_data                [NUM_LANES];
  logic       [    STRIP_W-1:0] out_strip;
  logic       [     LINE_W-1:0] out_line;
  logic       [      POS_W-1:0] out_pos;
  logic                         out_last;
  logic                         exp_valid;
  logic       [     GRID_W-1:0] exp_line;
  exp_t                         exp_value;
  logic       [SAT_COUNT_W-1:0] sat_count;
  logic       [ALIGN_SAT_W-1:0] align_sat_count;

  initial begin
    clk   = 1'b0;
    cycle = 0;
  end

  always #5 clk = !clk;

  rdg_fft_engine #(
      .NUM_LANES   (NUM_LANES),
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_start          (start),
      .i_flush          (flush),
      .i_pass           (pass),
      .i_log2_n         (log2_n),
      .i_inverse        (inverse),
      .i_sched          (schedule),
      .i_out_exp        (out_exp),
      .i_align_exp      (align_exp),
      .i_lines          (lines),
      .i_band_lo        (band_lo),
      .i_band_bins      (band_bins),
      .o_done           (done),
      .i_valid          (in_valid),
      .o_ready          (in_ready),
      .i_data           (in_data),
      .i_strip          (in_strip),
      .i_line           (in_line),
      .i_pos            (in_pos),
      .i_last           (in_last),
      .o_valid          (out_valid),
      .i_ready          (out_ready),
      .o_data           (out_data),
      .o_strip          (out_strip),
      .o_line           (out_line),
      .o_pos            (out_pos),
      .o_last           (out_last),
      .o_exp_valid      (exp_valid),
      .o_exp_line       (exp_line),
      .o_exp            (exp_value),
      .o_sat_count      (sat_count),
      .o_align_sat_count(align_sat_count)
  );

  // ---------------------------------------------------------------------------
  // Cycle watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if ((watchdog_limit > 0) && (cycle > watchdog_limit)) begin
      $display("TEST FAILED: cycle watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Reset behaviour of the handshake
  always @(negedge clk) begin
    if (!rst_n && (in_ready || out_valid)) begin
      error("handshake offered while in reset");
    end
  end

  function automatic void error(string message);
    errors++;
    $error("%s", message);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1, "too many errors");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus lines
  // ---------------------------------------------------------------------------
  function automatic void make_lines(input pass_cfg_t cfg, output cline_t data[]);
    int size = 1 << cfg.log2_n;
    data = new[cfg.lines];
    foreach (data[l]) begin
      int bits = $urandom_range(16, 1);
      int tone = $urandom_range(size - 1);
      data[l] = new[size];
      for (int i = 0; i < size; i++) begin
        case (data_mode)
          DATA_FULL: begin
            data[l][i].re = ($urandom_range(1) == 1) ? 32767 : -32768;
            data[l][i].im = ($urandom_range(1) == 1) ? 32767 : -32768;
          end
          DATA_RANDOM: begin
            data[l][i].re = longint'($signed(16'($urandom)));
            data[l][i].im = longint'($signed(16'($urandom)));
          end
          DATA_TONE: begin
            real angle = 2.0 * PI * real'((longint'(tone) * i) % longint'(size)) / size;
            data[l][i].re = longint'($floor(32000.0 * $cos(angle) + 0.5));
            data[l][i].im = longint'($floor(32000.0 * $sin(angle) + 0.5));
          end
          default: begin
            data[l][i].re = longint'($signed(16'($urandom))) >>> (16 - bits);
            data[l][i].im = longint'($signed(16'($urandom))) >>> (16 - bits);
          end
        endcase
      end
    end
    // Lines of zeros and of minimum values test the width tracking
    if (cfg.lines > 2 && data_mode == DATA_SCALED) begin
      for (int i = 0; i < size; i++) begin
        data[0][i].re = 0;
        data[0][i].im = 0;
        data[1][i].re = -1;
        data[1][i].im = (i == 3) ? -2 : -1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Expected results
  // ---------------------------------------------------------------------------
  typedef struct {
    cline_t out[];
    int     exponent[];
    int     fft_sats;
    int     align_sats;
  } golden_t;

  function automatic void model_pass(input pass_cfg_t cfg, input cline_t data[],
                                     output golden_t golden);
    int base = cfg.align_exp + shift_total(cfg.schedule, cfg.log2_n);
    golden.out = new[cfg.lines];
    golden.exponent = new[cfg.lines];
    golden.fft_sats = 0;
    golden.align_sats = 0;
    foreach (data[l]) begin
      cval_t spectrum[];
      transform(data[l], cfg.log2_n, cfg.inverse, cfg.schedule, spectrum, golden.fft_sats);
      if (cfg.pass == 4) begin
        golden.out[l] = new[spectrum.size()];
        foreach (spectrum[i]) begin
          golden.out[l][i].re =
              align_component(spectrum[i].re, cfg.out_exp - base, golden.align_sats);
          golden.out[l][i].im =
              align_component(spectrum[i].im, cfg.out_exp - base, golden.align_sats);
        end
        golden.exponent[l] = cfg.out_exp;
      end else if (cfg.pass == 1) begin
        cval_t band[] = new[cfg.band_bins / 2];
        foreach (band[c]) band[c] = spectrum[band_bin(cfg, c)];
        normalize(band, 15, base, golden.out[l], golden.exponent[l], golden.fft_sats);
      end else begin
        normalize(spectrum, 16, base, golden.out[l], golden.exponent[l], golden.fft_sats);
      end
    end
  endfunction

  // Bin of output position c of a pass-1 line
  function automatic int band_bin(pass_cfg_t cfg, int c);
    int size = 1 << cfg.log2_n;
    return ((cfg.band_lo / 2) + c + size) % size;
  endfunction

  // Output positions of a line
  function automatic int out_positions(pass_cfg_t cfg);
    return (cfg.pass == 1) ? cfg.band_bins / 2 : (1 << cfg.log2_n);
  endfunction

  // Line, bin and fields of output beat k of a strip
  function automatic void output_beat(input pass_cfg_t cfg, input int k, output int slot,
                                      output int position, output int bin);
    int size = 1 << cfg.log2_n;
    if (cfg.pass == 4) begin
      int u = k % GROUP;
      int g = k / (GROUP * size);
      position = (k / GROUP) % size;
      slot = g * GROUP + u;
    end else begin
      slot = k % INTERLEAVE;
      position = k / INTERLEAVE;
    end
    bin = (cfg.pass == 1) ? band_bin(cfg, position) : position;
  endfunction

  // ---------------------------------------------------------------------------
  // One pass through the engine
  // ---------------------------------------------------------------------------
  // abort_cycle > 0 stops the pass after that many cycles, and abort_kind
  // selects a reset (1) or a flush (2)
  // The results go to pass_result and pass_result_exp, because a task may not
  // write its outputs after a timing control
  cline_t pass_result    [];
  int     pass_result_exp[];

  task automatic run_pass(input pass_cfg_t cfg, input cline_t data[], input int abort_cycle = 0,
                          input int abort_kind = 0);
    golden_t golden;
    int      size = 1 << cfg.log2_n;
    int      beats = cfg.lines * size / NUM_LANES;
    int      strip_beats = INTERLEAVE * size;
    int      out_beats = cfg.lines * out_positions(cfg) / NUM_LANES;
    int      out_strip_beats = INTERLEAVE * out_positions(cfg);
    int      received = 0;
    int      fft_sats = 0;
    int      align_sats = 0;
    int      exp_seen                                               [] = new[cfg.lines];
    bit      done_seen = 1'b0;
    bit      stop = 1'b0;
    longint  first_in = -1;
    longint  first_out = -1;
    longint  done_cycle = -1;
    int      budget;

    model_pass(cfg, data, golden);
    pass_result = new[cfg.lines];
    pass_result_exp = new[cfg.lines];
    foreach (pass_result[l]) begin
      pass_result[l] = new[size];
      for (int i = 0; i < size; i++) pass_result[l][i] = '{0, 0};
    end

    @(negedge clk);
    pass      = pass_e'(cfg.pass - 1);
    log2_n    = LOG2_N_W'(cfg.log2_n);
    lines     = LINES_W'(cfg.lines);
    band_lo   = GRID_W'(cfg.band_lo);
    band_bins = LINES_W'(cfg.band_bins);
    inverse   = cfg.inverse;
    schedule  = cfg.schedule;
    out_exp   = exp_t'(cfg.out_exp);
    align_exp = exp_t'(cfg.align_exp);
    start     = 1'b1;
    @(negedge clk);
    start = 1'b0;
    budget = 40 * (beats + 8 * strip_beats) + 20000;
    watchdog_limit = cycle + longint'(budget);

    fork
      // Input beats
      begin
        int beat;
        int strip;
        int slot;
        int position;
        bit accepted;
        beat = 0;
        while ((beat < beats) && !stop) begin
          strip = beat / strip_beats;
          slot = beat % INTERLEAVE;
          position = (beat % strip_beats) / INTERLEAVE;
          if (!in_valid) begin
            in_valid = ($urandom_range(99) >= stall_in);
          end
          in_strip = STRIP_W'(strip);
          in_line  = LINE_W'(slot * NUM_LANES);
          in_pos   = POS_W'(position);
          in_last  = ((beat % strip_beats) == strip_beats - 1);
          for (int l = 0; l < NUM_LANES; l++) begin
            in_data[l].re = SAMPLE_W'(data[strip*16+slot*NUM_LANES+l][position].re);
            in_data[l].im = SAMPLE_W'(data[strip*16+slot*NUM_LANES+l][position].im);
          end
          #1;
          accepted = in_valid && in_ready;
          if (accepted && (first_in < 0)) first_in = cycle;
          @(negedge clk);
          if (accepted) begin
            beat++;
            in_valid = 1'b0;
          end
        end
        in_valid = 1'b0;
      end

      // Output beats
      begin
        while ((received < out_beats) && !stop) begin
          out_ready = ($urandom_range(99) >= stall_out);
          #1;
          if (out_valid && out_ready) begin
            int k;
            int strip;
            int slot;
            int position;
            int bin;
            k = received % out_strip_beats;
            strip = received / out_strip_beats;
            if (first_out < 0) first_out = cycle;
            output_beat(cfg, k, slot, position, bin);
            if ((out_strip != STRIP_W'(strip)) || (out_line != LINE_W'(slot * NUM_LANES)) ||
                (out_pos != POS_W'(position)) || (out_last != (k == out_strip_beats - 1))) begin
              error($sformatf(
                    "beat %0d: fields strip %0d line %0d pos %0d last %0b, expected %0d %0d %0d",
                    received,
                    out_strip,
                    out_line,
                    out_pos,
                    out_last,
                    strip,
                    slot * NUM_LANES,
                    position
                    ));
            end
            for (int l = 0; l < NUM_LANES; l++) begin
              int line;
              cval_t expected;
              line = strip * 16 + slot * NUM_LANES + l;
              expected = golden.out[line][(cfg.pass==1)?position : bin];
              if ((longint'(out_data[l].re) != expected.re) ||
                  (longint'(out_data[l].im) != expected.im)) begin
                error($sformatf(
                      "line %0d bin %0d: got (%0d, %0d), expected (%0d, %0d)",
                      line,
                      bin,
                      out_data[l].re,
                      out_data[l].im,
                      expected.re,
                      expected.im
                      ));
              end
              pass_result[line][bin].re = longint'(out_data[l].re);
              pass_result[line][bin].im = longint'(out_data[l].im);
            end
            received++;
          end
          @(negedge clk);
        end
        out_ready = 1'b0;
      end

      // Exponents, saturation counts and done
      begin
        while (!done_seen && !stop) begin
          #1;
          if (exp_valid) begin
            int line = int'(exp_line);
            if (cfg.pass == 4) begin
              error("line exponent written in pass 4");
            end else if (line >= cfg.lines) begin
              error($sformatf("exponent written for line %0d past the pass", line));
            end else begin
              exp_seen[line]++;
              pass_result_exp[line] = int'(exp_value);
              if (int'(exp_value) != golden.exponent[line]) begin
                error($sformatf(
                      "line %0d exponent %0d, expected %0d", line, exp_value, golden.exponent[line]
                      ));
              end
            end
          end
          fft_sats += int'(sat_count);
          align_sats += int'(align_sat_count);
          if (done) begin
            done_seen  = 1'b1;
            done_cycle = cycle;
            if (received != out_beats) begin
              error($sformatf("done after %0d of %0d beats", received, out_beats));
            end
          end
          @(negedge clk);
        end
      end

      // Abort
      begin
        if (abort_cycle > 0) begin
          repeat (abort_cycle) @(negedge clk);
          stop = 1'b1;
        end
      end
    join_any

    if (abort_cycle > 0) begin
      wait (stop);
      in_valid  = 1'b0;
      out_ready = 1'b0;
      @(negedge clk);
      if (abort_kind == 1) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end else begin
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
      end
      #1;
      if (in_ready || out_valid || done) begin
        error("engine not idle after the abort");
      end
      $display("pass %0d aborted by %s after %0d cycles", cfg.pass,
               (abort_kind == 1) ? "reset" : "flush", abort_cycle);
      disable fork;
      return;
    end

    wait fork;
    watchdog_limit = 0;

    foreach (exp_seen[l]) begin
      if ((cfg.pass != 4) && (exp_seen[l] != 1)) begin
        error($sformatf("line %0d exponent written %0d times", l, exp_seen[l]));
      end
    end
    if (fft_sats != golden.fft_sats) begin
      error($sformatf("FFT saturations %0d, expected %0d", fft_sats, golden.fft_sats));
    end
    if (align_sats != golden.align_sats) begin
      error($sformatf("alignment saturations %0d, expected %0d", align_sats, golden.align_sats));
    end
    last_sats = golden.fft_sats;
    if ($test$plusargs("no_sat") && ((fft_sats != 0) || (align_sats != 0))) begin
      error("saturation with a schedule that must not overflow");
    end
    if ($test$plusargs("want_sat") && (fft_sats + align_sats == 0)) begin
      error("no saturation counted where the stimulus must overflow");
    end
    if (cfg.pass == 4) begin
      foreach (pass_result_exp[l]) pass_result_exp[l] = cfg.out_exp;
    end
    $display("pass %0d N=%0d lines=%0d inverse=%0b sched=%03h: %0d beats in, %0d out", cfg.pass,
             size, cfg.lines, cfg.inverse, cfg.schedule, beats, out_beats);
    if (cfg.pass == 1) begin
      $display("  band window of %0d bins from %0d", cfg.band_bins, cfg.band_lo);
    end
    $display("  first output after %0d cycles, done after %0d cycles", first_out - first_in,
             done_cycle - first_in);
    $display("  FFT saturations %0d, alignment saturations %0d", fft_sats, align_sats);
  endtask

  // ---------------------------------------------------------------------------
  // Double-precision checks
  // ---------------------------------------------------------------------------
  function automatic real norm_of(creal_t line[]);
    real total = 0.0;
    foreach (line[i]) total += line[i].re * line[i].re + line[i].im * line[i].im;
    return $sqrt(total);
  endfunction

  function automatic void to_real(input cval_t line[], input int exponent, output creal_t result[]);
    result = new[line.size()];
    foreach (line[i]) begin
      result[i].re = real'(line[i].re) * $pow(2.0, exponent);
      result[i].im = real'(line[i].im) * $pow(2.0, exponent);
    end
  endfunction

  // Parseval: the output norm is sqrt(N) times the input norm within the bound
  function automatic void check_parseval(pass_cfg_t cfg, cline_t data[], cline_t result[],
                                         int result_exp[]);
    int  size = 1 << cfg.log2_n;
    real worst = 0.0;
    foreach (data[l]) begin
      creal_t x[];
      creal_t y[];
      real    input_norm;
      real    bound;
      real    difference;
      to_real(data[l], cfg.align_exp, x);
      to_real(result[l], result_exp[l], y);
      input_norm = norm_of(x);
      bound = error_bound(cfg.log2_n, cfg.schedule, cfg.align_exp, result_exp[l], input_norm);
      difference = norm_of(y) - $sqrt(real'(size)) * input_norm;
      if ((difference > bound) || (difference < -bound)) begin
        error($sformatf("line %0d: Parseval difference %g beyond bound %g", l, difference, bound));
      end
      if (((difference < 0.0) ? -difference : difference) / bound > worst) begin
        worst = ((difference < 0.0) ? -difference : difference) / bound;
      end
    end
    $display("Parseval: largest difference %.3f of its bound", worst);
  endfunction

  // Pass 1: the bins of the band window match a double-precision transform of
  // the input within the error bound of the whole line
  function automatic void check_band(pass_cfg_t cfg, cline_t data[], cline_t result[],
                                     int result_exp[]);
    real worst = 0.0;
    foreach (data[l]) begin
      creal_t x[];
      creal_t y[];
      creal_t reference[];
      real    error_norm = 0.0;
      real    bound;
      to_real(data[l], cfg.align_exp, x);
      to_real(result[l], result_exp[l], y);
      fft_double(x, cfg.inverse, reference);
      for (int c = 0; c < cfg.band_bins / 2; c++) begin
        int  bin = band_bin(cfg, c);
        real dr = y[bin].re - reference[bin].re;
        real di = y[bin].im - reference[bin].im;
        error_norm += dr * dr + di * di;
      end
      error_norm = $sqrt(error_norm);
      bound = error_bound(cfg.log2_n, cfg.schedule, cfg.align_exp, result_exp[l], norm_of(x));
      if (error_norm > bound) begin
        error($sformatf("line %0d: band error %g beyond bound %g", l, error_norm, bound));
      end
      if (error_norm / bound > worst) worst = error_norm / bound;
    end
    $display("band window: largest error %.3f of its bound", worst);
  endfunction

  function automatic bit full_band(pass_cfg_t cfg);
    return (cfg.pass != 1) || (cfg.band_bins == (2 << cfg.log2_n));
  endfunction

  // Band window of pass 1 at random, in multiples of 32 bins of the 2N grid
  function automatic void random_band(inout pass_cfg_t cfg);
    int grid = 2 << cfg.log2_n;
    cfg.band_bins = 32 * $urandom_range(grid / 32, 1);
    cfg.band_lo   = -(grid / 2) + 32 * $urandom_range((grid - cfg.band_bins) / 32, 0);
  endfunction

  // Forward then inverse returns N times the input within the bound
  function automatic void check_identity(pass_cfg_t cfg, cline_t data[], cline_t spectrum[],
                                         int spectrum_exp[], cline_t result[], int result_exp[]);
    int  size = 1 << cfg.log2_n;
    real worst = 0.0;
    foreach (data[l]) begin
      creal_t x[];
      creal_t y[];
      real    error_norm = 0.0;
      real    bound;
      to_real(data[l], 0, x);
      to_real(result[l], spectrum_exp[l] + result_exp[l], y);
      foreach (x[i]) begin
        real dr = y[i].re - size * x[i].re;
        real di = y[i].im - size * x[i].im;
        error_norm += dr * dr + di * di;
      end
      error_norm = $sqrt(error_norm);
      bound = $sqrt(
          real'(size)
      ) * error_bound(
          cfg.log2_n, cfg.schedule, 0, spectrum_exp[l], norm_of(x)
      ) + error_bound(
          cfg.log2_n,
          cfg.schedule,
          spectrum_exp[l],
          spectrum_exp[l] + result_exp[l],
          $sqrt(
              real'(size)
          ) * norm_of(
              x)
      );
      if (error_norm > bound) begin
        error($sformatf("line %0d: identity error %g beyond bound %g", l, error_norm, bound));
      end
      if (error_norm / bound > worst) worst = error_norm / bound;
    end
    $display("identity: largest error %.3f of its bound", worst);
  endfunction

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    pass_cfg_t cfg;
    cline_t    data          [];
    cline_t    result        [];
    int        result_exp    [];
    int        repeats;
    int        mode;
    int        abort_kind;
    int        random_passes;

    repeats = 1;
    mode = DATA_SCALED;
    abort_kind = 0;

    cfg.pass = 2;
    cfg.log2_n = 6;
    cfg.lines = 16;
    cfg.inverse = 1'b0;
    cfg.schedule = 10'h3fe;
    cfg.out_exp = 0;
    cfg.align_exp = 0;
    cfg.band_lo = 0;
    cfg.band_bins = 0;
    void'($value$plusargs("pass=%d", cfg.pass));
    void'($value$plusargs("log2n=%d", cfg.log2_n));
    void'($value$plusargs("lines=%d", cfg.lines));
    void'($value$plusargs("inverse=%d", cfg.inverse));
    void'($value$plusargs("sched=%h", cfg.schedule));
    void'($value$plusargs("out_exp=%d", cfg.out_exp));
    void'($value$plusargs("align_exp=%d", cfg.align_exp));
    void'($value$plusargs("band_lo=%d", cfg.band_lo));
    void'($value$plusargs("band_bins=%d", cfg.band_bins));
    if (cfg.band_bins == 0) begin
      cfg.band_lo   = -(1 << cfg.log2_n);
      cfg.band_bins = 2 << cfg.log2_n;
    end
    void'($value$plusargs("stall_in=%d", stall_in));
    void'($value$plusargs("stall_out=%d", stall_out));
    void'($value$plusargs("data=%d", mode));
    void'($value$plusargs("repeats=%d", repeats));
    void'($value$plusargs("abort=%d", abort_kind));
    data_mode = data_mode_e'(mode);

    for (int l = 0; l < NUM_LANES; l++) in_data[l] = '0;
    watchdog_limit = 1000;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Pass aborted in mid-traffic, then a pass started in the first cycle
    // after the abort ends
    if (abort_kind != 0) begin
      make_lines(cfg, data);
      run_pass(cfg, data, 1000 + $urandom_range(500), abort_kind);
    end

    for (int r = 0; r < repeats; r++) begin
      make_lines(cfg, data);
      run_pass(cfg, data);
      result     = pass_result;
      result_exp = pass_result_exp;
      // The rounding bound holds only without saturation, and not for a line
      // exponent clamped to 8 bits
      if ((cfg.pass != 4) && (last_sats == 0) && !$test$plusargs("no_parseval")) begin
        if (full_band(cfg)) check_parseval(cfg, data, result, result_exp);
        if (cfg.pass == 1) check_band(cfg, data, result, result_exp);
      end
      // Forward then inverse on the same lines
      if ($test$plusargs("identity")) begin
        pass_cfg_t inverse_cfg;
        cline_t    back        [];
        int        back_exp    [];
        inverse_cfg = cfg;
        inverse_cfg.pass = 3;
        inverse_cfg.inverse = !cfg.inverse;
        run_pass(inverse_cfg, result);
        back     = pass_result;
        back_exp = pass_result_exp;
        check_identity(cfg, data, result, result_exp, back, back_exp);
      end
    end

    // The four passes of a job back to back, with the sizes, directions and
    // line counts of a record of 2^log2n samples and a random schedule and
    // exponents for each
    if ($test$plusargs("job")) begin
      pass_cfg_t job_cfg;
      int        axial;
      axial = cfg.log2_n;
      if ($test$plusargs("random_band")) random_band(cfg);
      for (int p = 1; p <= 4; p++) begin
        job_cfg = cfg;
        job_cfg.pass = p;
        job_cfg.log2_n = (p % 2 == 1) ? axial : 7;
        job_cfg.lines = (p % 2 == 1) ? 128 : ((p == 2) ? cfg.band_bins : (1 << axial));
        job_cfg.inverse = (p >= 3);
        job_cfg.schedule = 10'h3fe ^ (10'(1) << $urandom_range(9));
        job_cfg.align_exp = $urandom_range(20) - 10;
        job_cfg.out_exp = $urandom_range(12);
        make_lines(job_cfg, data);
        run_pass(job_cfg, data);
      end
    end

    // Passes with random settings, back to back
    if ($value$plusargs("random_passes=%d", random_passes)) begin
      pass_cfg_t random_cfg;
      for (int r = 0; r < random_passes; r++) begin
        random_cfg = cfg;
        random_cfg.pass = $urandom_range(4, 1);
        random_cfg.log2_n = (random_cfg.pass == 4) ? $urandom_range(FFT_MAX_LOG2 - 1, 6) :
            $urandom_range(FFT_MAX_LOG2, 6);
        random_cfg.lines = 16 * $urandom_range(4, 1);
        random_cfg.inverse = ($urandom_range(1) == 1);
        random_cfg.schedule = 10'($urandom);
        random_cfg.align_exp = $urandom_range(40) - 20;
        random_cfg.out_exp = $urandom_range(40) - 20;
        random_band(random_cfg);
        data_mode = data_mode_e'($urandom_range(3));
        make_lines(random_cfg, data);
        run_pass(random_cfg, data);
        if ((random_cfg.pass != 4) && (last_sats == 0)) begin
          if (full_band(random_cfg)) check_parseval(random_cfg, data, pass_result, pass_result_exp);
          if (random_cfg.pass == 1) check_band(random_cfg, data, pass_result, pass_result_exp);
        end
      end
    end

    repeat (10) @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "mismatches");
    end
    $finish;
  end

endmodule
