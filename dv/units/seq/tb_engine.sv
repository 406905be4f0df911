// =============================================================================
// tb_engine.sv : four passes through the engine routing
// =============================================================================

`timescale 1ns / 1ps

module tb_engine #(
    parameter int NUM_LANES    = 4,
    parameter int FFT_MAX_LOG2 = 10
);

  import rdg_pkg::*;
  import rdg_engine_pkg::*;

  localparam int WATCHDOG = 300_000;
  localparam int LEN = 128;
  localparam int N = 128;

  localparam longint RECORD = 64'h10_0000;
  localparam longint SCRATCH_A = 64'h20_0000;
  localparam longint SCRATCH_B = 64'h40_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #6.25 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("watchdog expired after %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endtask

  // ===========================================================================
  // Engine, memory and constants
  // ===========================================================================
  logic                                                   start;
  logic                                                   flush;
  logic                                                   stop;
  engine_cfg_t                                            cfg;
  rdg_stolt_pkg::job_const_t                              job_const;
  logic                                                   pass_done;
  logic                                                   rd_done;
  logic                                                   idle;
  logic                                                   err;
  logic                      [                       1:0] err_resp;
  rdg_reg_pkg::sat_counts_t                               sat;
  logic                                                   ar_valid;
  axi_ax_t                                                ar;
  logic                                                   ar_ready;
  logic                                                   r_valid;
  axi_r_t                                                 r;
  logic                                                   aw_valid;
  axi_ax_t                                                aw;
  logic                                                   aw_ready;
  logic                                                   w_valid;
  axi_w_t                                                 w;
  logic                                                   w_ready;
  logic                                                   b_valid;
  axi_b_t                                                 b;
  logic                                                   row_valid;
  logic                                                   row_ready;
  cplx16_t                   [             NUM_LANES-1:0] row_data;
  logic                      [               STRIP_W-1:0] row_strip;
  logic                      [                LINE_W-1:0] row_line;
  logic                      [                 POS_W-1:0] row_pos;
  logic                                                   row_last;
  logic                                                   rcp_req;
  logic                      [ rdg_stolt_pkg::MANT_W-1:0] rcp_mant;
  logic                                                   rcp_valid;
  logic                      [rdg_stolt_pkg::RECIP_W-1:0] rcp_recip;
  logic                                                   const_start;
  logic                                                   const_busy;
  logic                                                   const_done;

  rdg_engine #(
      .NUM_LANES   (NUM_LANES),
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_start    (start),
      .i_flush    (flush),
      .i_stop     (stop),
      .i_cfg      (cfg),
      .i_const    (job_const),
      .i_out_exp  (8'sd2),
      .o_pass_done(pass_done),
      .o_rd_done  (rd_done),
      .o_idle     (idle),
      .o_err      (err),
      .o_err_resp (err_resp),
      .o_sat      (sat),
      .o_ar_valid (ar_valid),
      .o_ar       (ar),
      .i_ar_ready (ar_ready),
      .i_r_valid  (r_valid),
      .i_r        (r),
      .o_aw_valid (aw_valid),
      .o_aw       (aw),
      .i_aw_ready (aw_ready),
      .o_w_valid  (w_valid),
      .o_w        (w),
      .i_w_ready  (w_ready),
      .i_b_valid  (b_valid),
      .i_b        (b),
      .o_row_valid(row_valid),
      .i_row_ready(row_ready),
      .o_row_data (row_data),
      .o_row_strip(row_strip),
      .o_row_line (row_line),
      .o_row_pos  (row_pos),
      .o_row_last (row_last),
      .i_rcp_valid(rcp_req),
      .i_rcp_mant (rcp_mant),
      .o_rcp_valid(rcp_valid),
      .o_rcp_recip(rcp_recip)
  );

  tb_dma_mem u_mem (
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

  rdg_job_const u_const (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (const_start),
      .i_flush      (1'b0),
      .i_angle      (16'sd1200),
      .i_sound_speed(16'd1540),
      .i_rec_len    (11'(LEN)),
      .i_demod      (16'd8192),
      .i_band_lo    (-11'(N / 2)),
      .i_band_hi    (11'(N / 2 - 1)),
      .i_time_offset(16'sd0),
      .i_pitch      (16'd5033),
      .i_rate       (16'd19531),
      .o_busy       (const_busy),
      .o_done       (const_done),
      .o_const      (job_const),
      .o_rcp_valid  (rcp_req),
      .o_rcp_mant   (rcp_mant),
      .i_rcp_valid  (rcp_valid),
      .i_rcp_recip  (rcp_recip)
  );

  // ===========================================================================
  // Pass-4 rows
  // ===========================================================================
  int row_pct = 100;
  int row_beats = 0;
  int row_nonzero = 0;
  int rd_done_count = 0;

  always @(negedge clk) row_ready <= rst_n && (($urandom % 100) < row_pct);

  always @(posedge clk) begin
    if (row_valid && row_ready) begin
      row_beats++;
      if (row_data != '0) row_nonzero++;
    end
    if (rd_done) rd_done_count++;
    if (err) fail($sformatf("engine error with response %0d", err_resp));
  end

  // ===========================================================================
  // Passes
  // ===========================================================================
  // Band window of B = N bins of the 2N grid, centred on baseband
  function automatic engine_cfg_t pass_cfg(input int pass, input logic [63:0] mask);
    engine_cfg_t c = '0;
    c.ch_mask = mask;
    c.sched   = 10'h3FE;
    c.band_lo = -11'(N / 2);
    c.band    = 12'(N);
    c.rec_len = 11'(LEN);
    case (pass)
      1: begin
        c.pass = PASS_AXIAL;
        c.log2_n = 4'($clog2(N));
        c.inverse = 0;
        c.lines = 128;
        c.rd_base = 40'(RECORD);
        c.rd_rows = 64;
        c.rd_cols = 12'(LEN);
        c.rd_by_col = 0;
        c.rd_lines = 128;
        c.rd_line_len = 12'(N);
        c.wr_base = 40'(SCRATCH_A);
        c.wr_rows = 128;
        c.wr_cols = 12'(N / 2);
        c.wr_split = 1;
      end
      2: begin
        c.pass = PASS_LATERAL;
        c.log2_n = 7;
        c.inverse = 0;
        c.lines = 12'(N);
        c.rd_base = 40'(SCRATCH_A);
        c.rd_rows = 64;
        c.rd_cols = 12'(N);
        c.rd_by_col = 1;
        c.rd_lines = 12'(N);
        c.rd_line_len = 128;
        c.wr_base = 40'(SCRATCH_B);
        c.wr_rows = 12'(N);
        c.wr_cols = 128;
      end
      3: begin
        c.pass = PASS_STOLT;
        c.log2_n = 4'($clog2(N));
        c.inverse = 1;
        c.lines = 128;
        c.rd_base = 40'(SCRATCH_B);
        c.rd_rows = 12'(N);
        c.rd_cols = 128;
        c.rd_by_col = 1;
        c.rd_lines = 128;
        c.rd_line_len = 12'(N / 2);
        c.rd_pair = 1;
        c.rd_pair_ofs = 40'(N * 256);
        c.wr_base = 40'(SCRATCH_A);
        c.wr_rows = 128;
        c.wr_cols = 12'(N);
      end
      default: begin
        c.pass = PASS_INV_LAT;
        c.log2_n = 7;
        c.inverse = 1;
        c.lines = 12'(N);
        c.rd_base = 40'(SCRATCH_A);
        c.rd_rows = 128;
        c.rd_cols = 12'(N);
        c.rd_by_col = 1;
        c.rd_lines = 12'(N);
        c.rd_line_len = 128;
      end
    endcase
    return c;
  endfunction

  task automatic run_pass(input int pass, input logic [63:0] mask, input longint rd_lo,
                          input longint rd_hi, input longint wr_lo, input longint wr_hi);
    int began = cycle;
    int rd_bursts = u_mem.rd_bursts;
    int wr_bursts = u_mem.wr_bursts;
    u_mem.rd_lo = rd_lo;
    u_mem.rd_hi = rd_hi;
    u_mem.wr_lo = wr_lo;
    u_mem.wr_hi = wr_hi;
    u_mem.rd_pass_first = u_mem.rd_bursts;
    @(negedge clk);
    cfg = pass_cfg(pass, mask);
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (!pass_done) @(negedge clk);
    $display("pass %0d: %0d cycles, %0d read and %0d write bursts", pass, cycle - began,
             u_mem.rd_bursts - rd_bursts, u_mem.wr_bursts - wr_bursts);
    if (u_mem.outstanding() != 0) fail("responses outstanding at the end of the pass");
    repeat (3) @(negedge clk);
    if (!idle) fail("engine not idle after the pass");
  endtask

  function automatic bit region_zero(input longint lo, input longint hi);
    for (longint a = lo; a < hi; a += 32) begin
      if (u_mem.read_beat(a) != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  string test_name;
  logic [63:0] mask;

  initial begin
    start = 1'b0;
    flush = 1'b0;
    stop = 1'b0;
    cfg = '0;
    const_start = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "passes";
    void'($value$plusargs("row_ready=%d", row_pct));
    void'($value$plusargs("ready=%d", u_mem.ready_pct));
    u_mem.lat_min = 4;
    u_mem.lat_max = 40;
    u_mem.interleave = 1'b1;

    // Record of small random values
    for (longint a = RECORD; a < RECORD + 64 * LEN * 4; a += 4) begin
      u_mem.poke(a, {4'($urandom), 12'($urandom), 4'($urandom), 12'($urandom)});
    end
    u_mem.clear(SCRATCH_A, SCRATCH_A + 512 * N);
    u_mem.clear(SCRATCH_B, SCRATCH_B + 512 * N);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    const_start = 1'b1;
    @(negedge clk);
    const_start = 1'b0;
    while (!const_done) @(negedge clk);

    mask = (test_name == "masked") ? 64'h0 : '1;
    run_pass(1, mask, RECORD, RECORD + 64 * LEN * 4, SCRATCH_A, SCRATCH_A + 256 * N);
    if (rd_done_count != 1) fail("pass 1 read side did not report done once");
    if (region_zero(SCRATCH_A, SCRATCH_A + 256 * N)) fail("pass 1 wrote only zeros");
    run_pass(2, mask, SCRATCH_A, SCRATCH_A + 256 * N, SCRATCH_B, SCRATCH_B + 512 * N);
    if (test_name == "masked") begin
      if (!region_zero(SCRATCH_B, SCRATCH_B + 512 * N))
        fail("masked channels reached pass 2 output");
    end else if (region_zero(SCRATCH_B, SCRATCH_B + 512 * N)) begin
      fail("pass 2 wrote only zeros");
    end
    run_pass(3, mask, SCRATCH_B, SCRATCH_B + 512 * N, SCRATCH_A, SCRATCH_A + 512 * N);
    run_pass(4, mask, SCRATCH_A, SCRATCH_A + 512 * N, 0, 0);
    if (row_beats != N * 128 / NUM_LANES) fail($sformatf("%0d pass-4 row beats", row_beats));
    if (test_name != "masked" && row_nonzero == 0) fail("pass-4 rows are all zero");
    if (u_mem.errors != 0) fail($sformatf("%0d memory model errors", u_mem.errors));
    $display("saturation counts seen: fft %0d steer %0d stolt %0d align %0d", sat.fft, sat.steer,
             sat.stolt, sat.align);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
