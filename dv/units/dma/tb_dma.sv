// =============================================================================
// tb_dma.sv : tiled DMA testbench, read and write round trip
// =============================================================================

`timescale 1ns / 1ps

module tb_dma
  import rdg_pkg::*;
  import rdg_dma_pkg::DIM_W;
  import rdg_dma_pkg::STRIP_W;
  import rdg_dma_pkg::PAIR;
#(
    parameter int NUM_LANES = 4
);

  localparam int SLOTS = TILE_DIM / NUM_LANES;
  localparam logic [AXI_ADDR_W-1:0] RD_BASE = 40'h12_3456_0000;
  localparam logic [AXI_ADDR_W-1:0] WR_BASE = 40'h9A_BC00_0000;
  // Start-up of a pass at 32-cycle latency and 80% ready: the first tile can
  // wait behind all eight reserved bursts returned out of order (128 beats in
  // about 160 cycles), then fills the corner turn once (32 to 64 cycles)
  localparam int PERF_ALLOWANCE = 256;
  localparam int IDLE_BOUND = 4;

  // ---------------------------------------------------------------------------
  // Clock, reset and settings
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;
  int     errors;

  int     rows;
  int     cols;
  int     by_col;
  int     repeat_lines;
  int     pair;
  int     split;
  int     line_len;
  int     passes;
  int     stall_pct;
  int     flush_at;
  int     reset_at;
  int     err_rd;
  int     err_wr;
  int     perf;
  int     perf_limit;
  int     max_cycles;

  initial begin
    clk = 1'b0;
    forever #6.25 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                    rd_start;
  logic                    rd_done;
  logic                    rd_flush;
  logic                    rd_idle;
  logic                    rd_err;
  logic    [          1:0] rd_err_resp;
  logic                    wr_start;
  logic                    wr_done;
  logic                    wr_flush;
  logic                    wr_idle;
  logic                    wr_err;
  logic    [          1:0] wr_err_resp;
  logic    [    DIM_W-1:0] cfg_rows;
  logic    [    DIM_W-1:0] cfg_cols;
  logic                    cfg_by_col;
  logic    [    DIM_W-1:0] cfg_line_len;
  logic    [    DIM_W-1:0] cfg_lines;
  logic                    cfg_pair;
  logic                    cfg_split;
  logic [AXI_ADDR_W-1:0]   cfg_pair_ofs;

  logic                    ar_valid;
  axi_ax_t                 ar;
  logic                    ar_ready;
  logic                    r_valid;
  axi_r_t                  r;
  logic                    aw_valid;
  axi_ax_t                 aw;
  logic                    aw_ready;
  logic                    w_valid;
  axi_w_t                  w;
  logic                    w_ready;
  logic                    b_valid;
  axi_b_t                  b;

  logic                              s_valid;
  logic                              s_ready;
  cplx16_t [NUM_LANES-1:0][PAIR-1:0] s_data;
  cplx16_t [NUM_LANES-1:0]           s_data_even;
  logic    [    STRIP_W-1:0]         s_strip;
  logic    [   LINE_W-1:0] s_line;
  logic    [    POS_W-1:0] s_pos;
  logic                    s_last;
  logic                    wr_in_ready;
  logic                    gate;

  rdg_dma_rd #(
      .NUM_LANES(NUM_LANES)
  ) u_rd (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_rd_base    (RD_BASE),
      .i_rd_rows    (cfg_rows),
      .i_rd_cols    (cfg_cols),
      .i_rd_by_col  (cfg_by_col),
      .i_rd_lines   (cfg_lines),
      .i_rd_line_len(cfg_line_len),
      .i_rd_pair    (cfg_pair),
      .i_rd_pair_ofs(cfg_pair_ofs),
      .i_rd_start   (rd_start),
      .o_rd_done    (rd_done),
      .i_flush      (rd_flush),
      .i_stop       (wr_err),
      .o_idle       (rd_idle),
      .o_err        (rd_err),
      .o_err_resp   (rd_err_resp),
      .o_ar_valid   (ar_valid),
      .o_ar         (ar),
      .i_ar_ready   (ar_ready),
      .i_r_valid    (r_valid),
      .i_r          (r),
      .o_valid      (s_valid),
      .i_ready      (s_ready),
      .o_data       (s_data),
      .o_strip      (s_strip),
      .o_line       (s_line),
      .o_pos        (s_pos),
      .o_last       (s_last)
  );

  // Random stalls between the two sides, which pass element 0 of each lane
  assign s_ready = wr_in_ready && gate;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      s_data_even[l] = s_data[l][0];
    end
  end

  rdg_dma_wr #(
      .NUM_LANES(NUM_LANES)
  ) u_wr (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_wr_base (WR_BASE),
      .i_wr_rows (cfg_lines),
      .i_wr_cols (cfg_line_len),
      .i_wr_split(cfg_split),
      .i_wr_start(wr_start),
      .o_wr_done (wr_done),
      .i_flush   (wr_flush),
      .i_stop    (rd_err),
      .o_idle    (wr_idle),
      .o_err     (wr_err),
      .o_err_resp(wr_err_resp),
      .i_valid   (s_valid && gate),
      .o_ready   (wr_in_ready),
      .i_data    (s_data_even),
      .i_strip   (s_strip),
      .i_line    (s_line),
      .i_pos     (s_pos),
      .i_last    (s_last),
      .o_aw_valid(aw_valid),
      .o_aw      (aw),
      .i_aw_ready(aw_ready),
      .o_w_valid (w_valid),
      .o_w       (w),
      .i_w_ready (w_ready),
      .i_b_valid (b_valid),
      .i_b       (b)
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

  // ---------------------------------------------------------------------------
  // Reference matrices
  // ---------------------------------------------------------------------------
  logic [11:0] salt;

  function automatic longint elem_addr(input longint base, input int ncols, input int row,
                                       input int col);
    return base + longint'(((row / 16) * (ncols / 16) + col / 16) * TILE_BYTES) +
        longint'((row % 16) * 64 + (col % 16) * 4);
  endfunction

  function automatic logic [31:0] src_value(input int row, input int col);
    return {salt, row[9:0], col[9:0]};
  endfunction

  // Lines of the pass wrap over the matrix lines; a paired line takes its
  // second element from the lower half of the rows
  function automatic logic [31:0] line_value(input int line, input int pos, input int elem = 0);
    int extent;
    int mat_line;
    extent = by_col ? rows : cols;
    mat_line = line % (by_col ? cols : rows);
    if (pair) begin
      if (pos >= rows / 2) begin
        return '0;
      end
      return src_value(elem * rows / 2 + pos, mat_line);
    end
    if (elem != 0 || pos >= extent) begin
      return '0;
    end
    return by_col ? src_value(pos, mat_line) : src_value(mat_line, pos);
  endfunction

  function automatic int num_lines();
    return (by_col ? cols : rows) * repeat_lines;
  endfunction

  // Output element of line and position, with the split into two halves
  function automatic longint out_addr(input int line, input int pos);
    int half;
    half = num_lines() / 2;
    if (split) begin
      return elem_addr(WR_BASE, 2 * line_len, line % half, (line / half) * line_len + pos);
    end
    return elem_addr(WR_BASE, line_len, line, pos);
  endfunction

  function automatic int read_bursts();
    return num_lines() * (by_col ? rows : cols) / 128;
  endfunction

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) begin
      $error("%0d: %s", cycle, msg);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  logic         check_en;
  int           exp_strip;
  int           exp_pos;
  int           exp_slot;
  int           beats_seen;
  logic         rd_done_seen;
  logic         wr_done_seen;
  longint       rd_done_cycle;
  longint       wr_done_cycle;
  logic         err_seen;
  longint       err_cycle;
  logic   [1:0] err_resp_seen;
  logic         err_from_rd;
  logic         ar_valid_q;
  logic         ar_fire_q;
  logic         aw_valid_q;
  logic         aw_fire_q;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("TEST FAILED: cycle watchdog at %0d cycles", cycle);
      $fatal(1, "cycle watchdog");
    end
  end

  // Element stream order and values
  always @(posedge clk) begin
    if (rst_n && check_en && s_valid && s_ready) begin
      if (int'(s_strip) != exp_strip || int'(s_pos) != exp_pos ||
          int'(s_line) != exp_slot * NUM_LANES ||
          s_last != (exp_pos == line_len - 1 && exp_slot == SLOTS - 1)) begin
        fail($sformatf(
             "stream beat strip %0d line %0d pos %0d last %0d, expected %0d %0d %0d",
             s_strip,
             s_line,
             s_pos,
             s_last,
             exp_strip,
             exp_slot * NUM_LANES,
             exp_pos
             ));
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int e = 0; e < PAIR; e++) begin
          logic [31:0] expect_value;
          expect_value = line_value(exp_strip * 16 + exp_slot * NUM_LANES + l, exp_pos, e);
          if (s_data[l][e] !== expect_value) begin
            fail($sformatf(
                 "strip %0d line %0d pos %0d element %0d: got %h expected %h",
                 exp_strip,
                 exp_slot * NUM_LANES + l,
                 exp_pos,
                 e,
                 s_data[l][e],
                 expect_value
                 ));
          end
        end
      end
      beats_seen++;
      if (exp_slot == SLOTS - 1) begin
        exp_slot = 0;
        if (exp_pos == line_len - 1) begin
          exp_pos = 0;
          exp_strip++;
        end else begin
          exp_pos++;
        end
      end else begin
        exp_slot++;
      end
    end
  end

  // Done, error and issue monitors
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_fire_q  <= 1'b0;
      aw_valid_q <= 1'b0;
      aw_fire_q  <= 1'b0;
    end else begin
      ar_valid_q <= ar_valid;
      ar_fire_q  <= ar_valid && ar_ready;
      aw_valid_q <= aw_valid;
      aw_fire_q  <= aw_valid && aw_ready;
      if (rd_done) begin
        rd_done_seen  = 1'b1;
        rd_done_cycle = cycle;
      end
      if (wr_done) begin
        wr_done_seen  = 1'b1;
        wr_done_cycle = cycle;
      end
      if (rd_err || wr_err) begin
        if (!err_seen) begin
          err_seen      = 1'b1;
          err_cycle     = cycle;
          err_resp_seen = rd_err ? rd_err_resp : wr_err_resp;
          err_from_rd   = rd_err;
        end
      end
      // No burst is loaded in or after the cycle that reports an error
      if (err_seen && cycle > err_cycle) begin
        if (ar_valid && (!ar_valid_q || ar_fire_q)) fail("AR issued after a read error");
        if (aw_valid && (!aw_valid_q || aw_fire_q)) fail("AW issued after a write error");
      end
    end
  end

  // Nothing moves while in reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 1) begin
      if (ar_valid || aw_valid || w_valid || s_valid || wr_in_ready) begin
        fail("a port is active in reset");
      end
    end
  end

  always @(negedge clk) begin
    gate <= ($urandom_range(99, 0) >= stall_pct);
  end

  // ---------------------------------------------------------------------------
  // Pass sequencing
  // ---------------------------------------------------------------------------
  task automatic setup_pass();
    salt = 12'(($urandom() & 12'hFFF) | 12'h800);
    for (int row = 0; row < rows; row++) begin
      for (int col = 0; col < cols; col++) begin
        u_mem.poke(elem_addr(RD_BASE, cols, row, col), src_value(row, col));
      end
    end
    u_mem.clear(longint'(WR_BASE), longint'(WR_BASE) + longint'(num_lines() * line_len * 4));
    u_mem.rd_pass_first = u_mem.rd_bursts;
    u_mem.rd_lo         = longint'(RD_BASE);
    u_mem.rd_hi         = longint'(RD_BASE) + longint'(rows * cols * 4);
    u_mem.wr_lo         = longint'(WR_BASE);
    u_mem.wr_hi         = longint'(WR_BASE) + longint'(num_lines() * line_len * 4);
    cfg_rows            = DIM_W'(rows);
    cfg_cols            = DIM_W'(cols);
    cfg_by_col          = by_col[0];
    cfg_line_len        = DIM_W'(line_len);
    cfg_lines           = DIM_W'(num_lines());
    cfg_pair            = pair[0];
    cfg_split           = split[0];
    cfg_pair_ofs        = AXI_ADDR_W'(rows / 2 * cols * 4);
    exp_strip           = 0;
    exp_pos             = 0;
    exp_slot            = 0;
    beats_seen          = 0;
    rd_done_seen        = 1'b0;
    wr_done_seen        = 1'b0;
    err_seen            = 1'b0;
    check_en            = 1'b1;
  endtask

  task automatic pulse_start();
    rd_start = 1'b1;
    wr_start = 1'b1;
    @(negedge clk);
    rd_start = 1'b0;
    wr_start = 1'b0;
  endtask

  // Flush both sides, then wait for both bus sides to drain and check that
  // both sides go idle within the bound after the last response
  task automatic flush_and_wait();
    longint quiet_cycle;
    check_en = 1'b0;
    rd_flush = 1'b1;
    wr_flush = 1'b1;
    @(negedge clk);
    rd_flush = 1'b0;
    wr_flush = 1'b0;
    quiet_cycle = -1;
    while (!(rd_idle && wr_idle)) begin
      if (quiet_cycle < 0 && !ar_valid && !aw_valid && !w_valid && !r_valid && !b_valid &&
          u_mem.outstanding() == 0) begin
        quiet_cycle = cycle;
      end
      if (quiet_cycle >= 0 && cycle > quiet_cycle + IDLE_BOUND) begin
        fail($sformatf("not idle %0d cycles after the last response", IDLE_BOUND));
        break;
      end
      @(negedge clk);
    end
    if (s_valid) fail("stream valid after flush");
  endtask

  task automatic check_pass(input longint start_cycle);
    int total_beats;
    int bad;
    longint rd_cycles;
    total_beats = (num_lines() / 16) * line_len * SLOTS;
    rd_cycles   = rd_done_cycle - start_cycle;
    if (beats_seen != total_beats) begin
      fail($sformatf("%0d stream beats, expected %0d", beats_seen, total_beats));
    end
    $display("read pass: %0d beats in %0d cycles, write pass done after %0d cycles", total_beats,
             rd_cycles, wr_done_cycle - start_cycle);
    if (perf_limit == 0) begin
      perf_limit = total_beats;
    end
    if (perf && rd_cycles > perf_limit + PERF_ALLOWANCE) begin
      fail($sformatf("read pass took %0d cycles for %0d beats", rd_cycles, total_beats));
    end
    bad = 0;
    for (int line = 0; line < num_lines(); line++) begin
      for (int pos = 0; pos < line_len; pos++) begin
        logic [31:0] got;
        got = u_mem.peek(out_addr(line, pos));
        if (got !== line_value(line, pos)) begin
          bad++;
          if (bad <= 5) begin
            fail($sformatf(
                 "output (%0d, %0d) = %h, expected %h", line, pos, got, line_value(line, pos)));
          end
        end
      end
    end
    if (bad != 0) fail($sformatf("%0d output elements wrong", bad));
  endtask

  task automatic wait_done(input longint start_cycle);
    while (!(rd_done_seen && wr_done_seen)) begin
      @(negedge clk);
    end
    check_pass(start_cycle);
  endtask

  initial begin
    longint start_cycle;
    int     rd_before;
    int     wr_before;

    if (!$value$plusargs("rows=%d", rows)) rows = 64;
    if (!$value$plusargs("cols=%d", cols)) cols = 64;
    if (!$value$plusargs("by_col=%d", by_col)) by_col = 0;
    if (!$value$plusargs("repeat=%d", repeat_lines)) repeat_lines = 1;
    if (!$value$plusargs("pair=%d", pair)) pair = 0;
    if (!$value$plusargs("split=%d", split)) split = 0;
    if (!$value$plusargs("line_len=%d", line_len)) line_len = by_col ? rows / (pair + 1) : cols;
    if (!$value$plusargs("passes=%d", passes)) passes = 2;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("flush_at=%d", flush_at)) flush_at = -1;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("err_rd=%d", err_rd)) err_rd = -1;
    if (!$value$plusargs("err_wr=%d", err_wr)) err_wr = -1;
    if (!$value$plusargs("perf=%d", perf)) perf = 0;
    if (!$value$plusargs("perf_limit=%d", perf_limit)) perf_limit = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("ready=%d", u_mem.ready_pct)) u_mem.ready_pct = 80;
    void'($value$plusargs("w_ready=%d", u_mem.w_ready_pct));
    void'($value$plusargs("w_low=%d", u_mem.w_low_cycles));
    void'($value$plusargs("w_period=%d", u_mem.w_period));
    void'($value$plusargs("w_hold_left=%d", u_mem.w_hold_left));
    if (!$value$plusargs("lat_min=%d", u_mem.lat_min)) u_mem.lat_min = 1;
    if (!$value$plusargs("lat_max=%d", u_mem.lat_max)) u_mem.lat_max = 40;
    if (!$value$plusargs("interleave=%d", u_mem.interleave)) u_mem.interleave = 1'b0;
    if (!$value$plusargs("err_resp=%d", u_mem.err_resp)) u_mem.err_resp = AXI_RESP_SLVERR;

    $display("tb_dma: %0d lanes, %0d x %0d by %s, %0d lines of %0d, pair %0d, split %0d, %0d passes",
             NUM_LANES, rows, cols, by_col ? "columns" : "rows", num_lines(), line_len, pair, split,
             passes);

    cycle    = 0;
    errors   = 0;
    check_en = 1'b0;
    rd_start = 1'b0;
    wr_start = 1'b0;
    rd_flush = 1'b0;
    wr_flush = 1'b0;
    rst_n    = 1'b0;
    setup_pass();
    check_en = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int pass = 0; pass < passes; pass++) begin
      setup_pass();
      rd_before = u_mem.rd_bursts;
      wr_before = u_mem.wr_bursts;
      if (pass == 0) begin
        u_mem.rd_err_burst = (err_rd >= 0) ? rd_before + err_rd : -1;
        u_mem.wr_err_burst = (err_wr >= 0) ? wr_before + err_wr : -1;
      end else begin
        u_mem.rd_err_burst = -1;
        u_mem.wr_err_burst = -1;
      end
      start_cycle = cycle;
      pulse_start();

      if (pass == 0 && (err_rd >= 0 || err_wr >= 0)) begin
        // Error response: reported once with its code, no new bursts, then flush
        while (!err_seen) @(negedge clk);
        if (err_resp_seen != u_mem.err_resp) begin
          fail($sformatf("error reported as %0d, expected %0d", err_resp_seen, u_mem.err_resp));
        end
        if (err_from_rd != (err_rd >= 0)) begin
          fail("error reported by the wrong side");
        end
        repeat (300) @(negedge clk);
        flush_and_wait();
        $display("error pass: %0d read and %0d write bursts before the flush",
                 u_mem.rd_bursts - rd_before, u_mem.wr_bursts - wr_before);
      end else if (pass == 0 && flush_at >= 0) begin
        repeat (flush_at) @(negedge clk);
        flush_and_wait();
        $display("flushed after %0d cycles", flush_at);
      end else if (pass == 0 && reset_at >= 0) begin
        repeat (reset_at) @(negedge clk);
        check_en = 1'b0;
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        // Next pass starts in the first cycle after reset
        setup_pass();
        rst_n = 1'b1;
        start_cycle = cycle;
        pulse_start();
        wait_done(start_cycle);
        $display("reset after %0d cycles, restarted at once", reset_at);
      end else begin
        wait_done(start_cycle);
        if (u_mem.rd_bursts - rd_before != read_bursts()) begin
          fail($sformatf(
               "%0d read bursts, expected %0d", u_mem.rd_bursts - rd_before, read_bursts()));
        end
        if (u_mem.wr_bursts - wr_before != num_lines() * line_len / 128) begin
          fail($sformatf(
               "%0d write bursts, expected %0d",
               u_mem.wr_bursts - wr_before,
               num_lines() * line_len / 128
               ));
        end
      end
      repeat (5) @(negedge clk);
    end

    errors += u_mem.errors;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $error("tb_dma: %0d errors", errors);
    end
    $finish;
  end

endmodule
