// =============================================================================
// tb_health_stats.sv : energy, median and marks against a sort
// =============================================================================

module tb_health_stats #(
    parameter bit STANDALONE = 1'b1
);

  import rdg_pkg::*;

  localparam longint WATCHDOG_CYCLES = 5_000_000;
  localparam int MARK_BOUND = 160;
  localparam int MARK_CYCLES = 121;

  string test_name;
  bit    done = 1'b0;
  bit    passed = 1'b0;
  int    records;
  int    errors;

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
  logic    [      31:0] floor_in;
  logic    [      15:0] dead_ratio;
  logic    [      15:0] hot_ratio;
  logic    [      15:0] ovr_limit;
  logic    [      15:0] threshold;
  logic                 acq_start;
  logic                 smp_valid;
  logic    [       1:0] smp_phase;
  logic    [ LEN_W-1:0] smp_index;
  cplx16_t              smp_data      [AFE_LANES];
  logic                 close;
  logic    [      15:0] ovr_count     [   NUM_CH];
  logic                 ready;
  logic                 mark_valid;
  logic    [NUM_CH-1:0] dead;
  logic    [NUM_CH-1:0] hot;
  logic    [      31:0] energy        [   NUM_CH];
  logic    [      31:0] median;
  logic    [       6:0] above;
  logic    [       6:0] flagged;
  logic                 unusable;
  logic    [      15:0] threshold_out;

  rdg_health_stats dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_floor     (floor_in),
      .i_dead_ratio(dead_ratio),
      .i_hot_ratio (hot_ratio),
      .i_ovr_limit (ovr_limit),
      .i_threshold (threshold),
      .i_acq_start (acq_start),
      .i_smp_valid (smp_valid),
      .i_smp_phase (smp_phase),
      .i_smp_index (smp_index),
      .i_smp_data  (smp_data),
      .i_close     (close),
      .i_ovr_count (ovr_count),
      .o_ready     (ready),
      .o_mark_valid(mark_valid),
      .o_dead      (dead),
      .o_hot       (hot),
      .o_energy    (energy),
      .o_median    (median),
      .o_above     (above),
      .o_flagged   (flagged),
      .o_unusable  (unusable),
      .o_threshold (threshold_out)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  longint sum_exp    [NUM_CH];
  longint e_exp      [NUM_CH];
  int     marks_seen;

  task automatic check_marks(string what, longint floor_v, longint rd, longint rh, longint vl,
                             int t);
    longint sorted[     $];
    longint m;
    int     k;
    bit     d_exp [NUM_CH];
    bit     h_exp [NUM_CH];
    int     f;
    for (int c = 0; c < NUM_CH; c++) begin
      e_exp[c] = sum_exp[c] >> 10;
      if (e_exp[c] >= floor_v) sorted.push_back(e_exp[c]);
    end
    sorted.sort();
    k = sorted.size();
    m = (k == 0) ? 0 : sorted[(k-1)/2];
    f = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      d_exp[c] = (e_exp[c] < floor_v) || (256 * e_exp[c] < m * rd);
      h_exp[c] = !d_exp[c] && ((rh != 0 && 256 * e_exp[c] > m * rh) || (ovr_count[c] > vl));
      f += d_exp[c] || h_exp[c];
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (energy[c] !== 32'(e_exp[c])) begin
        $error("%s: channel %0d energy %0d, expected %0d", what, c, energy[c], e_exp[c]);
        errors++;
      end
      if (dead[c] !== d_exp[c] || hot[c] !== h_exp[c]) begin
        $error("%s: channel %0d dead %0b hot %0b, expected %0b %0b (E %0d, M %0d)", what, c,
               dead[c], hot[c], d_exp[c], h_exp[c], e_exp[c], m);
        errors++;
      end
    end
    if (median !== 32'(m) || above !== 7'(k) || flagged !== 7'(f) || unusable !== (f > 32) ||
        threshold_out !== 16'(t)) begin
      $error("%s: median %0d K %0d flagged %0d unusable %0b T %0d, expected %0d %0d %0d %0b %0d",
             what, median, above, flagged, unusable, threshold_out, m, k, f, f > 32, t);
      errors++;
    end
    $display("%s: K %0d, median %0d, %0d flagged, unusable %0b", what, k, m, f, f > 32);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int amp[NUM_CH];
  bit constant_data;

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      acq_start = 1'b0;
      smp_valid = 1'b0;
      close     = 1'b0;
    end
  endtask

  function automatic int draw(int a);
    if (a == 0) return 0;
    if (constant_data) return a;
    return $urandom_range(2 * a) - a;
  endfunction

  task automatic run_record(string what, int len, longint floor_v, int rd, int rh, int vl);
    int t;
    int waited;
    t = $urandom_range(65535);
    @(negedge clk);
    floor_in   = 32'(floor_v);
    dead_ratio = 16'(rd);
    hot_ratio  = 16'(rh);
    ovr_limit  = 16'(vl);
    threshold  = 16'(t);
    acq_start  = 1'b1;
    @(negedge clk);
    acq_start  = 1'b0;
    floor_in   = $urandom;
    dead_ratio = $urandom;
    hot_ratio  = $urandom;
    ovr_limit  = $urandom;
    threshold  = $urandom;
    for (int c = 0; c < NUM_CH; c++) sum_exp[c] = 0;
    for (int m = 0; m < len; m++) begin
      for (int p = 0; p < AFE_PHASES; p++) begin
        @(negedge clk);
        smp_valid = 1'b1;
        smp_phase = 2'(p);
        smp_index = LEN_W'(m);
        for (int lane = 0; lane < AFE_LANES; lane++) begin
          int c;
          int re;
          int im;
          c  = 4 * lane + p;
          re = draw(amp[c]);
          im = draw(amp[c]);
          if (re < -32768) re = -32768;
          if (re > 32767) re = 32767;
          if (im < -32768) im = -32768;
          if (im > 32767) im = 32767;
          smp_data[lane].re = 16'(re);
          smp_data[lane].im = 16'(im);
          sum_exp[c] += longint'(re) * re + longint'(im) * im;
        end
        @(negedge clk);
        smp_valid = 1'b0;
      end
      if (m != len - 1) idle(8);
    end
    // The close follows the last beat as closely as the writer allows
    close = 1'b1;
    @(negedge clk);
    close = 1'b0;
    // The next record starts at once with other thresholds, which the marks
    // of this one must not take
    acq_start  = 1'b1;
    floor_in   = $urandom;
    dead_ratio = $urandom;
    hot_ratio  = $urandom;
    ovr_limit  = $urandom;
    threshold  = $urandom;
    if (ready) begin
      $error("%s: ready right after the close", what);
      errors++;
    end
    waited = 1;
    while (!ready && waited < MARK_BOUND) begin
      @(negedge clk);
      acq_start = 1'b0;
      waited++;
    end
    if (!ready) begin
      $error("%s: marks not complete %0d cycles after the close", what, MARK_BOUND);
      errors++;
    end
    $display("%s: marks complete %0d cycles after the close", what, waited);
    if (waited != MARK_CYCLES) begin
      $error("%s: marks took %0d cycles, specified %0d", what, waited, MARK_CYCLES);
      errors++;
    end
    check_marks(what, floor_v, rd, rh, vl, t);
  endtask

  always @(posedge clk) if (rst_n && mark_valid) marks_seen++;

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  task automatic case_random(int rec);
    int live;
    live = $urandom_range(4000, 200);
    constant_data = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      ovr_count[c] = $urandom_range(3) == 0 ? 16'($urandom_range(200)) : 16'(0);
      case ($urandom_range(
          9
      ))
        0: amp[c] = 0;
        1: amp[c] = 3;
        2: amp[c] = 32767;
        3: amp[c] = live * 4;
        default: amp[c] = live + $urandom_range(live / 4);
      endcase
    end
    run_record($sformatf("random %0d", rec), 64 + 16 * $urandom_range(4), $urandom_range(3
               ) == 0 ? 0 : longint'(live) * live / 4, $urandom_range(128), $urandom_range(1
               ) ? 0 : $urandom_range(2048, 256), $urandom_range(150));
  endtask

  task automatic case_ties();
    constant_data = 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      ovr_count[c] = '0;
      amp[c] = 1000 * (1 + c % 3);
    end
    run_record("ties", 64, 1, 128, 512, 65535);
  endtask

  task automatic case_equal();
    constant_data = 1'b1;
    for (int c = 0; c < NUM_CH; c++) begin
      ovr_count[c] = '0;
      amp[c] = 2500;
    end
    run_record("all equal", 80, 1, 255, 257, 65535);
  endtask

  task automatic case_dominant();
    constant_data = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      ovr_count[c] = '0;
      amp[c] = (c == 17) ? 32767 : 600;
    end
    run_record("one dominant channel", 64, 1000, 26, 1024, 65535);
  endtask

  task automatic case_floor();
    constant_data = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      ovr_count[c] = '0;
      amp[c] = (c % 5 == 0) ? 2 : 900 + 10 * c;
    end
    run_record("channels below the floor", 96, 5000, 64, 768, 65535);
  endtask

  task automatic case_silent();
    constant_data = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      ovr_count[c] = '0;
      amp[c] = (c < 32 || c == 45) ? 2 : 1200 + 20 * c;
    end
    run_record("33 silent channels", 64, 10000, 64, 1024, 65535);
    if (!unusable || (hot != '0)) begin
      $error("33 silent channels: unusable %0b, hot %h", unusable, hot);
      errors++;
    end
  endtask

  task automatic case_overrange();
    constant_data = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      ovr_count[c] = 16'(1000 + c);
      amp[c] = 32767;
    end
    run_record("all channels overranged", 64, 100, 64, 1024, 0);
    if (!unusable) begin
      $error("all channels overranged: record not unusable");
      errors++;
    end
  endtask

  task automatic case_none_above();
    constant_data = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      ovr_count[c] = '0;
      amp[c] = $urandom_range(100);
    end
    run_record("no channel above the floor", 64, 32'hFFFF_FFFF, 64, 1024, 65535);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cases";
    if (!$value$plusargs("RECORDS=%d", records)) records = 8;
    errors     = 0;
    marks_seen = 0;
    idle(1);
    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;
    idle(4);
    if (test_name == "cases") begin
      case_ties();
      case_equal();
      case_dominant();
      case_floor();
      case_silent();
      case_overrange();
      case_none_above();
      records = 7;
    end else begin
      for (int rec = 0; rec < records; rec++) case_random(rec);
    end
    idle(4);
    if (marks_seen != records) begin
      $error("%0d mark pulses for %0d records", marks_seen, records);
      errors++;
    end
    passed = (errors == 0);
    done   = 1'b1;
    if (STANDALONE) begin
      if (passed) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", errors);
      $finish;
    end
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
