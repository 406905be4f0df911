// =============================================================================
// tb_comp.sv : compounder and output unit testbench against the model
// =============================================================================

module tb_comp #(
    parameter int NUM_LANES = 4,
    parameter bit IMG_OUT   = 1'b0
);
  import rdg_pkg::*;
  import rdg_comp_pkg::*;
  import rdg_comp_model_pkg::*;

  localparam int WATCHDOG_DEFAULT = 400000;
  localparam int IDLE_BOUND = 2000;
  localparam longint ACCUM_BASE = 64'h10_0000;
  localparam longint BMODE_BASE = 64'h40_0000;
  localparam longint CPLX_BASE = 64'h80_0000;
  localparam longint JUNK_OFFSET = 64'h2A4;
  localparam int STRIP_W = rdg_engine_pkg::STRIP_W;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                       clk;
  logic                       rst_n;
  logic                       start;
  logic                       flush;
  logic                       stop;
  logic                       done;
  logic                       idle;
  logic                       err;
  logic    [             1:0] err_resp;
  logic                       cplx_en;
  logic    [       LEN_W-1:0] rows;
  logic    [  AXI_ADDR_W-1:0] cplx_base;

  // Read by the compounder only, not by the output unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       first_angle;
  logic                       last_angle;
  logic                       bmode_en;
  logic    [  AXI_ADDR_W-1:0] accum_base;
  logic    [  AXI_ADDR_W-1:0] bmode_base;
  logic    [       DET_W-1:0] det_gain;
  logic    [       DET_W-1:0] det_range;
  logic    [CPLX_SHIFT_W-1:0] cplx_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                       in_valid;
  logic                       in_ready;
  cplx16_t [   NUM_LANES-1:0] in_data;
  logic    [     STRIP_W-1:0] in_strip;
  logic    [      LINE_W-1:0] in_line;
  logic    [       POS_W-1:0] in_pos;
  logic                       in_last;
  logic                       ar_valid;
  axi_ax_t                    ar;
  logic                       ar_ready;
  // Read data goes to the compounder only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       r_valid;
  axi_r_t                     r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       aw_valid;
  axi_ax_t                    aw;
  logic                       aw_ready;
  logic                       w_valid;
  axi_w_t                     w;
  logic                       w_ready;
  logic                       b_valid;
  axi_b_t                     b;
  logic    [ SAT_COUNT_W-1:0] comp_sat;
  logic    [ SAT_COUNT_W-1:0] det_sat;

  if (IMG_OUT) begin : g_img_out
    rdg_img_out #(
        .NUM_LANES(NUM_LANES)
    ) u_dut (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_start    (start),
        .i_flush    (flush),
        .i_stop     (stop),
        .o_done     (done),
        .o_idle     (idle),
        .o_err      (err),
        .o_err_resp (err_resp),
        .i_cplx_en  (cplx_en),
        .i_cplx_base(cplx_base),
        .i_rows     (rows),
        .i_valid    (in_valid),
        .o_ready    (in_ready),
        .i_data     (in_data),
        .i_strip    (in_strip),
        .i_line     (in_line),
        .i_pos      (in_pos),
        .i_last     (in_last),
        .o_aw_valid (aw_valid),
        .o_aw       (aw),
        .i_aw_ready (aw_ready),
        .o_w_valid  (w_valid),
        .o_w        (w),
        .i_w_ready  (w_ready),
        .i_b_valid  (b_valid),
        .i_b        (b)
    );

    assign ar_valid = 1'b0;
    assign ar       = '0;
    assign comp_sat = '0;
    assign det_sat  = '0;

  end else begin : g_compounder
    rdg_compounder #(
        .NUM_LANES(NUM_LANES)
    ) u_dut (
        .i_clk           (clk),
        .i_rst_n         (rst_n),
        .i_start         (start),
        .i_flush         (flush),
        .i_stop          (stop),
        .o_done          (done),
        .o_idle          (idle),
        .o_err           (err),
        .o_err_resp      (err_resp),
        .i_first_angle   (first_angle),
        .i_last_angle    (last_angle),
        .i_bmode_en      (bmode_en),
        .i_cplx_en       (cplx_en),
        .i_accum_base    (accum_base),
        .i_bmode_base    (bmode_base),
        .i_cplx_base     (cplx_base),
        .i_rows          (rows),
        .i_det_gain      (det_gain),
        .i_det_range     (det_range),
        .i_cplx_shift    (cplx_shift),
        .i_valid         (in_valid),
        .o_ready         (in_ready),
        .i_data          (in_data),
        .i_strip         (in_strip),
        .i_line          (in_line),
        .i_pos           (in_pos),
        .i_last          (in_last),
        .o_ar_valid      (ar_valid),
        .o_ar            (ar),
        .i_ar_ready      (ar_ready),
        .i_r_valid       (r_valid),
        .i_r             (r),
        .o_aw_valid      (aw_valid),
        .o_aw            (aw),
        .i_aw_ready      (aw_ready),
        .o_w_valid       (w_valid),
        .o_w             (w),
        .i_w_ready       (w_ready),
        .i_b_valid       (b_valid),
        .i_b             (b),
        .o_comp_sat_count(comp_sat),
        .o_det_sat_count (det_sat)
    );
  end

  tb_comp_mem u_mem (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_ar_valid(ar_valid),
      .i_ar      (ar),
      .o_ar_ready(ar_ready),
      .o_r_valid (r_valid),
      .o_r       (r),
      .i_aw_valid(aw_valid),
      .i_aw      (aw),
      .o_aw_ready(aw_ready),
      .i_w_valid (w_valid),
      .i_w       (w),
      .o_w_ready (w_ready),
      .o_b_valid (b_valid),
      .o_b       (b)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int     n_rows = 64;
  string  jobs = "S";
  int     bmode_on = 1;
  int     cplx_on = 1;
  bit     junk_unused;
  int     shift = 4;
  int     gain = -1289;
  int     slope = 6550;
  int     amp = 15;
  int     stall_in = 0;
  int     preload = 0;
  int     err_rd = -1;
  int     err_wr = -1;
  int     err_code = 2;
  int     flush_at = -1;
  int     reset_at = -1;
  int     perf = 0;
  int     max_cycles = WATCHDOG_DEFAULT;
  int     rate_min = 0;
  int     stop_at = -1;
  int     single_flush = 0;

  // ---------------------------------------------------------------------------
  // Checking state
  // ---------------------------------------------------------------------------
  int     errors;
  longint cycles;
  longint comp_sat_total;
  longint det_sat_total;
  int     new_ar;
  int     new_aw;
  int     accum_aw;
  longint err_cycle;
  bit     abort_stream;
  longint first_beat_cycle;
  longint last_beat_cycle;

  initial begin
    errors           = 0;
    cycles           = 0;
    comp_sat_total   = 0;
    det_sat_total    = 0;
    new_ar           = 0;
    new_aw           = 0;
    accum_aw         = 0;
    err_cycle        = -1;
    abort_stream     = 1'b0;
    first_beat_cycle = -1;
    last_beat_cycle  = -1;
  end

  longint acc_re[];
  longint acc_im[];
  longint in_re [];
  longint in_im [];

  function automatic void fail(input string msg);
    errors++;
    $error("tb_comp: %s", msg);
  endfunction

  function automatic bit coin(input int pct);
    return ($urandom_range(99, 0) < pct);
  endfunction

  // Cycle count, watchdog, saturation counts and new bus requests. The
  // monitor samples at the rising edge, so it sees the values of the cycle
  // that ends there, and keeps its counts with blocking updates.
  logic ar_wait_r;
  logic aw_wait_r;

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    cycles++;
    if (cycles > longint'(max_cycles)) begin
      $display("TEST FAILED: watchdog after %0d cycles", max_cycles);
      $fatal(1, "tb_comp: watchdog");
    end
    if (!rst_n) begin
      if (in_ready || ar_valid || aw_valid || w_valid) fail("transfer offered in reset");
      ar_wait_r <= 1'b0;
      aw_wait_r <= 1'b0;
    end else begin
      comp_sat_total += longint'(comp_sat);
      det_sat_total += longint'(det_sat);
      if (ar_valid && !ar_wait_r) new_ar++;
      if (aw_valid && !aw_wait_r) new_aw++;
      if (aw_valid && !aw_wait_r && longint'(aw.addr) >= ACCUM_BASE &&
          longint'(aw.addr) < ACCUM_BASE + 1024 * n_rows) begin
        accum_aw++;
      end
      if (err_cycle >= 0 && cycles > err_cycle) begin
        if (ar_valid && !ar_wait_r) fail("read burst presented after the error");
        if (aw_valid && !aw_wait_r) fail("write burst presented after the error");
      end
      if (err_cycle >= 0 && done) fail("done after an error");
      if (err && err_cycle < 0) err_cycle = cycles;
      ar_wait_r <= ar_valid && !ar_ready;
      aw_wait_r <= aw_valid && !aw_ready;
    end
  end
  /* verilator lint_on BLKSEQ */

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic longint random_part();
    longint span;
    span = longint'(1) << amp;
    return longint'($urandom_range(32'(2 * span - 1), 0)) - span;
  endfunction

  function automatic void make_rows();
    in_re = new[n_rows * COLS];
    in_im = new[n_rows * COLS];
    foreach (in_re[i]) begin
      in_re[i] = random_part();
      in_im[i] = random_part();
    end
  endfunction

  // Beat i of a strip in the pass-4 order of the FFT engine
  task automatic load_beat(input int beat);
    int per_strip;
    int strip;
    int rest;
    int group;
    int half;
    int pos;
    int row;
    per_strip = 4 * COLS * (QUAD_ROWS / NUM_LANES);
    strip = beat / per_strip;
    rest = beat % per_strip;
    group = rest / (COLS * (QUAD_ROWS / NUM_LANES));
    rest = rest % (COLS * (QUAD_ROWS / NUM_LANES));
    if (NUM_LANES == QUAD_ROWS) begin
      half = 0;
      pos  = rest;
    end else begin
      half = rest % 2;
      pos  = rest / 2;
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      row = 16 * strip + 4 * group + NUM_LANES * half + lane;
      in_data[lane].re = 16'(in_re[row*COLS+pos]);
      in_data[lane].im = 16'(in_im[row*COLS+pos]);
    end
    in_strip = STRIP_W'(strip);
    in_line  = LINE_W'(4 * group + NUM_LANES * half);
    in_pos   = POS_W'(pos);
    in_last  = (group == 3) && (pos == COLS - 1) && (half == QUAD_ROWS / NUM_LANES - 1);
  endtask

  // Inputs change at the falling edge; o_ready depends on registers only
  task automatic drive_stream();
    int beat;
    int total;
    bit took;
    beat  = 0;
    took  = 1'b0;
    total = n_rows / NUM_LANES * COLS;
    while (1) begin
      @(negedge clk);
      if (took) begin
        if (first_beat_cycle < 0) first_beat_cycle = cycles;
        last_beat_cycle = cycles;
        beat++;
        in_valid = 1'b0;
      end
      if (beat == total) break;
      if (abort_stream) return;
      if (!in_valid && coin(100 - stall_in)) begin
        load_beat(beat);
        in_valid = 1'b1;
      end
      took = in_valid && in_ready;
    end
    in_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Expected results
  // ---------------------------------------------------------------------------
  int exp_comp_sat;
  int exp_det_sat;

  function automatic logic [AXI_DATA_W-1:0] accum_beat(input int k);
    logic [AXI_DATA_W-1:0] word;
    int group;
    int x;
    int index;
    group = k / COLS;
    x = k % COLS;
    for (int place = 0; place < 4; place++) begin
      index = (4 * group + place) * COLS + x;
      word[64*place+:32] = 32'(acc_re[index]);
      word[64*place+32+:32] = 32'(acc_im[index]);
    end
    return word;
  endfunction

  function automatic void check_accum();
    int bad;
    logic [AXI_DATA_W-1:0] got;
    bad = 0;
    for (int k = 0; k < 32 * n_rows; k++) begin
      got = u_mem.read_beat(ACCUM_BASE + 32 * k);
      if (got !== accum_beat(k)) begin
        if (bad < 5) fail($sformatf("accumulator beat %0d: got %h want %h", k, got, accum_beat(k)));
        bad++;
      end
    end
    if (bad != 0) fail($sformatf("%0d accumulator beats differ", bad));
  endfunction

  function automatic void check_images(input bit compounded);
    int bad_b;
    int bad_c;
    int events_unused;
    longint re;
    longint im;
    logic [AXI_DATA_W-1:0] word;
    longint addr;
    int want;
    bad_b = 0;
    bad_c = 0;
    for (int z = 0; z < n_rows; z++) begin
      for (int x = 0; x < COLS; x++) begin
        re = compounded ? acc_re[z*COLS+x] : in_re[z*COLS+x];
        im = compounded ? acc_im[z*COLS+x] : in_im[z*COLS+x];
        if (bmode_on != 0 && !IMG_OUT) begin
          events_unused = 0;
          want = pixel(re, im, gain, slope, events_unused);
          addr = BMODE_BASE + longint'(128 * z) + longint'(x);
          word = u_mem.read_beat(addr);
          if (word[8*int'(addr%32)+:8] !== 8'(want)) begin
            if (bad_b < 5) begin
              fail($sformatf(
                   "B-mode (%0d, %0d): got %0d want %0d (pixel %0d %0d)",
                   z,
                   x,
                   word[8*int'(addr%32)+:8],
                   want,
                   re,
                   im
                   ));
            end
            bad_b++;
          end
        end
        if (cplx_on != 0) begin
          logic [31:0] want_c;
          events_unused = 0;
          if (IMG_OUT) begin
            want_c = {16'(im), 16'(re)};
          end else begin
            want_c[31:16] = 16'(complex_part(im, shift, events_unused));
            want_c[15:0]  = 16'(complex_part(re, shift, events_unused));
          end
          addr = CPLX_BASE + longint'(512 * z) + longint'(4 * x);
          word = u_mem.read_beat(addr);
          if (word[8*int'(addr%32)+:32] !== want_c) begin
            if (bad_c < 5) begin
              fail($sformatf(
                   "complex (%0d, %0d): got %h want %h", z, x, word[8*int'(addr%32)+:32], want_c));
            end
            bad_c++;
          end
        end
      end
    end
    if (bad_b != 0) fail($sformatf("%0d B-mode pixels differ", bad_b));
    if (bad_c != 0) fail($sformatf("%0d complex pixels differ", bad_c));
  endfunction

  // Sums and counts of one job
  function automatic void predict(input byte kind);
    exp_comp_sat = 0;
    exp_det_sat  = 0;
    if (IMG_OUT) return;
    foreach (in_re[i]) begin
      if (kind == "F" || kind == "S") begin
        acc_re[i] = in_re[i];
        acc_im[i] = in_im[i];
      end else begin
        acc_re[i] = accumulate(acc_re[i], in_re[i], exp_comp_sat);
        acc_im[i] = accumulate(acc_im[i], in_im[i], exp_comp_sat);
      end
      if (kind == "L" || kind == "S") begin
        if (bmode_on != 0) begin
          void'(pixel(acc_re[i], acc_im[i], gain, slope, exp_det_sat));
          if (acc_re[i] * acc_re[i] + acc_im[i] * acc_im[i] >= 256 && level_error(
                  acc_re[i], acc_im[i]
              ) > 1.5) begin
            fail($sformatf(
                 "level of (%0d, %0d) is %0d, %f from the logarithm",
                 acc_re[i],
                 acc_im[i],
                 level(
                     acc_re[i], acc_im[i]
                 ),
                 level_error(
                     acc_re[i], acc_im[i]
                 )
                 ));
          end
        end
        if (cplx_on != 0) begin
          void'(complex_part(acc_re[i], shift, exp_det_sat));
          void'(complex_part(acc_im[i], shift, exp_det_sat));
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One job
  // ---------------------------------------------------------------------------
  task automatic open_windows(input byte kind);
    u_mem.win_lo.delete();
    u_mem.win_hi.delete();
    if (!IMG_OUT && (kind == "F" || kind == "M")) begin
      u_mem.win_lo.push_back(ACCUM_BASE);
      u_mem.win_hi.push_back(ACCUM_BASE + 1024 * n_rows);
    end
    if (IMG_OUT || kind == "L" || kind == "S") begin
      if (bmode_on != 0 && !IMG_OUT) begin
        u_mem.win_lo.push_back(BMODE_BASE);
        u_mem.win_hi.push_back(BMODE_BASE + 128 * n_rows);
      end
      if (cplx_on != 0) begin
        u_mem.win_lo.push_back(CPLX_BASE);
        u_mem.win_hi.push_back(CPLX_BASE + 512 * n_rows);
      end
    end
    for (longint a = BMODE_BASE; a < BMODE_BASE + 128 * n_rows; a += 32) u_mem.mem.delete(a >> 5);
    for (longint a = CPLX_BASE; a < CPLX_BASE + 512 * n_rows; a += 32) u_mem.mem.delete(a >> 5);
  endtask

  task automatic pulse_start(input byte kind, input bit now);
    if (!now) @(negedge clk);
    first_angle = (kind == "F" || kind == "S");
    last_angle  = (kind == "L" || kind == "S");
    bmode_en    = (bmode_on != 0);
    cplx_en     = (cplx_on != 0);
    accum_base  = AXI_ADDR_W'(ACCUM_BASE);
    bmode_base  = AXI_ADDR_W'(BMODE_BASE);
    cplx_base   = AXI_ADDR_W'(CPLX_BASE);

    // With +junk_unused every buffer the job leaves alone gets a misaligned base
    if (junk_unused) begin
      if (!IMG_OUT && kind == "S") accum_base = AXI_ADDR_W'(ACCUM_BASE + JUNK_OFFSET);
      if (IMG_OUT || !last_angle || !bmode_en) bmode_base = AXI_ADDR_W'(BMODE_BASE + JUNK_OFFSET);
      if ((!IMG_OUT && !last_angle) || !cplx_en) cplx_base = AXI_ADDR_W'(CPLX_BASE + JUNK_OFFSET);
    end
    rows        = LEN_W'(n_rows);
    det_gain    = DET_W'(gain);
    det_range   = DET_W'(slope);
    cplx_shift  = CPLX_SHIFT_W'(shift);
    start       = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  // Containment as the sequencer does it: stop and flush, wait for idle, flush.
  // With +single_flush the second flush is left out.
  task automatic contain();
    int waited;
    bit taken;

    // A beat that the stream left offered may be taken at the next edge. It
    // is then dropped with the flush, because the stop is registered and the
    // same beat would be taken again, and otherwise held through the flush.
    taken = in_valid && in_ready;
    @(negedge clk);
    stop  = 1'b1;
    flush = 1'b1;
    if (taken) in_valid = 1'b0;
    @(negedge clk);
    flush    = 1'b0;
    in_valid = 1'b0;
    waited   = 0;
    while (!idle) begin
      @(negedge clk);
      waited++;
      if (waited > IDLE_BOUND) begin
        fail("not idle after the flush");
        break;
      end
    end
    if (u_mem.outstanding() != 0) fail("idle with bursts outstanding in the memory");
    if (single_flush == 0) begin
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
    end
    stop = 1'b0;
    @(negedge clk);
    if (!idle) fail("not idle after the second flush");
  endtask

  logic [1:0] seen_resp;

  task automatic wait_end(output bit got_err);
    got_err = 1'b0;
    while (1) begin
      @(posedge clk);
      if (err) begin
        got_err   = 1'b1;
        seen_resp = err_resp;
        break;
      end
      if (done) break;
    end
  endtask

  task automatic run_job(input byte kind, input bit now);
    int rd_before;
    int aw_before;
    int accum_before;
    bit got_err;
    longint started;
    longint comp_before;
    longint det_before;

    make_rows();
    predict(kind);
    open_windows(kind);
    rd_before    = u_mem.rd_bursts;
    aw_before    = new_aw;
    accum_before = accum_aw;
    comp_before  = comp_sat_total;
    det_before   = det_sat_total;
    abort_stream = 1'b0;
    first_beat_cycle = -1;

    pulse_start(kind, now);
    started = cycles;
    fork
      drive_stream();
    join_none
    wait_end(got_err);
    if (got_err) abort_stream = 1'b1;
    wait fork;

    if (got_err) begin
      fail($sformatf("unexpected error response %0d in job %c", seen_resp, kind));
      return;
    end
    repeat (2) @(posedge clk);
    if (!idle) fail("not idle after done");

    if (perf != 0) begin
      longint span;
      span = last_beat_cycle - first_beat_cycle + 1;
      $display("job %c: %0d four-row beats in %0d cycles from the first to the last, %0d to done",
               kind, 32 * n_rows, span, cycles - started);
      if (100 * 32 * n_rows < rate_min * span) begin
        fail($sformatf(
             "job %c took %0d beats per 100 cycles, below %0d",
             kind,
             100 * 32 * n_rows / span,
             rate_min
             ));
      end
    end

    // Traffic of the job
    if (!IMG_OUT) begin
      if ((kind == "F" || kind == "S") && u_mem.rd_bursts != rd_before) begin
        fail($sformatf("job %c read the accumulator", kind));
      end
      if ((kind == "M" || kind == "L") && u_mem.rd_bursts - rd_before != 2 * n_rows) begin
        fail($sformatf("job %c read %0d bursts", kind, u_mem.rd_bursts - rd_before));
      end
      if ((kind == "L" || kind == "S") && accum_aw != accum_before) begin
        fail($sformatf("job %c wrote the accumulator", kind));
      end
      if ((kind == "F" || kind == "M") && new_aw - aw_before != 2 * n_rows) begin
        fail($sformatf("job %c wrote %0d bursts", kind, new_aw - aw_before));
      end
      if ((kind == "L" || kind == "S") &&
          new_aw - aw_before != n_rows * cplx_on + n_rows / 4 * bmode_on) begin
        fail($sformatf("job %c wrote %0d bursts", kind, new_aw - aw_before));
      end
    end else if (new_aw - aw_before != n_rows * cplx_on) begin
      fail($sformatf("output unit wrote %0d bursts", new_aw - aw_before));
    end

    // Contents and counts
    if (!IMG_OUT && (kind == "F" || kind == "M")) check_accum();
    if (IMG_OUT || kind == "L" || kind == "S") check_images(!IMG_OUT);
    if (comp_sat_total - comp_before != longint'(exp_comp_sat)) begin
      fail($sformatf(
           "job %c: %0d accumulator saturations, model %0d",
           kind,
           comp_sat_total - comp_before,
           exp_comp_sat
           ));
    end
    if (det_sat_total - det_before != longint'(exp_det_sat)) begin
      fail($sformatf(
           "job %c: %0d detector saturations, model %0d",
           kind,
           det_sat_total - det_before,
           exp_det_sat
           ));
    end
    $display("job %c: %0d rows, %0d accumulator and %0d detector saturations", kind, n_rows,
             exp_comp_sat, exp_det_sat);
  endtask

  // A job that ends in an error, a flush or a reset
  task automatic run_broken_job(input byte kind);
    bit got_err;
    make_rows();
    predict(kind);
    open_windows(kind);
    abort_stream = 1'b0;
    err_cycle = -1;
    pulse_start(kind, 1'b0);

    if (err_rd >= 0 || err_wr >= 0) begin
      fork
        drive_stream();
      join_none
      wait_end(got_err);
      abort_stream = 1'b1;
      if (!got_err) begin
        fail("job ended without the planted error");
      end else if (seen_resp !== 2'(err_code)) begin
        fail($sformatf("error response %0d, want %0d", seen_resp, err_code));
      end
      wait fork;
      contain();
      $display("job %c: error response %0d reported at cycle %0d and contained", kind, seen_resp,
               err_cycle);
    end else if (stop_at >= 0) begin
      // i_stop alone: nothing new after the next cycle, outstanding bursts end
      int waited;
      fork
        drive_stream();
      join_none
      repeat (stop_at) @(posedge clk);
      @(negedge clk);
      stop      = 1'b1;
      err_cycle = cycles + 2;
      waited    = 0;
      while (u_mem.outstanding() != 0 || ar_valid || aw_valid || w_valid) begin
        @(negedge clk);
        waited++;
        if (waited > IDLE_BOUND) begin
          fail("bursts still outstanding after the stop");
          break;
        end
      end
      repeat (50) @(negedge clk);
      if (u_mem.outstanding() != 0 || ar_valid || aw_valid) fail("new bursts during the stop");
      abort_stream = 1'b1;
      wait fork;
      contain();
      $display("job %c: stopped %0d cycles after its start, quiet %0d cycles later", kind, stop_at,
               waited);
    end else if (flush_at >= 0) begin
      fork
        drive_stream();
      join_none
      repeat (flush_at) @(posedge clk);
      abort_stream = 1'b1;
      wait fork;
      contain();
      $display("job %c: flushed %0d cycles after its start", kind, flush_at);
    end else begin
      fork
        drive_stream();
      join_none
      repeat (reset_at) @(posedge clk);
      abort_stream = 1'b1;
      wait fork;
      @(negedge clk);
      rst_n    = 1'b0;
      in_valid = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      if (!idle) fail("not idle out of reset");
      $display("job %c: reset %0d cycles after its start", kind, reset_at);
    end
    u_mem.win_lo.delete();
    u_mem.win_hi.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    void'($value$plusargs("rows=%d", n_rows));
    void'($value$plusargs("jobs=%s", jobs));
    void'($value$plusargs("bmode=%d", bmode_on));
    void'($value$plusargs("cplx=%d", cplx_on));
    junk_unused = $test$plusargs("junk_unused");
    void'($value$plusargs("shift=%d", shift));
    void'($value$plusargs("gain=%d", gain));
    void'($value$plusargs("range=%d", slope));
    void'($value$plusargs("amp=%d", amp));
    void'($value$plusargs("stall_in=%d", stall_in));
    void'($value$plusargs("preload=%d", preload));
    void'($value$plusargs("lat_min=%d", u_mem.lat_min));
    void'($value$plusargs("lat_max=%d", u_mem.lat_max));
    void'($value$plusargs("ready=%d", u_mem.ready_pct));
    void'($value$plusargs("err_rd=%d", err_rd));
    void'($value$plusargs("err_wr=%d", err_wr));
    void'($value$plusargs("err_resp=%d", err_code));
    void'($value$plusargs("flush_at=%d", flush_at));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("perf=%d", perf));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("rate_min=%d", rate_min));
    void'($value$plusargs("stop_at=%d", stop_at));
    void'($value$plusargs("single_flush=%d", single_flush));
    u_mem.err_resp = 2'(err_code);

    rst_n          = 1'b0;
    start          = 1'b0;
    flush          = 1'b0;
    stop           = 1'b0;
    in_valid       = 1'b0;
    in_data        = '0;
    in_strip       = '0;
    in_line        = '0;
    in_pos         = '0;
    in_last        = 1'b0;
    first_angle    = 1'b0;
    last_angle     = 1'b0;
    bmode_en       = 1'b0;
    accum_base     = AXI_ADDR_W'(ACCUM_BASE);
    bmode_base     = AXI_ADDR_W'(BMODE_BASE);
    cplx_base      = AXI_ADDR_W'(CPLX_BASE);
    cplx_en        = 1'b0;
    rows           = LEN_W'(64);
    det_gain       = '0;
    det_range      = '0;
    cplx_shift     = '0;

    acc_re         = new[n_rows * COLS];
    acc_im         = new[n_rows * COLS];

    // The accumulator of an earlier frame, near full scale
    if (preload != 0) begin
      for (int k = 0; k < 32 * n_rows; k++) begin
        logic [AXI_DATA_W-1:0] word;
        for (int place = 0; place < 8; place++) begin
          longint value;
          value = (place % 2 == 0) ? 64'sh7FFF_0000 : -64'sh7FFF_0000;
          value = value + longint'($urandom_range(65535, 0)) - 32768;
          word[32*place+:32] = 32'(value);
        end
        u_mem.write_beat(ACCUM_BASE + 32 * k, word);
        for (int place = 0; place < 4; place++) begin
          acc_re[(4*(k/COLS)+place)*COLS+k%COLS] = longint'($signed(word[64*place+:32]));
          acc_im[(4*(k/COLS)+place)*COLS+k%COLS] = longint'($signed(word[64*place+32+:32]));
        end
      end
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    if (err_rd >= 0 || err_wr >= 0 || flush_at >= 0 || reset_at >= 0 || stop_at >= 0) begin
      u_mem.rd_err_burst = err_rd;
      u_mem.wr_err_burst = (err_wr >= 0) ? u_mem.wr_bursts + err_wr : -1;
      run_broken_job(byte'(jobs[0]));
      u_mem.rd_err_burst = -1;
      u_mem.wr_err_burst = -1;
      err_cycle = -1;
      // After a reset the next start comes in the first cycle out of reset
      for (int j = 1; j < jobs.len(); j++) begin
        run_job(byte'(jobs[j]), (j == 1) && (reset_at >= 0));
      end
    end else begin
      for (int j = 0; j < jobs.len(); j++) begin
        run_job(byte'(jobs[j]), 1'b0);
      end
    end

    repeat (10) @(posedge clk);
    errors += u_mem.errors;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "tb_comp: %0d errors", errors);
    end
    $finish;
  end

endmodule
