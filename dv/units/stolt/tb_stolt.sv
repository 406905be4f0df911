// =============================================================================
// tb_stolt.sv : Stolt interpolator testbench against the bit-exact model
// =============================================================================

module tb_stolt #(
    parameter int NUM_LANES    = 4,
    parameter int FFT_MAX_LOG2 = 10,
    parameter bit SINC_EN      = 1'b1
);
  import rdg_pkg::*;
  import rdg_stolt_pkg::*;
  import rdg_stolt_model_pkg::*;

  localparam int SLOTS = LINES_IN_FLIGHT / NUM_LANES;
  localparam int SAT_W = $clog2(2 * NUM_LANES + 1);
  localparam int WATCHDOG = 400000;
  localparam int RESTART_STEP = 12;
  localparam real PI = 3.14159265358979323846;

  logic                       clk;
  logic                       rst_n;
  logic                       start;
  logic                       flush;
  logic                       done;
  job_const_t                 jc;
  logic                       in_valid;
  logic                       in_ready;
  logic                       sinc;
  cplx16_t    [NUM_LANES-1:0][1:0] in_data;
  logic       [  STRIP_W-1:0] in_strip;
  logic       [   LINE_W-1:0] in_line;
  logic       [    POS_W-1:0] in_pos;
  logic                       in_last;
  logic                       out_valid;
  logic                       out_ready;
  cplx16_t    [NUM_LANES-1:0] out_data;
  logic       [  STRIP_W-1:0] out_strip;
  logic       [   LINE_W-1:0] out_line;
  logic       [    POS_W-1:0] out_pos;
  logic                       out_last;
  logic       [    SAT_W-1:0] sat_inc;
  logic                       share_valid;
  logic       [   MANT_W-1:0] share_mant;
  logic                       share_out_valid;
  logic       [  RECIP_W-1:0] share_recip;

  rdg_stolt #(
      .NUM_LANES   (NUM_LANES),
      .FFT_MAX_LOG2(FFT_MAX_LOG2),
      .SINC_EN     (SINC_EN)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (start),
      .i_const      (jc),
      .i_sinc       (sinc),
      .i_flush      (flush),
      .o_done       (done),
      .i_valid      (in_valid),
      .o_ready      (in_ready),
      .i_data       (in_data),
      .i_strip      (in_strip),
      .i_line       (in_line),
      .i_pos        (in_pos),
      .i_last       (in_last),
      .o_valid      (out_valid),
      .i_ready      (out_ready),
      .o_data       (out_data),
      .o_strip      (out_strip),
      .o_line       (out_line),
      .o_pos        (out_pos),
      .o_last       (out_last),
      .o_sat_inc    (sat_inc),
      .i_share_valid(share_valid),
      .i_share_mant (share_mant),
      .o_share_valid(share_out_valid),
      .o_share_recip(share_recip)
  );

  // ---------------------------------------------------------------------------
  // Clock, watchdog, settings
  // ---------------------------------------------------------------------------
  initial clk = 1'b0;
  always #5 clk = ~clk;

  int          cycles;
  int          errors;
  int          log2_n;
  int          n_points;
  int          band_rows;
  int          in_stall;
  int          out_stall;
  int          restarts;
  string       test_case;
  stolt_const_t model_const;
  sinc_table_t sinc_rows;
  cplx_t       column[LAT_SIZE][];
  int          expected_sat;
  int          seen_sat;
  int          valid_bins;
  int          pushed_off;
  int          evanescent_columns;
  int          late_columns;
  int          max_refill;
  int          refills[4];
  real         err_energy;
  real         ref_energy;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("watchdog expired after %0d cycles", cycles);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Constants of a case
  // ---------------------------------------------------------------------------
  task automatic set_case(input real angle_deg, input real rho, input int demod, input int band_lo,
                          input int band_hi, input int rec_len);
    real theta;
    real beta;
    theta = angle_deg * PI / 180.0;
    beta = n_points / (256.0 * rho);
    jc = '0;
    jc.co = CO_W'(longint'($floor($cos(theta) * 16777216.0)));
    jc.sq = SQ_W'(longint'($floor(beta * $sin(theta) * 4294967296.0 + 0.5)));
    jc.bq = BQ_W'(longint'($floor(beta * beta * 16777216.0 + 0.5)));
    jc.f_base = FBASE_W'((longint'(2 * demod - 16384) <<< log2_n) >>> 7);
    jc.row_lo = ROW_W'(band_lo + n_points / 2);
    jc.row_hi = ROW_W'(band_hi + n_points / 2);
    jc.rstep = RSTEP_W'(rec_len << (10 - log2_n));
    jc.log2_n = LOG2N_W'(log2_n);
    band_rows = band_hi - band_lo + 1;
    model_const.co = longint'(jc.co);
    model_const.sq = longint'($signed(jc.sq));
    model_const.bq = longint'(jc.bq);
    model_const.f_base = longint'($signed(jc.f_base));
    model_const.band_start = n_points + band_lo;
    model_const.band_last = band_rows - 1;
    model_const.rstep = longint'(jc.rstep);
    $display("case %s: co %0d sq %0d bq %0d f_base %0d band %0d..%0d rstep %0d", test_case,
             jc.co, $signed(jc.sq), jc.bq, $signed(jc.f_base), band_lo, band_hi, jc.rstep);
  endtask

  function automatic void set_sinc(input bit value);
    sinc = value;
    model_const.sinc = value && SINC_EN;
  endfunction

  real column_freq[LAT_SIZE];
  real column_phase[LAT_SIZE];

  task automatic fill_columns(input string kind);
    for (int q = 0; q < LAT_SIZE; q++) begin
      column[q] = new[band_rows];
      column_freq[q] = (($urandom_range(4000) / 1000.0) - 2.0) / 10.0;
      column_phase[q] = $urandom_range(1000) / 1000.0;
      for (int r = 0; r < band_rows; r++) begin
        if (kind == "smooth") begin
          real angle;
          angle = 2.0 * PI * (column_freq[q] * r + column_phase[q]);
          column[q][r].re = int'($floor(20000.0 * $cos(angle) + 0.5));
          column[q][r].im = int'($floor(20000.0 * $sin(angle) + 0.5));
        end else if (kind == "full" && ($urandom_range(3) == 0)) begin
          column[q][r].re = $urandom_range(1) ? 32767 : -32768;
          column[q][r].im = $urandom_range(1) ? 32767 : -32768;
        end else begin
          column[q][r].re = $signed($urandom_range(40000)) - 20000;
          column[q][r].im = $signed($urandom_range(40000)) - 20000;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  task automatic drive_pass();
    for (int g = 0; g < LAT_SIZE / LINES_IN_FLIGHT; g++) begin
      for (int i = 0; i < band_rows / 2; i++) begin
        for (int s = 0; s < SLOTS; s++) begin
          while ($urandom_range(
              99
          ) < in_stall) begin
            in_valid <= 1'b0;
            @(posedge clk);
          end
          in_valid <= 1'b1;
          in_strip <= STRIP_W'(g);
          in_line  <= LINE_W'(s * NUM_LANES);
          in_pos   <= POS_W'(i);
          in_last  <= (i == band_rows / 2 - 1) && (s == SLOTS - 1);
          for (int l = 0; l < NUM_LANES; l++) begin
            for (int h = 0; h < 2; h++) begin
              in_data[l][h].re <= SAMPLE_W'(column[g*16+s*NUM_LANES+l][2*i+h].re);
              in_data[l][h].im <= SAMPLE_W'(column[g*16+s*NUM_LANES+l][2*i+h].im);
            end
          end
          @(posedge clk);
          while (!in_ready) @(posedge clk);
        end
      end
    end
    in_valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  int beats_seen;
  int last_r0[LAT_SIZE];

  task automatic check_pass();
    int total;
    total = LAT_SIZE * n_points / NUM_LANES;
    beats_seen = 0;
    while (beats_seen < total) begin
      out_ready <= ($urandom_range(99) >= out_stall);
      @(posedge clk);
      if (sat_inc != 0) seen_sat += int'(sat_inc);
      if (out_valid && out_ready) begin
        int g;
        int s;
        int k;
        g = beats_seen / (n_points * SLOTS);
        k = (beats_seen / SLOTS) % n_points;
        s = beats_seen % SLOTS;
        if (out_strip != STRIP_W'(g) || out_line != LINE_W'(s * NUM_LANES) ||
            out_pos != POS_W'(k) || out_last != ((k == n_points - 1) && (s == SLOTS - 1))) begin
          errors++;
          $error("beat %0d: order strip %0d line %0d pos %0d, expected %0d %0d %0d", beats_seen,
                 out_strip, out_line, out_pos, g, s * NUM_LANES, k);
        end
        for (int l = 0; l < NUM_LANES; l++) begin
          int q;
          int kx;
          stolt_bin_t bin;
          q   = g * 16 + s * NUM_LANES + l;
          kx  = (q < 64) ? q : q - 128;
          bin = stolt_bin(model_const, sinc_rows, k, kx, column[q], expected_sat);
          if (k == 0) last_r0[q] = -1000000;
          if (bin.prop && last_r0[q] > -1000000 && bin.r0 < last_r0[q]) begin
            errors++;
            $error("line %0d pos %0d: source row %0d below %0d", q, k, bin.r0, last_r0[q]);
          end
          if (bin.valid) begin
            valid_bins++;
            if (last_r0[q] >= 0 && bin.r0 - last_r0[q] < 4) begin
              refills[bin.r0-last_r0[q]]++;
              if (bin.r0 - last_r0[q] > max_refill) max_refill = bin.r0 - last_r0[q];
            end
            // Rows near the band edges are interpolated against zeros, so they
            // are left out of the error measure
            if (test_case == "smooth" && bin.r0 >= 2 && bin.r0 + 3 <= model_const.band_last) begin
              real pos_real;
              real angle;
              real re_ideal;
              real im_ideal;
              pos_real = bin.r0 + (bin.mu / 4096.0);
              angle = 2.0 * PI * (column_freq[q] * pos_real + column_phase[q]);
              re_ideal = 20000.0 * $cos(angle) * bin.w / 262144.0;
              im_ideal = 20000.0 * $sin(angle) * bin.w / 262144.0;
              err_energy += (bin.u.re - re_ideal) ** 2 + (bin.u.im - im_ideal) ** 2;
              ref_energy += re_ideal ** 2 + im_ideal ** 2;
            end
          end else if (bin.prop && bin.r0 > model_const.band_last) begin
            pushed_off++;
          end
          if (bin.prop) last_r0[q] = bin.r0;
          if ($signed(out_data[l].re) !== bin.y.re || $signed(out_data[l].im) !== bin.y.im) begin
            errors++;
            if (errors < 20) begin
              $error("line %0d pos %0d: got %0d %0d, expected %0d %0d (valid %0d)", q, k,
                     $signed(out_data[l].re), $signed(out_data[l].im), bin.y.re, bin.y.im,
                     bin.valid);
            end
          end
        end
        beats_seen++;
      end
    end
    out_ready <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Shared reciprocal
  // ---------------------------------------------------------------------------
  task automatic check_share();
    longint unsigned mant;
    for (int i = 0; i < 16; i++) begin
      mant = (64'd1 << 24) + (i == 0 ? 0 : {$urandom} % (64'd1 << 24));
      share_valid <= 1'b1;
      share_mant  <= MANT_W'(mant);
      @(posedge clk);
      share_valid <= 1'b0;
      while (!share_out_valid) @(posedge clk);
      if (longint'(share_recip) != recip(mant)) begin
        errors++;
        $error("shared reciprocal of %0d: got %0d, expected %0d", mant, share_recip, recip(mant));
      end
    end
  endtask

  task automatic run_pass();
    int done_seen;
    int pass_start;
    expected_sat = 0;
    seen_sat = 0;
    @(posedge clk);
    start <= 1'b1;
    pass_start = cycles;
    @(posedge clk);
    start <= 1'b0;
    fork
      drive_pass();
      check_pass();
    join
    $display("pass of %0d output beats took %0d cycles", LAT_SIZE * n_points / NUM_LANES,
             cycles - pass_start);
    // The pass must stay bound by its outputs, with one strip's load ahead
    if (test_case == "budget" && cycles - pass_start > LAT_SIZE * n_points / NUM_LANES + 1024)
    begin
      errors++;
      $error("the pass is not bound by its outputs");
    end
    done_seen = 0;
    repeat (4) begin
      if (done) done_seen++;
      @(posedge clk);
    end
    if (done_seen != 1) begin
      errors++;
      $error("o_done seen %0d times", done_seen);
    end
    if (seen_sat != expected_sat) begin
      errors++;
      $error("saturations: counted %0d, expected %0d", seen_sat, expected_sat);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    real sinc_error_db;
    real linear_error_db;
    cycles = 0;
    errors = 0;
    valid_bins = 0;
    pushed_off = 0;
    late_columns = 0;
    max_refill = 0;
    refills = '{default: 0};
    rst_n = 1'b0;
    start = 1'b0;
    flush = 1'b0;
    sinc = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    share_valid = 1'b0;
    share_mant = '0;
    jc = '0;
    in_data = '0;
    in_strip = '0;
    in_line = '0;
    in_pos = '0;
    in_last = 1'b0;
    sinc_rows = sinc_table();
    if (!$value$plusargs("case=%s", test_case)) test_case = "unit";
    if (!$value$plusargs("log2_n=%d", log2_n)) log2_n = 6;
    if (!$value$plusargs("in_stall=%d", in_stall)) in_stall = 20;
    if (!$value$plusargs("out_stall=%d", out_stall)) out_stall = 20;
    n_points = 1 << log2_n;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check_share();

    // Bands on the 2N grid, multiples of 32 bins
    case (test_case)
      "unit": set_case(0.0, 0.974, 16384, -n_points, n_points - 1, n_points);
      "steer": set_case(20.0, 0.974, 16384, -n_points, n_points - 1, n_points / 2);
      "refill": set_case(30.0, 0.974, 16384, -n_points, n_points - 1, n_points);
      "steep": set_case(30.0, 0.974, 16384, -n_points / 2, n_points / 2 - 1, n_points);
      "evanescent": set_case(30.0, 0.25, 16384, -n_points, n_points / 2 - 1, n_points);
      "lowdemod": set_case(10.0, 0.974, 4096, -n_points, n_points - 1, n_points);
      "dead": set_case(0.0, 0.974, 4096, -n_points, -n_points + 31, n_points);
      "smooth": set_case(10.0, 0.974, 16384, -n_points, n_points - 1, n_points);
      "budget": set_case(20.0, 0.974, 16384, -3 * n_points / 4, 3 * n_points / 4 - 1, n_points);
      "late": set_case(10.0, 0.25, 4096, -n_points, n_points - 1, n_points);
      default: $fatal(1, "unknown case %s", test_case);
    endcase
    set_sinc($test$plusargs("sinc"));
    fill_columns(test_case == "smooth" ? "smooth" : (test_case == "steer" ? "full" : "random"));

    // Offer a beat in the first cycle after reset: it must not be taken
    in_valid <= 1'b1;
    @(posedge clk);
    if (in_ready) begin
      errors++;
      $error("input accepted before the pass started");
    end
    in_valid <= 1'b0;

    err_energy = 0.0;
    ref_energy = 1.0e-30;
    run_pass();

    // The same columns with the other interpolation
    if (test_case == "smooth") begin
      sinc_error_db = 10.0 * $log10(err_energy / ref_energy + 1.0e-30);
      set_sinc(1'b0);
      err_energy = 0.0;
      ref_energy = 1.0e-30;
      run_pass();
      linear_error_db = 10.0 * $log10(err_energy / ref_energy + 1.0e-30);
      $display("interpolation error against the exact column: sinc %0.1f dB, linear %0.1f dB",
               sinc_error_db, linear_error_db);
      if (SINC_EN && (sinc_error_db > linear_error_db - 15.0 || sinc_error_db > -40.0)) begin
        errors++;
        $error("the sinc is not at least 15 dB better than linear and below -40 dB");
      end
    end

    // Reset in the middle of a pass, then a full pass
    if ($test$plusargs("reset_mid")) begin
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      fork
        begin
          drive_pass();
        end
        begin
          repeat (n_points * 3) @(posedge clk);
        end
      join_any
      disable fork;
      rst_n <= 1'b0;
      in_valid <= 1'b0;
      repeat (2) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      if (out_valid || in_ready) begin
        errors++;
        $error("state left after reset");
      end
      run_pass();
    end

    // Flush in the middle of a pass, then a full pass
    if ($test$plusargs("flush_mid")) begin
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      fork
        drive_pass();
        repeat (n_points * 2) @(posedge clk);
      join_any
      disable fork;
      flush <= 1'b1;
      in_valid <= 1'b0;
      @(posedge clk);
      flush <= 1'b0;
      @(posedge clk);
      run_pass();
    end

    // Restarts while the last positions of strip 0 or 1 are still in the
    // pipeline. Flushes and resets alternate, and every fourth restart
    // lands RESTART_STEP output beats earlier. A full checked pass follows each,
    // and the output of the abandoned pass is drained unchecked.
    if ($value$plusargs("restarts=%d", restarts)) begin
      for (int j = 0; j < restarts; j++) begin
        int restart_beat;
        restart_beat = ((j / 2) % 2 + 1) * n_points * SLOTS - RESTART_STEP * (j / 4 + 1);
        start <= 1'b1;
        @(posedge clk);
        start <= 1'b0;
        fork
          drive_pass();
          forever begin
            out_ready <= ($urandom_range(99) >= out_stall);
            @(posedge clk);
          end
          begin
            int seen;
            seen = 0;
            while (seen < restart_beat) begin
              @(posedge clk);
              if (out_valid && out_ready) seen++;
            end
          end
        join_any
        disable fork;
        in_valid  <= 1'b0;
        out_ready <= 1'b0;
        if (j % 2 == 0) begin
          flush <= 1'b1;
          @(posedge clk);
          flush <= 1'b0;
        end else begin
          rst_n <= 1'b0;
          repeat (2) @(posedge clk);
          rst_n <= 1'b1;
        end
        @(posedge clk);
        if (out_valid || in_ready) begin
          errors++;
          $error("state left after restart %0d", j);
        end
        run_pass();
      end
    end

    for (int q = 0; q < LAT_SIZE; q++) begin
      int k;
      k = 0;
      while (k < n_points) begin
        stolt_bin_t bin;
        int dummy;
        bin = stolt_bin(model_const, sinc_rows, k, (q < 64) ? q : q - 128, column[q], dummy);
        if (bin.valid) begin
          if (k > 0 && bin.r0 + 3 >= model_const.band_last) late_columns++;
          break;
        end
        k++;
      end
      if (k == n_points) evanescent_columns++;
    end

    $display("cycles %0d, valid bins %0d, pushed off %0d, all-invalid columns %0d", cycles,
             valid_bins, pushed_off, evanescent_columns);
    $display("columns whose first valid bin follows invalid ones at the band top: %0d",
             late_columns);
    $display("source steps between valid bins: 0: %0d, 1: %0d, 2: %0d, 3: %0d", refills[0],
             refills[1], refills[2], refills[3]);
    if ((test_case == "steer" || test_case == "refill") && refills[2] == 0) begin
      errors++;
      $error("no output needed a refill of two rows");
    end
    if (test_case == "refill" && refills[3] == 0) begin
      errors++;
      $error("no output needed a refill of three rows");
    end
    if (test_case == "steep" && pushed_off == 0) begin
      errors++;
      $error("no source bin was pushed off the band window");
    end
    if (test_case == "late" && late_columns == 0) begin
      errors++;
      $error("no column had its first valid bin at the band top after invalid bins");
    end
    if (test_case == "evanescent" && evanescent_columns == 0) begin
      errors++;
      $error("no entirely evanescent column was exercised");
    end
    if (test_case == "dead" && (valid_bins != 0 || evanescent_columns != LAT_SIZE)) begin
      errors++;
      $error("%0d valid bins and %0d all-invalid columns, expected none and %0d", valid_bins,
             evanescent_columns, LAT_SIZE);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("mismatches");
    end
    $finish;
  end

endmodule
