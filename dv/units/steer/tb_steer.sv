// =============================================================================
// tb_steer.sv : steering unit testbench against the bit-exact model
// =============================================================================

module tb_steer #(
    parameter int NUM_LANES = 4
);
  import rdg_pkg::*;
  import rdg_stolt_pkg::*;
  import rdg_stolt_model_pkg::*;

  localparam int SLOTS = LINES_IN_FLIGHT / NUM_LANES;
  localparam int SAT_W = $clog2(2 * NUM_LANES + 1);
  localparam int WATCHDOG = 200000;
  localparam longint unsigned PHASE_MASK = 64'hFFFF_FFFF;

  logic                       clk;
  logic                       rst_n;
  logic                       start;
  pass_e                      pass;
  logic                       flush;
  logic                       done;
  job_const_t                 jc;
  logic                       in_valid;
  logic                       in_ready;
  cplx16_t    [NUM_LANES-1:0] in_data;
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

  rdg_steer #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_start  (start),
      .i_pass   (pass),
      .i_const  (jc),
      .i_flush  (flush),
      .o_done   (done),
      .i_valid  (in_valid),
      .o_ready  (in_ready),
      .i_data   (in_data),
      .i_strip  (in_strip),
      .i_line   (in_line),
      .i_pos    (in_pos),
      .i_last   (in_last),
      .o_valid  (out_valid),
      .i_ready  (out_ready),
      .o_data   (out_data),
      .o_strip  (out_strip),
      .o_line   (out_line),
      .o_pos    (out_pos),
      .o_last   (out_last),
      .o_sat_inc(sat_inc)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int    cycles;
  int    errors;
  int    log2_n;
  int    n_points;
  int    lines;
  int    positions;
  int    in_stall;
  int    out_stall;
  int    expected_sat;
  int    seen_sat;
  int    half_strips;
  string test_case;
  cplx_t element[][];

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("watchdog expired after %0d cycles", cycles);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  function automatic longint unsigned rand_phase();
    return {$urandom, $urandom} & PHASE_MASK;
  endfunction

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  // Phases are computed directly from the constants, not incrementally
  function automatic longint unsigned model_phase(input int line, input int pos);
    longint unsigned start_phase;
    longint unsigned inc;
    longint unsigned phase;
    if (pass == PASS_AXIAL) begin
      phase = longint'(pos) * longint'(jc.p1_inc);
    end else if (pass == PASS_LATERAL) begin
      start_phase = longint'(jc.p2_start0) + longint'(line) * longint'(jc.p2_start_step);
      inc = longint'(jc.p2_inc0) + longint'(line) * longint'(jc.p2_inc_step);
      if (line >= 16 * half_strips) begin
        start_phase += longint'(jc.p2_start_jump);
        inc += longint'(jc.p2_inc_jump);
      end
      phase = start_phase + longint'(pos) * inc;
    end else begin
      phase = 0;
    end
    return phase & PHASE_MASK;
  endfunction

  function automatic cplx_t model_out(input int line, input int pos, inout int sat_count);
    int cos_v;
    int sin_v;
    // Half-grid 0 of pass 1 and all of pass 4 take the unit pair
    if ((pass == PASS_AXIAL && line < NUM_CH) || pass == PASS_INV_LAT) begin
      cos_v = 1 << 18;
      sin_v = 0;
    end else begin
      sincos(model_phase(line, pos), cos_v, sin_v);
    end
    return rotate(element[line][pos], cos_v, sin_v, (pass == PASS_LATERAL) ? 0 : 1, sat_count);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic fill(input int tone);
    element = new[lines];
    for (int x = 0; x < lines; x++) begin
      element[x] = new[positions];
      for (int k = 0; k < positions; k++) begin
        if (tone == 1) begin
          // Full-scale corners of a 15-bit line (pass 2) or 16-bit samples
          int top;
          top = (pass == PASS_LATERAL) ? 16383 : 32767;
          element[x][k].re = ((x + k) % 2 == 0) ? top : -top - 1;
          element[x][k].im = ((x * 3 + k) % 4 < 2) ? top : -top - 1;
        end else begin
          element[x][k].re = $signed($urandom_range(65535)) - 32768;
          element[x][k].im = $signed($urandom_range(65535)) - 32768;
          if (pass == PASS_LATERAL && tone == 0) begin
            element[x][k].re = element[x][k].re / 2;
            element[x][k].im = element[x][k].im / 2;
          end
        end
      end
    end
  endtask

  task automatic drive();
    for (int g = 0; g < lines / LINES_IN_FLIGHT; g++) begin
      for (int k = 0; k < positions; k++) begin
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
          in_pos   <= POS_W'(k);
          in_last  <= (k == positions - 1) && (s == SLOTS - 1);
          for (int l = 0; l < NUM_LANES; l++) begin
            in_data[l].re <= SAMPLE_W'(element[g*16+s*NUM_LANES+l][k].re);
            in_data[l].im <= SAMPLE_W'(element[g*16+s*NUM_LANES+l][k].im);
          end
          @(posedge clk);
          while (!in_ready) @(posedge clk);
        end
      end
    end
    in_valid <= 1'b0;
  endtask

  task automatic monitor();
    int total;
    int beats;
    total = lines * positions / NUM_LANES;
    beats = 0;
    while (beats < total) begin
      out_ready <= ($urandom_range(99) >= out_stall);
      @(posedge clk);
      seen_sat += int'(sat_inc);
      if (out_valid && out_ready) begin
        int g;
        int s;
        int k;
        g = beats / (positions * SLOTS);
        k = (beats / SLOTS) % positions;
        s = beats % SLOTS;
        if (out_strip != STRIP_W'(g) || out_line != LINE_W'(s * NUM_LANES) || out_pos != POS_W'(k)
            || out_last != ((k == positions - 1) && (s == SLOTS - 1))) begin
          errors++;
          $error("beat %0d out of order", beats);
        end
        for (int l = 0; l < NUM_LANES; l++) begin
          cplx_t y;
          int line;
          line = g * 16 + s * NUM_LANES + l;
          y = model_out(line, k, expected_sat);
          if ($signed(out_data[l].re) !== y.re || $signed(out_data[l].im) !== y.im) begin
            errors++;
            if (errors < 20) begin
              $error("line %0d pos %0d: got %0d %0d, expected %0d %0d", line, k,
                     $signed(out_data[l].re), $signed(out_data[l].im), y.re, y.im);
            end
          end
        end
        beats++;
      end
    end
    out_ready <= 1'b0;
  endtask

  task automatic run_pass(input pass_e which, input int tone);
    int done_seen;
    pass = which;
    case (which)
      PASS_AXIAL: begin
        lines = 2 * NUM_CH;
        positions = n_points;
      end
      PASS_LATERAL: begin
        lines = 32 * half_strips;
        positions = LAT_SIZE;
      end
      default: begin
        lines = n_points;
        positions = LAT_SIZE;
      end
    endcase
    fill(tone);
    expected_sat = 0;
    seen_sat = 0;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    fork
      drive();
      monitor();
    join
    done_seen = 0;
    // The saturation count of the last beat arrives one cycle after it
    repeat (4) begin
      if (done) done_seen++;
      @(posedge clk);
      seen_sat += int'(sat_inc);
    end
    if (done_seen != 1) begin
      errors++;
      $error("o_done seen %0d times", done_seen);
    end
    if (seen_sat != expected_sat) begin
      errors++;
      $error("saturations counted %0d, expected %0d", seen_sat, expected_sat);
    end
    if (tone == 1 && seen_sat != 0) begin
      errors++;
      $error("full-scale tone saturated %0d components", seen_sat);
    end
    $display("pass %s: %0d lines, %0d saturations, cycle %0d", which.name(), lines, seen_sat,
             cycles);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    cycles = 0;
    errors = 0;
    rst_n = 1'b0;
    start = 1'b0;
    pass = PASS_AXIAL;
    flush = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    in_strip = '0;
    in_line = '0;
    in_pos = '0;
    in_last = 1'b0;
    if (!$value$plusargs("case=%s", test_case)) test_case = "ramp";
    if (!$value$plusargs("log2_n=%d", log2_n)) log2_n = 6;
    if (!$value$plusargs("in_stall=%d", in_stall)) in_stall = 20;
    if (!$value$plusargs("out_stall=%d", out_stall)) out_stall = 20;
    n_points = 1 << log2_n;

    // Random phase constants exercise the full mod 2^32 arithmetic. The band
    // window takes a random number of strips of each half-grid.
    if (!$value$plusargs("half_strips=%d", half_strips)) begin
      half_strips = $urandom_range(n_points / 16, 1);
    end
    jc = '0;
    jc.p1_inc = -(PHASE_W'(1) << (31 - log2_n));
    jc.p2_start0 = PHASE_W'(rand_phase());
    jc.p2_start_step = PHASE_W'(rand_phase());
    jc.p2_start_jump = PHASE_W'(rand_phase());
    jc.p2_inc0 = PHASE_W'(rand_phase());
    jc.p2_inc_step = PHASE_W'(rand_phase());
    jc.p2_inc_jump = PHASE_W'(rand_phase());
    jc.p2_half_strips = HALF_STRIPS_W'(half_strips);
    jc.log2_n = LOG2N_W'(log2_n);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    in_valid <= 1'b1;
    @(posedge clk);
    if (in_ready) begin
      errors++;
      $error("input accepted before the pass started");
    end
    in_valid <= 1'b0;

    case (test_case)
      "ramp": begin
        run_pass(PASS_AXIAL, 0);
        run_pass(PASS_LATERAL, 0);
        run_pass(PASS_INV_LAT, 0);
      end
      "tone": begin
        // Steering phases of 20 degrees on a 0.3 mm, 20 MHz array
        jc.p2_inc_step =
            PHASE_W'(longint'(0.974 * $sin(20.0 * 3.14159265 / 180.0) * (2.0 ** 32) / n_points));
        jc.p2_start_step = PHASE_W'(longint'(0.5 * (2.0 ** 32)));
        jc.p2_start0 = '0;
        jc.p2_inc0 =
            PHASE_W'(longint'(0.974 * $sin(20.0 * 3.14159265 / 180.0) * 0.3 * (2.0 ** 32)));
        run_pass(PASS_AXIAL, 1);
        run_pass(PASS_LATERAL, 1);
        run_pass(PASS_INV_LAT, 1);
      end
      "saturate": begin
        // Pass-2 lines filled to 16 bits instead of 15 must saturate and be counted
        run_pass(PASS_LATERAL, 2);
        if (expected_sat == 0) begin
          errors++;
          $error("no saturation was exercised");
        end
      end
      "flush": begin
        pass = PASS_LATERAL;
        lines = 32 * half_strips;
        positions = LAT_SIZE;
        fill(0);
        start <= 1'b1;
        @(posedge clk);
        start <= 1'b0;
        fork
          drive();
          repeat (n_points) @(posedge clk);
        join_any
        disable fork;
        flush <= 1'b1;
        in_valid <= 1'b0;
        out_ready <= 1'b1;
        @(posedge clk);
        flush <= 1'b0;
        out_ready <= 1'b0;
        @(posedge clk);
        if (out_valid) begin
          errors++;
          $error("output left after flush");
        end
        rst_n <= 1'b0;
        @(posedge clk);
        rst_n <= 1'b1;
        run_pass(PASS_INV_LAT, 0);
      end
      default: $fatal(1, "unknown case %s", test_case);
    endcase

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("mismatches");
    end
    $finish;
  end

endmodule
