// =============================================================================
// tb_job_const.sv : per-job constants against the step model and float values
// =============================================================================

module tb_job_const;
  import rdg_pkg::*;
  import rdg_stolt_pkg::*;
  import rdg_stolt_model_pkg::*;

  localparam int NUM_LANES = 4;
  localparam int JOBS = 200;
  localparam int WATCHDOG = 200000;
  localparam real PI = 3.14159265358979323846;
  localparam longint unsigned MASK32 = 64'hFFFF_FFFF;

  logic clk;
  logic rst_n;
  logic start;
  logic busy;
  logic done;
  job_const_t result;
  logic signed [15:0] angle;
  logic [15:0] speed;
  logic [LEN_W-1:0] rec_len;
  logic [15:0] demod;
  logic signed [LEN_W-1:0] band_lo;
  logic signed [LEN_W-1:0] band_hi;
  logic signed [15:0] time_offset;
  logic [15:0] pitch;
  logic [15:0] rate;
  logic rcp_req;
  logic [MANT_W-1:0] rcp_mant;
  logic rcp_valid;
  logic [RECIP_W-1:0] rcp_recip;

  rdg_job_const u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (start),
      .i_flush      (1'b0),
      .i_angle      (angle),
      .i_sound_speed(speed),
      .i_rec_len    (rec_len),
      .i_demod      (demod),
      .i_band_lo    (band_lo),
      .i_band_hi    (band_hi),
      .i_time_offset(time_offset),
      .i_pitch      (pitch),
      .i_rate       (rate),
      .o_busy       (busy),
      .o_done       (done),
      .o_const      (result),
      .o_rcp_valid  (rcp_req),
      .o_rcp_mant   (rcp_mant),
      .i_rcp_valid  (rcp_valid),
      .i_rcp_recip  (rcp_recip)
  );

  // The idle Stolt unit lends its reciprocal
  rdg_stolt #(
      .NUM_LANES(NUM_LANES)
  ) u_stolt (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (1'b0),
      .i_const      ('0),
      .i_flush      (1'b0),
      .o_done       (),
      .i_valid      (1'b0),
      .o_ready      (),
      .i_data       ('0),
      .i_strip      ('0),
      .i_line       ('0),
      .i_pos        ('0),
      .i_last       (1'b0),
      .o_valid      (),
      .i_ready      (1'b1),
      .o_data       (),
      .o_strip      (),
      .o_line       (),
      .o_pos        (),
      .o_last       (),
      .o_sat_inc    (),
      .i_share_valid(rcp_req),
      .i_share_mant (rcp_mant),
      .o_share_valid(rcp_valid),
      .o_share_recip(rcp_recip)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycles;
  int errors;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("watchdog expired after %0d cycles", cycles);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Step model
  // ---------------------------------------------------------------------------
  function automatic void rcp(input longint x, output longint y, output int e);
    longint unsigned mant;
    e = msb_index(x);
    mant = (e <= 24) ? (x << (24 - e)) : (x >> (e - 24));
    y = longint'(recip(mant));
  endfunction

  function automatic longint shr(input wide_t value, input int shift);
    return longint'(value >>> shift);
  endfunction

  longint model_sn;

  // Cosine and sine of the angle, 26 fractional bits, by the Taylor steps
  function automatic void angle_trig(output longint cs, output longint sn);
    longint w, h;
    w  = longint'(angle) * longint'(angle);
    h  = 48'sd23490191047872 - shr(wide_t'(w) * 48'sd33119841849787, 33);
    h  = 48'sd35700809414326 - shr(wide_t'(w) * h, 31);
    h  = 48'sd43406979202188 - shr(wide_t'(w) * h, 30);
    cs = (64'sd1 <<< 26) - shr(wide_t'(w) * h, 47);
    h  = 48'sd21084746179262 - shr(wide_t'(w) * 48'sd23122011520744, 33);
    h  = 48'sd22431480116651 - shr(wide_t'(w) * h, 32);
    h  = 48'sd22727841162686 - shr(wide_t'(w) * h, 31);
    h  = 48'sd27633741218861 - shr(wide_t'(w) * h, 29);
    sn = shr(wide_t'(h) * angle, 32);
  endfunction

  function automatic job_const_t model();
    job_const_t k;
    int n, ec, er, xr;
    longint cs, sn, pr, yc, rho, d, d0, gd, fb, bm, yr;
    n = 6;
    while ((1 << n) < rec_len) n++;
    angle_trig(cs, sn);
    model_sn = sn;
    pr = longint'(pitch) * longint'(rate);
    rcp(longint'(speed), yc, ec);
    rho = shr(wide_t'(pr) * yc, 9 + ec);
    d = shr(wide_t'(rho) * sn, 24);
    xr = (angle < 0) ? 63 : 0;
    d0 = (longint'(rec_len) <<< 33) + (longint'(time_offset) <<< 28) - xr * d;
    gd = 2 * longint'(demod) - 16384;
    fb = (longint'(demod) <<< n) + (longint'(band_lo) <<< 13);
    bm = longint'(band_lo) - longint'(band_hi);
    k = '0;
    k.p1_inc = PHASE_W'((64'd1 << 32) - (64'd1 << (31 - n)));
    k.p2_inc_step = PHASE_W'(d >>> (n + 2));
    k.p2_start_step = PHASE_W'(d0 >>> (n + 2));
    k.p2_inc0 = PHASE_W'(shr(wide_t'(fb) * d, n + 16));
    k.p2_start0 = PHASE_W'(shr(wide_t'(fb) * d0, n + 16));
    k.p2_inc_jump = PHASE_W'(shr(wide_t'(bm) * d, n + 3));
    k.p2_start_jump = PHASE_W'(shr(wide_t'(bm) * d0, n + 3));
    k.p2_half_strips = HALF_STRIPS_W'((band_hi - band_lo + 1) / 32);
    rcp(rho, yr, er);
    k.bq = BQ_W'(shr(wide_t'(yr) * yr, 2 * er - 2 * n - 22));
    k.sq = SQ_W'(shr(wide_t'(yr) * sn, er - n - 5));
    k.co = CO_W'(cs >>> 2);
    k.f_base = FBASE_W'((gd <<< n) >>> 7);
    k.row_lo = ROW_W'(band_lo + (1 << (n - 1)));
    k.row_hi = ROW_W'(band_hi + (1 << (n - 1)));
    k.rstep = RSTEP_W'(longint'(rec_len) << (10 - n));
    k.log2_n = LOG2N_W'(n);
    return k;
  endfunction

  // Float values of the geometry, to catch a step table that is wrong itself
  function automatic real abs_err(input real got, input real want, input real scale);
    return ((got - want) < 0 ? (want - got) : (got - want)) / scale;
  endfunction

  // Distance of two phases in turns, in [-1/2, 1/2)
  function automatic real turn_diff(input real a, input real b);
    real x;
    x = a - b;
    return x - $floor(x + 0.5);
  endfunction

  // Pass-2 phase of line c at channel x from the constants, as the NCO forms it
  function automatic real ramp_phase(input job_const_t k, input int c, input int x);
    longint unsigned start_phase;
    longint unsigned inc;
    start_phase = longint'(k.p2_start0) + longint'(c) * longint'(k.p2_start_step);
    inc = longint'(k.p2_inc0) + longint'(c) * longint'(k.p2_inc_step);
    if (c >= 16 * int'(k.p2_half_strips)) begin
      start_phase += longint'(k.p2_start_jump);
      inc += longint'(k.p2_inc_jump);
    end
    return real'((start_phase + longint'(x) * inc) & MASK32) / (2.0 ** 32);
  endfunction

  // The sine term is compared as an absolute error of sin(theta), because the
  // steps resolve the sine to 2^-26 whatever the angle.
  task automatic check_float(input job_const_t k);
    real theta, cs, sn, rho, n_pts, beta, co_got, sq_got, bq_got;
    int b_bins;
    int lines  [4];
    n_pts = real'(1 << k.log2_n);
    theta = real'(angle) / 65536.0 * 2.0 * PI;
    cs = $cos(theta);
    sn = $sin(theta);
    rho = real'(pitch) * real'(rate) / (real'(speed) * 65536.0);
    beta = n_pts / (256.0 * rho);
    co_got = real'(k.co) / (2.0 ** 24);
    sq_got = real'($signed(k.sq)) / (2.0 ** 32);
    bq_got = real'(k.bq) / (2.0 ** 24);
    if (abs_err(
            co_got, cs, 1.0
        ) > 2e-7 || abs_err(
            sq_got, beta * sn, beta
        ) > 5e-7 || abs_err(
            bq_got, beta * beta, 1e-6 * beta * beta + 2.0 ** -23
        ) > 1.0) begin
      errors++;
      $error("angle %0d: float check co %f/%f sq %f/%f bq %f/%f", angle, co_got, cs, sq_got,
             beta * sn, bq_got, beta * beta);
    end

    // The pass-2 ramp against the phase of the steering delay, the centring and
    // the time offset at the absolute frequency of each line's bin. With the
    // steps' own sine only the truncation of the constants remains, and
    // against the true sine the ramp stays within 5e-5 turn.
    b_bins = int'(band_hi) - int'(band_lo) + 1;
    lines  = '{0, b_bins / 2 - 1, b_bins / 2, b_bins - 1};
    foreach (lines[i]) begin
      int  c;
      int  j;
      real f2;
      c  = lines[i];
      j  = (c < b_bins / 2) ? int'(band_lo) + 2 * c : int'(band_lo) + 2 * (c - b_bins / 2) + 1;
      f2 = n_pts * real'(demod) / 8192.0 + real'(j);
      for (int x = 0; x < 64; x += 21) begin
        real got, exact_sine, true_sine;
        real xrel;
        xrel = real'(x) - ((angle < 0) ? 63.0 : 0.0);
        got = ramp_phase(k, c, x);
        exact_sine = f2 * (real'(rec_len) / 2.0 + real'(time_offset) / 64.0 +
                           xrel * rho * real'(model_sn) / (2.0 ** 26)) / (2.0 * n_pts);
        true_sine = f2 * (real'(rec_len) / 2.0 + real'(time_offset) / 64.0 + xrel * rho * sn) /
            (2.0 * n_pts);
        if (abs_err(
                turn_diff(got, exact_sine), 0.0, 1.0
            ) > 2e-4 || abs_err(
                turn_diff(got, true_sine), 0.0, 1.0
            ) > 5e-5) begin
          errors++;
          $error("angle %0d line %0d channel %0d: ramp %f, float %f (true sine %f)", angle, c, x,
                 got, exact_sine - $floor(exact_sine), true_sine - $floor(true_sine));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    job_const_t want;
    int longest;
    cycles  = 0;
    errors  = 0;
    longest = 0;
    rst_n   = 1'b0;
    start   = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int job = 0; job < JOBS; job++) begin
      int  t0;
      int  n_pts;
      int  lo_k;
      int  hi_k;
      real rho;
      case (job)
        0: begin
          angle = 0;
          speed = 1540;
          pitch = 5033;
          rate  = 19531;
        end
        1: begin
          angle = 5461;
          speed = 1000;
          pitch = 5033;
          rate  = 19531;
        end
        2: begin
          angle = -5461;
          speed = 2000;
          pitch = 5033;
          rate  = 19531;
        end
        default: begin
          do begin
            angle = 16'($signed($urandom_range(10922)) - 5461);
            speed = 16'($urandom_range(2000, 1000));
            pitch = 16'($urandom_range(20000, 1000));
            rate  = 16'($urandom_range(60000, 4000));
            rho   = real'(pitch) * real'(rate) / (real'(speed) * 65536.0);
          end while (rho < 0.25 || rho >= 4.0);
        end
      endcase
      rec_len = LEN_W'(16 * $urandom_range(64, 4));
      demod   = 16'($urandom_range(32767, 1));
      n_pts   = 64;
      while (n_pts < rec_len) n_pts *= 2;
      // Band window of the 2N grid in whole multiples of 32 bins
      lo_k    = $urandom_range(2 * n_pts / 32 - 1);
      hi_k    = $urandom_range(2 * n_pts / 32 - 1, lo_k);
      band_lo = LEN_W'(32 * lo_k - n_pts);
      band_hi = LEN_W'(32 * hi_k + 31 - n_pts);
      case (job)
        0: time_offset = 200;
        1: time_offset = 16'sh7FFF;
        2: time_offset = -16'sh8000;
        default: time_offset = 16'($signed($urandom_range(4096)) - 2048);
      endcase
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      t0 = cycles;
      while (!done) @(posedge clk);
      if (cycles - t0 > longest) longest = cycles - t0;
      want = model();
      if (result !== want) begin
        errors++;
        $error("job %0d angle %0d speed %0d L %0d: constants differ", job, angle, speed, rec_len);
        $display("  got  %p", result);
        $display("  want %p", want);
      end
      check_float(result);
      @(posedge clk);
    end
    $display("%0d jobs, longest computation %0d cycles", JOBS, longest);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("mismatches");
    end
    $finish;
  end

endmodule
