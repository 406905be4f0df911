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
  logic [15:0] pitch;
  logic [15:0] rate;
  logic sin_req;
  phase_t sin_phase;
  logic sin_valid;
  trig_t sin_cos;
  trig_t sin_sin;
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
      .i_pitch      (pitch),
      .i_rate       (rate),
      .o_busy       (busy),
      .o_done       (done),
      .o_const      (result),
      .o_sin_valid  (sin_req),
      .o_sin_phase  (sin_phase),
      .i_sin_valid  (sin_valid),
      .i_sin_cos    (sin_cos),
      .i_sin_sin    (sin_sin),
      .o_rcp_valid  (rcp_req),
      .o_rcp_mant   (rcp_mant),
      .i_rcp_valid  (rcp_valid),
      .i_rcp_recip  (rcp_recip)
  );

  // Idle steering and Stolt units lend their generators
  rdg_steer #(
      .NUM_LANES(NUM_LANES)
  ) u_steer (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (1'b0),
      .i_pass       (PASS_AXIAL),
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
      .i_share_valid(sin_req),
      .i_share_phase(sin_phase),
      .o_share_valid(sin_valid),
      .o_share_cos  (sin_cos),
      .o_share_sin  (sin_sin)
  );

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

  function automatic job_const_t model();
    job_const_t k;
    int cs, sn, n, ec, eu, ev, eg, er, xr;
    longint pr, yc, rho, d, d0, gd, u, yu, v, yv, g, yg, yr, t1, t2, t3;
    n = 6;
    while ((1 << n) < rec_len) n++;
    sincos(longint'(angle) << 16 & MASK32, cs, sn);
    pr = longint'(pitch) * longint'(rate);
    rcp(longint'(speed), yc, ec);
    rho = shr(wide_t'(pr) * yc, 9 + ec);
    d = shr(wide_t'(rho) * sn, 16);
    xr = (angle < 0) ? 63 : 0;
    d0 = (longint'(rec_len) <<< 33) - xr * d;
    gd = 2 * longint'(demod) - 16384;
    k = '0;
    k.p1_inc_step = PHASE_W'(d >>> (n + 2));
    k.p1_inc0 = PHASE_W'(d0 >>> (n + 2));
    k.p1_start_step = PHASE_W'(shr(wide_t'(gd) * d, 17));
    k.p1_start0 = PHASE_W'(shr(wide_t'(gd) * d0, 17));
    u = (1 << 18) + cs + shr(wide_t'(sn) * sn, 18);
    rcp(u, yu, eu);
    v = (1 << 18) + cs;
    rcp(v, yv, ev);
    g = (1 << 19) - cs;
    rcp(g, yg, eg);
    rcp(rho, yr, er);
    t1 = shr(wide_t'(yv) * yv, 24);
    k.a = A_W'(shr(wide_t'(g) * t1, 2 * ev - 18));
    t2 = shr(wide_t'(yr) * yr, 25);
    k.b_factor = B_W'(shr(wide_t'(yu) * t2, 2 * er + eu - 2 * n - 42));
    t3 = shr(wide_t'(yr) * yg, 25);
    k.p4_slope = PHASE_W'(shr(wide_t'(sn) * t3, er + eg - 31));
    k.f_base = FBASE_W'((gd <<< n) >>> 7);
    k.row_lo = ROW_W'(band_lo + (1 << (n - 1)));
    k.row_hi = ROW_W'(band_hi + (1 << (n - 1)));
    k.rstep = RSTEP_W'(longint'(rec_len) << (10 - n));
    k.log2_n = LOG2N_W'(n);
    return k;
  endfunction

  // Float values of the geometry, to catch a step table that is wrong itself.
  // The sine terms are compared as absolute errors of sin(theta), because the
  // table resolves the sine to about 2^-18 whatever the angle.
  function automatic real rel_err(input real got, input real want);
    real den;
    den = (want < 0) ? -want : want;
    if (den < 1e-12) den = 1e-12;
    return ((got - want) < 0 ? (want - got) : (got - want)) / den;
  endfunction

  function automatic real abs_err(input real got, input real want, input real scale);
    return ((got - want) < 0 ? (want - got) : (got - want)) / scale;
  endfunction

  task automatic check_float(input job_const_t k);
    real theta, cs, sn, rho, n_pts, a_f, b_f, s_f, d_f, slope_got, step_got;
    n_pts = real'(1 << k.log2_n);
    theta = real'(angle) / 65536.0 * 2.0 * PI;
    cs = $cos(theta);
    sn = $sin(theta);
    rho = real'(pitch) * real'(rate) / (real'(speed) * 65536.0);
    a_f = 4.0 * (2.0 - cs) / ((1.0 + cs) ** 2);
    b_f = ((n_pts / (128.0 * rho)) ** 2) / (1.0 + cs + sn * sn);
    s_f = sn / (256.0 * rho * (2.0 - cs));
    d_f = rho * sn / n_pts;
    slope_got = real'($signed(k.p4_slope)) / (2.0 ** 32);
    step_got = real'($signed(k.p1_inc_step)) / (2.0 ** 32);
    if (rel_err(
            real'(k.a) / (2.0 ** 24), a_f
        ) > 1e-5 || rel_err(
            real'(k.b_factor) / (2.0 ** 24), b_f
        ) > 1e-5 || abs_err(
            slope_got, s_f, 1.0 / (256.0 * rho * (2.0 - cs))
        ) > 2e-5 || abs_err(
            step_got, d_f, rho / n_pts
        ) > 2e-5) begin
      errors++;
      $error("angle %0d: float check a %f/%f b %f/%f slope %g/%g step %g/%g", angle,
             real'(k.a) / (2.0 ** 24), a_f, real'(k.b_factor) / (2.0 ** 24), b_f, slope_got, s_f,
             step_got, d_f);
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
      band_lo = -LEN_W'($urandom_range(32));
      band_hi = LEN_W'($urandom_range(31));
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
