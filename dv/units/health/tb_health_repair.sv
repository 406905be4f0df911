// =============================================================================
// tb_health_repair.sv : pass-2 channel repair against its reference model
// =============================================================================

module tb_health_repair #(
    parameter int NUM_LANES  = 4,
    parameter bit STANDALONE = 1'b1
);

  import rdg_pkg::*;
  import rdg_engine_pkg::*;

  localparam int INTERLEAVE = LINES_IN_FLIGHT / NUM_LANES;
  localparam int LINE_LEN = 2 * NUM_CH;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  string test_name;
  bit    done = 1'b0;
  bit    passed = 1'b0;
  int    errors;
  int    ready_pct;

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                      en;
  logic      [   NUM_CH-1:0] good;
  logic      [    LEN_W-1:0] lines;
  logic                      flush;
  logic                      in_valid;
  logic                      in_ready;
  cplx16_t   [NUM_LANES-1:0] in_data;
  beat_tag_t                 in_tag;
  logic                      out_valid;
  logic                      out_ready;
  cplx16_t   [NUM_LANES-1:0] out_data;
  beat_tag_t                 out_tag;

  rdg_ch_mask #(
      .NUM_LANES(NUM_LANES),
      .HEALTH_EN(1'b1)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_en   (en),
      .i_mask (good),
      .i_lines(lines),
      .i_flush(flush),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .i_tag  (in_tag),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data),
      .o_tag  (out_tag)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Expected beats in order: tag and data of every lane
  typedef struct {
    beat_tag_t tag;
    int        re[NUM_LANES];
    int        im[NUM_LANES];
  } beat_s;

  beat_s expected[$];

  function automatic int recip(int d);
    return (2 ** 17 + d) / (2 * d);
  endfunction

  function automatic int interpolate(int va, int vb, int k, int d);
    longint w;
    longint p;
    w = longint'(k) * recip(d);
    p = w * (vb - va) + 2 ** 15;
    return va + int'(p >>> 16);
  endfunction

  // Linear interpolation of one part of a line
  function automatic void linear(ref int v[NUM_CH], input logic [NUM_CH-1:0] mask);
    int out[NUM_CH];
    for (int x = 0; x < NUM_CH; x++) begin
      int a;
      int b;
      a = -1;
      b = -1;
      for (int c = 0; c < x; c++) if (mask[c]) a = c;
      for (int c = NUM_CH - 1; c > x; c--) if (mask[c]) b = c;
      if (mask[x]) out[x] = v[x];
      else if (a >= 0 && b >= 0) out[x] = interpolate(v[a], v[b], x - a, b - a);
      else if (b >= 0) out[x] = v[b];
      else if (a >= 0) out[x] = v[a];
      else out[x] = 0;
    end
    v = out;
  endfunction

  // CORDIC table and inverse gain from their formulas
  localparam int STEPS = 14;
  longint atan_table[STEPS];
  longint gain_inv;

  function automatic void make_tables();
    real gain;
    gain = 1.0;
    for (int i = 0; i < STEPS; i++) begin
      atan_table[i] =
          longint'($floor(65536.0 * $atan(2.0 ** (-i)) / (2.0 * 3.14159265358979) + 0.5));
      gain = gain * $sqrt(1.0 + 2.0 ** (-2 * i));
    end
    gain_inv = longint'($floor(65536.0 / gain + 0.5));
  endfunction

  function automatic int phase_of(int re, int im);
    longint x;
    longint y;
    longint z;
    longint t;
    if (re == 0 && im == 0) return 0;
    if (re < 0) begin
      x = -16 * longint'(re);
      y = -16 * longint'(im);
      z = 32768;
    end else begin
      x = 16 * longint'(re);
      y = 16 * longint'(im);
      z = 0;
    end
    for (int i = 0; i < STEPS; i++) begin
      if (y >= 0) begin
        t = x + (y >>> i);
        y = y - (x >>> i);
        z = z + atan_table[i];
      end else begin
        t = x - (y >>> i);
        y = y + (x >>> i);
        z = z - atan_table[i];
      end
      x = t;
    end
    return int'(((z + 8) >>> 4) & 4095);
  endfunction

  function automatic void rotate(int re, int im, int d, output longint pre, output longint pim);
    longint x;
    longint y;
    longint z;
    longint t;
    int     e;
    if ((d >> 10) == 1 || (d >> 10) == 2) begin
      x = -16 * longint'(re);
      y = -16 * longint'(im);
      e = (d + 2048) & 4095;
    end else begin
      x = 16 * longint'(re);
      y = 16 * longint'(im);
      e = d;
    end
    z = (e < 2048) ? 16 * e : 16 * e - 65536;
    for (int i = 0; i < STEPS; i++) begin
      if (z >= 0) begin
        t = x - (y >>> i);
        y = y + (x >>> i);
        z = z - atan_table[i];
      end else begin
        t = x + (y >>> i);
        y = y - (x >>> i);
        z = z + atan_table[i];
      end
      x = t;
    end
    pre = gain_inv * x;
    pim = gain_inv * y;
  endfunction

  function automatic int sat16(longint v);
    return (v > 32767) ? 32767 : (v < -32768) ? -32768 : int'(v);
  endfunction

  // Repair one line of 64 channel values
  function automatic void repair(ref int re[NUM_CH], ref int im[NUM_CH],
                                 input logic [NUM_CH-1:0] mask);
    int out_re[NUM_CH];
    int out_im[NUM_CH];
    out_re = re;
    out_im = im;
    linear(out_re, mask);
    linear(out_im, mask);
    for (int x = 0; x < NUM_CH; x++) begin
      bit     forward;
      bit     backward;
      longint fre;
      longint fim;
      longint bre;
      longint bim;
      if (mask[x]) continue;
      forward  = (x >= 2) && mask[x-1] && mask[x-2];
      backward = (x <= NUM_CH - 3) && mask[x+1] && mask[x+2];
      if (forward) begin
        rotate(re[x-1], im[x-1], (phase_of(re[x-1], im[x-1]) - phase_of(re[x-2], im[x-2])) & 4095,
               fre, fim);
      end
      if (backward) begin
        rotate(re[x+1], im[x+1], (phase_of(re[x+1], im[x+1]) - phase_of(re[x+2], im[x+2])) & 4095,
               bre, bim);
      end
      if (forward && backward) begin
        out_re[x] = sat16((fre + bre + 2 ** 20) >>> 21);
        out_im[x] = sat16((fim + bim + 2 ** 20) >>> 21);
      end else if (forward) begin
        out_re[x] = sat16((fre + 2 ** 19) >>> 20);
        out_im[x] = sat16((fim + 2 ** 19) >>> 20);
      end else if (backward) begin
        out_re[x] = sat16((bre + 2 ** 19) >>> 20);
        out_im[x] = sat16((bim + 2 ** 19) >>> 20);
      end
    end
    re = out_re;
    im = out_im;
  endfunction

  // ---------------------------------------------------------------------------
  // Output check
  // ---------------------------------------------------------------------------
  int checked;

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      if (expected.size() == 0) begin
        $error("beat %0d with nothing expected", checked);
        errors++;
      end else begin
        beat_s e;
        bit    bad;
        e   = expected.pop_front();
        bad = (out_tag !== e.tag) || $isunknown(out_data);
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if ($signed(out_data[lane].re) != e.re[lane] || $signed(out_data[lane].im) != e.im[lane])
            bad = 1'b1;
        end
        if (bad) begin
          if (errors < 12) begin
            $error(
                "beat %0d: strip %0d line %0d pos %0d last %0b lane 0 (%0d, %0d), expected strip %0d line %0d pos %0d last %0b (%0d, %0d)",
                checked, out_tag.strip, out_tag.line, out_tag.pos, out_tag.last,
                $signed(out_data[0].re), $signed(out_data[0].im), e.tag.strip, e.tag.line,
                e.tag.pos, e.tag.last, e.re[0], e.im[0]);
          end
          errors++;
        end
        checked++;
      end
    end
  end

  always @(negedge clk) out_ready <= ($urandom_range(99) < ready_pct);

  // Cycles from the first beat taken to the first beat offered, for a pass
  // that the unit passes through
  localparam longint LATENCY = 20;
  longint cycle = 0;
  longint first_take = -1;
  longint first_out = -1;
  bit     latency_armed = 1'b0;

  always @(posedge clk) begin
    cycle++;
    if (latency_armed && in_valid && in_ready && first_take < 0) first_take = cycle;
    if (latency_armed && out_valid && first_out < 0) first_out = cycle;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int val_re[][LINES_IN_FLIGHT][NUM_CH];
  int val_im[][LINES_IN_FLIGHT][NUM_CH];
  int rep_re[][LINES_IN_FLIGHT][NUM_CH];
  int rep_im[][LINES_IN_FLIGHT][NUM_CH];

  localparam int CONTENT_NOISE = 0;
  localparam int CONTENT_PLANE = 1;
  localparam int CONTENT_ZEROS = 2;
  localparam int CONTENT_MIXED = 3;
  localparam int CONTENT_AXIS = 4;
  localparam int CONTENT_NEAR_AXIS = 5;

  // Next imaginary part of the sweep along re = 0, from -32768 up
  int axis_next = 0;

  // Phase steps of the plane waves in degrees, one per line of a strip
  localparam int PLANE_STEP[LINES_IN_FLIGHT] = '{
      0,
      10,
      45,
      80,
      89,
      91,
      100,
      120,
      135,
      150,
      170,
      179,
      181,
      225,
      270,
      330
  };

  function automatic int clip16(real v);
    longint r;
    r = longint'($floor(v + 0.5));
    return (r > 32767) ? 32767 : (r < -32768) ? -32768 : int'(r);
  endfunction

  // One line of the given content, with the amplitude of a plane wave
  function automatic void make_line(int content, int line, ref int re[NUM_CH], ref int im[NUM_CH],
                                    output int amplitude);
    int  kind;
    real start;
    real step;
    kind = (content == CONTENT_MIXED) ? $urandom_range(2) : content;
    amplitude = 0;
    if (kind == CONTENT_PLANE) begin
      amplitude = $urandom_range(32767, 100);
      start = 2.0 * 3.14159265358979 * $urandom_range(359) / 360.0;
      step = 2.0 * 3.14159265358979 * PLANE_STEP[line] / 360.0;
      for (int c = 0; c < NUM_CH; c++) begin
        re[c] = clip16(amplitude * $cos(start + step * c));
        im[c] = clip16(amplitude * $sin(start + step * c));
      end
    end else if (kind == CONTENT_AXIS || kind == CONTENT_NEAR_AXIS) begin
      // Elements under test at every fourth position, each the farther
      // neighbour of a masked position whose nearer neighbour is above half
      // scale. A phase off by one step then moves the estimate by more than
      // 10 LSB, far beyond the rounding of the rotation.
      for (int c = 0; c < NUM_CH; c++) begin
        if (c % 4 == 0 && kind == CONTENT_AXIS) begin
          re[c] = 0;
          im[c] = axis_next - 32768;
          axis_next++;
        end else if (c % 4 == 0) begin
          re[c] = $urandom_range(1) ? int'($urandom_range(4)) - 2 :
              int'($urandom_range(65535)) - 32768;
          im[c] = $urandom_range(65535) - 32768;
        end else if (c % 2 == 1) begin
          real angle;
          int  size;
          size  = $urandom_range(32767, 16384);
          angle = 2.0 * 3.14159265358979 * $urandom_range(65535) / 65536.0;
          re[c] = clip16(size * $cos(angle));
          im[c] = clip16(size * $sin(angle));
        end else begin
          re[c] = $urandom_range(65535) - 32768;
          im[c] = $urandom_range(65535) - 32768;
        end
      end
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        re[c] = $urandom_range(65535) - 32768;
        im[c] = $urandom_range(65535) - 32768;
        if ($urandom_range(7) == 0) re[c] = ($urandom_range(1) ? 32767 : -32768);
        if (kind == CONTENT_ZEROS && $urandom_range(2) == 0) begin
          re[c] = 0;
          im[c] = 0;
        end
      end
    end
  endfunction

  // One pass is a method of a class, because Verilator inlines a module task
  // at every call and the calls below made one C++ function too large to
  // compile optimized
  class pass_runner;
    task automatic run_pass(string what, logic [NUM_CH-1:0] mask, int strips, bit repair_on,
                            int flush_at = -1, int content = CONTENT_NOISE);
      int start_count;
      int beat;
      start_count = checked;
      val_re = new[strips];
      val_im = new[strips];
      rep_re = new[strips];
      rep_im = new[strips];
      for (int s = 0; s < strips; s++) begin
        for (int l = 0; l < LINES_IN_FLIGHT; l++) begin
          int rre[NUM_CH];
          int rim[NUM_CH];
          int amplitude;
          make_line(content, l, rre, rim, amplitude);
          for (int c = 0; c < NUM_CH; c++) begin
            val_re[s][l][c] = rre[c];
            val_im[s][l][c] = rim[c];
          end
          if (repair_on) repair(rre, rim, mask);
          for (int c = 0; c < NUM_CH; c++) begin
            rep_re[s][l][c] = rre[c];
            rep_im[s][l][c] = rim[c];
          end
          // A plane wave is continued to within 0.002 A + 3 from both sides
          if (repair_on && amplitude > 0) begin
            for (int x = 2; x < NUM_CH - 2; x++) begin
              real bound;
              int  miss_re;
              int  miss_im;
              bound = 0.002 * amplitude + 3.0;
              miss_re = rre[x] - val_re[s][l][x];
              miss_im = rim[x] - val_im[s][l][x];
              if (miss_re < 0) miss_re = -miss_re;
              if (miss_im < 0) miss_im = -miss_im;
              if (!mask[x] && mask[x-1] && mask[x-2] && mask[x+1] && mask[x+2] &&
                  (miss_re > bound || miss_im > bound)) begin
                $error(
                    "%s: line %0d step %0d amplitude %0d pos %0d estimate (%0d, %0d), wave (%0d, %0d)",
                    what, l, PLANE_STEP[l], amplitude, x, rre[x], rim[x], val_re[s][l][x],
                    val_im[s][l][x]);
                errors++;
              end
            end
          end
        end
      end
      // Expected stream: same order and tags as the input
      for (int s = 0; s < strips; s++) begin
        for (int pos = 0; pos < LINE_LEN; pos++) begin
          for (int j = 0; j < INTERLEAVE; j++) begin
            beat_s e;
            e.tag.strip = STRIP_W'(s);
            e.tag.line  = LINE_W'(j * NUM_LANES);
            e.tag.pos   = POS_W'(pos);
            e.tag.last  = (pos == LINE_LEN - 1) && (j == INTERLEAVE - 1);
            for (int lane = 0; lane < NUM_LANES; lane++) begin
              int l;
              l = j * NUM_LANES + lane;
              e.re[lane] = (pos < NUM_CH) ? rep_re[s][l][pos] : 0;
              e.im[lane] = (pos < NUM_CH) ? rep_im[s][l][pos] : 0;
            end
            expected.push_back(e);
          end
        end
      end
      @(negedge clk);
      en    = repair_on;
      good  = mask;
      lines = LEN_W'(strips * LINES_IN_FLIGHT);
      beat  = 0;
      for (int s = 0; s < strips && beat != flush_at; s++) begin
        for (int pos = 0; pos < LINE_LEN && beat != flush_at; pos++) begin
          for (int j = 0; j < INTERLEAVE && beat != flush_at; j++) begin
            beat++;
            in_valid = ($urandom_range(9) != 0);
            while (!in_valid) begin
              @(negedge clk);
              in_valid = ($urandom_range(9) != 0);
            end
            in_tag.strip = STRIP_W'(s);
            in_tag.line  = LINE_W'(j * NUM_LANES);
            in_tag.pos   = POS_W'(pos);
            in_tag.last  = (pos == LINE_LEN - 1) && (j == INTERLEAVE - 1);
            for (int lane = 0; lane < NUM_LANES; lane++) begin
              int l;
              l = j * NUM_LANES + lane;
              in_data[lane].re = (pos < NUM_CH) ? 16'(val_re[s][l][pos]) : '0;
              in_data[lane].im = (pos < NUM_CH) ? 16'(val_im[s][l][pos]) : '0;
            end
            @(posedge clk);
            while (!in_ready) @(posedge clk);
            @(negedge clk);
            in_valid = 1'b0;
          end
        end
      end
      in_valid = 1'b0;
      // An abort of the pass flushes whatever the unit holds
      if (beat == flush_at) begin
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
        expected.delete();
        repeat (30) @(negedge clk);
        if (out_valid) begin
          $error("%s: output after the flush", what);
          errors++;
        end
      end
      while (expected.size() != 0) @(negedge clk);
      repeat (20) @(negedge clk);
      en = 1'b0;
      @(negedge clk);
      $display("%s: %0d beats checked", what, checked - start_count);
    endtask
  endclass

  pass_runner passes;

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    logic [NUM_CH-1:0] mask;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cases";
    if (!$value$plusargs("READY=%d", ready_pct)) ready_pct = 80;
    errors   = 0;
    checked  = 0;
    en       = 1'b0;
    good     = '1;
    lines    = '0;
    flush    = 1'b0;
    in_valid = 1'b0;
    in_tag   = '0;
    in_data  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    make_tables();
    if (test_name == "cases") begin
      passes.run_pass("no mask", '1, 2, 1'b1);
      mask = '1;
      mask[0] = 1'b0;
      mask[1] = 1'b0;
      mask[62] = 1'b0;
      mask[63] = 1'b0;
      passes.run_pass("edge channels", mask, 2, 1'b1);
      passes.run_pass("edge channels, plane waves", mask, 1, 1'b1, -1, CONTENT_PLANE);
      mask = '1;
      mask[20] = 1'b0;
      mask[21] = 1'b0;
      mask[40] = 1'b0;
      passes.run_pass("two adjacent masked channels", mask, 3, 1'b1);
      mask = '1;
      mask[5] = 1'b0;
      mask[13] = 1'b0;
      mask[22] = 1'b0;
      mask[41] = 1'b0;
      mask[47] = 1'b0;
      mask[58] = 1'b0;
      passes.run_pass("plane waves", mask, 2, 1'b1, -1, CONTENT_PLANE);
      mask = '1;
      mask[10] = 1'b0;
      mask[12] = 1'b0;
      mask[30] = 1'b0;
      mask[33] = 1'b0;
      mask[50] = 1'b0;
      mask[52] = 1'b0;
      mask[54] = 1'b0;
      passes.run_pass("second neighbour masked", mask, 1, 1'b1, -1, CONTENT_MIXED);
      mask = '1;
      for (int c = 3; c < NUM_CH; c += 5) mask[c] = 1'b0;
      passes.run_pass("zero-magnitude neighbours", mask, 2, 1'b1, -1, CONTENT_ZEROS);
      mask = '0;
      mask[30] = 1'b1;
      passes.run_pass("one good channel", mask, 1, 1'b1);
      passes.run_pass("no good channel", '0, 1, 1'b1);
      mask = '0;
      mask[0] = 1'b1;
      mask[63] = 1'b1;
      passes.run_pass("widest gap", mask, 1, 1'b1);
      latency_armed = 1'b1;
      passes.run_pass("other pass, unchanged", {$urandom, $urandom}, 2, 1'b0);
      latency_armed = 1'b0;
      if (first_out - first_take != LATENCY) begin
        $error("first beat left %0d cycles after it was taken, expected %0d",
               first_out - first_take, LATENCY);
        errors++;
      end
      passes.run_pass("flush in the second strip", mask, 3, 1'b1, 700);
      passes.run_pass("pass after the flush", {$urandom, $urandom}, 2, 1'b1);
    end else if (test_name == "phase") begin
      mask = '1;
      for (int c = 2; c < NUM_CH; c += 4) mask[c] = 1'b0;
      while (axis_next < 65536) begin
        passes.run_pass($sformatf("real part 0, imaginary from %0d", axis_next - 32768), mask, 4,
                        1'b1, -1, CONTENT_AXIS);
      end
      passes.run_pass("near the imaginary axis", mask, 4, 1'b1, -1, CONTENT_NEAR_AXIS);
    end else begin
      for (int k = 0; k < 8; k++) begin
        if (k % 2 == 0) mask = {$urandom, $urandom} | {$urandom, $urandom};
        else mask = {$urandom, $urandom} & {$urandom, $urandom};
        passes.run_pass($sformatf("random mask %0d", k), mask, 1 + $urandom_range(3), 1'b1, -1,
                        CONTENT_MIXED);
      end
    end

    passed = (errors == 0 && checked > 0);
    done   = 1'b1;
    if (STANDALONE) begin
      if (passed) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
      $finish;
    end
  end

  // Made after the main process, which keeps that process's random sequence
  initial passes = new();

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
