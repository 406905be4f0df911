// =============================================================================
// rdg_fft_align_tb.sv : input aligner testbench with random exponent tables
// =============================================================================

module rdg_fft_align_tb #(
    parameter int NUM_LANES = 4
);

  import rdg_pkg::*;
  import rdg_fft_pkg::*;
  import rdg_fft_model_pkg::*;

  localparam int INTERLEAVE = LINES_IN_FLIGHT / NUM_LANES;

  int                         stall_in = 0;
  int                         stall_out = 0;
  int                         errors = 0;
  longint                     cycle;
  longint                     watchdog_limit = 0;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                       clk;
  logic                       rst_n = 1'b0;
  logic                       start = 1'b0;
  logic                       flush = 1'b0;
  pass_e                      pass = PASS_AXIAL;
  logic         [LINES_W-1:0] lines = '0;
  logic                       in_valid = 1'b0;
  logic                       in_ready;
  cplx16_pair_t               in_data            [NUM_LANES];
  logic         [STRIP_W-1:0] in_strip = '0;
  logic         [ LINE_W-1:0] in_line = '0;
  logic         [  POS_W-1:0] in_pos = '0;
  logic                       in_last = 1'b0;
  logic                       out_valid;
  logic                       out_ready = 1'b0;
  cplx16_pair_t               out_data           [NUM_LANES];
  logic         [STRIP_W-1:0] out_strip;
  logic         [ LINE_W-1:0] out_line;
  logic         [  POS_W-1:0] out_pos;
  logic                       out_last;
  logic                       exp_valid = 1'b0;
  logic         [ GRID_W-1:0] exp_line = '0;
  exp_t                       exp_value = '0;
  exp_t                       align_exp;
  exp_t                       pass_exp_max;

  initial begin
    clk   = 1'b0;
    cycle = 0;
  end

  always #5 clk = !clk;

  rdg_fft_align #(
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (start),
      .i_flush       (flush),
      .i_pass        (pass),
      .i_lines       (lines),
      .i_valid       (in_valid),
      .o_ready       (in_ready),
      .i_data        (in_data),
      .i_strip       (in_strip),
      .i_line        (in_line),
      .i_pos         (in_pos),
      .i_last        (in_last),
      .o_valid       (out_valid),
      .i_ready       (out_ready),
      .o_data        (out_data),
      .o_strip       (out_strip),
      .o_line        (out_line),
      .o_pos         (out_pos),
      .o_last        (out_last),
      .i_exp_valid   (exp_valid),
      .i_exp_line    (exp_line),
      .i_exp         (exp_value),
      .o_align_exp   (align_exp),
      .o_pass_exp_max(pass_exp_max)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if ((watchdog_limit > 0) && (cycle > watchdog_limit)) begin
      $display("TEST FAILED: cycle watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  always @(negedge clk) begin
    if (!rst_n && (in_ready || out_valid)) begin
      error("handshake offered while in reset");
    end
  end

  typedef struct {
    cval_t element[NUM_LANES][2];
    int    strip;
    int    line;
    int    pos;
    bit    last;
  } sent_beat_t;

  function automatic void error(string message);
    errors++;
    $error("%s", message);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1, "too many errors");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Source line of element k at a position, or -1 where it is not shifted
  // ---------------------------------------------------------------------------
  function automatic int source_line(int pass_number, int lines, int prev_lines, int strip,
                                     int position, int k);
    case (pass_number)
      2: begin
        if ((k == 0) && (position < 64)) return ((strip * 16 >= lines / 2) ? 64 : 0) + position;
      end
      3: return (k == 0) ? position : prev_lines / 2 + position;
      4: if (k == 0) return position;
      default: return -1;
    endcase
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // One pass streams `lines` lines of `size` positions while the engine side
  // writes `next_lines` random exponents, and `table_prev` holds the previous
  // pass
  // ---------------------------------------------------------------------------
  task automatic run_pass(input int pass_number, input int line_count, input int size,
                          input int prev_lines, input int table_prev[], input int next_lines,
                          output int table_next[]);
    int    beats = line_count * size / NUM_LANES;
    int    strip_beats = INTERLEAVE * size;
    int    common = 0;
    sent_beat_t sent[$];
    int    received = 0;
    int    next_max;
    int    dummy_sats = 0;
    int    budget;

    // Common exponent of this pass
    if (pass_number != 1) begin
      for (int l = 0; l < prev_lines; l++) begin
        if ((l == 0) || (table_prev[l] > common)) common = table_prev[l];
      end
    end

    table_next = new[next_lines];
    foreach (table_next[l]) table_next[l] = $urandom_range(40) - 25;
    next_max = 0;
    foreach (table_next[l]) begin
      if ((l == 0) || (table_next[l] > next_max)) next_max = table_next[l];
    end

    @(negedge clk);
    pass  = pass_e'(pass_number - 1);
    lines = LINES_W'(line_count);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    #1;
    if (int'(align_exp) != common) begin
      error($sformatf("pass %0d: common exponent %0d, expected %0d", pass_number, align_exp, common
            ));
    end
    budget = 20 * beats + 2000;
    watchdog_limit = cycle + longint'(budget);

    fork
      // Input beats
      begin
        int beat;
        int position;
        bit accepted;
        beat = 0;
        while (beat < beats) begin
          position = (beat % strip_beats) / INTERLEAVE;
          if (!in_valid) in_valid = ($urandom_range(99) >= stall_in);
          if (!accepted) begin
            for (int l = 0; l < NUM_LANES; l++) begin
              for (int k = 0; k < 2; k++) begin
                in_data[l][k].re = 16'($urandom);
                in_data[l][k].im = 16'($urandom);
              end
            end
          end
          in_strip = STRIP_W'(beat / strip_beats);
          in_line  = LINE_W'((beat % INTERLEAVE) * NUM_LANES);
          in_pos   = POS_W'(position);
          in_last  = ((beat % strip_beats) == strip_beats - 1);
          #1;
          accepted = in_valid && in_ready;

          // Full rate without stalls
          if ((stall_in == 0) && (stall_out == 0) && in_valid && !in_ready) begin
            error($sformatf(
                  "pass %0d beat %0d: input refused with the output always ready", pass_number, beat
                  ));
          end
          if (accepted) begin
            sent_beat_t record;
            for (int l = 0; l < NUM_LANES; l++) begin
              for (int k = 0; k < 2; k++) begin
                record.element[l][k].re = longint'(in_data[l][k].re);
                record.element[l][k].im = longint'(in_data[l][k].im);
              end
            end
            record.strip = int'(in_strip);
            record.line  = int'(in_line);
            record.pos   = position;
            record.last  = in_last;
            sent.push_back(record);
          end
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
        while (received < beats) begin
          out_ready = ($urandom_range(99) >= stall_out);
          #1;
          if (out_valid && out_ready) begin
            int         position;
            int         shift    [2];
            int         source;
            sent_beat_t record;
            record   = sent.pop_front();
            position = record.pos;
            for (int k = 0; k < 2; k++) begin
              shift[k] = 0;
              source = source_line(pass_number, line_count, prev_lines, record.strip, position, k);
              if (source >= prev_lines) begin
                error($sformatf(
                      "pass %0d: source line %0d past the previous pass", pass_number, source));
              end else if (source >= 0) begin
                shift[k] = common - table_prev[source];
                if (shift[k] > 16) shift[k] = 16;
              end
            end
            if ((out_pos != POS_W'(position)) || (out_strip != STRIP_W'(record.strip)) ||
                (out_line != LINE_W'(record.line)) || (out_last != record.last)) begin
              error($sformatf(
                    "beat %0d: fields %0d %0d %0d %0b, expected %0d %0d %0d %0b",
                    received,
                    out_strip,
                    out_line,
                    out_pos,
                    out_last,
                    record.strip,
                    record.line,
                    position,
                    record.last
                    ));
            end
            for (int l = 0; l < NUM_LANES; l++) begin
              for (int k = 0; k < 2; k++) begin
                longint expected_re = sat(rnd(record.element[l][k].re, shift[k]), 16, dummy_sats);
                longint expected_im = sat(rnd(record.element[l][k].im, shift[k]), 16, dummy_sats);
                if ((longint'(out_data[l][k].re) != expected_re) ||
                    (longint'(out_data[l][k].im) != expected_im)) begin
                  error($sformatf(
                        "beat %0d lane %0d element %0d pos %0d: got (%0d, %0d), expected (%0d, %0d)",
                        received,
                        l,
                        k,
                        position,
                        out_data[l][k].re,
                        out_data[l][k].im,
                        expected_re,
                        expected_im
                        ));
                end
              end
            end
            received++;
          end
          @(negedge clk);
        end
        out_ready = 1'b0;
      end

      // Exponent writes of this pass, in strip order with random gaps
      begin
        int line;
        line = 0;
        while (line < next_lines) begin
          exp_valid = ($urandom_range(3) == 0);
          exp_line  = GRID_W'(line);
          exp_value = exp_t'(table_next[line]);
          @(negedge clk);
          if (exp_valid) line++;
        end
        exp_valid = 1'b0;
      end
    join

    watchdog_limit = 0;
    if (dummy_sats != 0) error("aligned value left the 16-bit range");
    if (int'(pass_exp_max) != next_max) begin
      error($sformatf(
            "pass %0d: largest exponent %0d, expected %0d", pass_number, pass_exp_max, next_max));
    end
    $display("pass %0d: %0d beats, common exponent %0d, largest written %0d", pass_number, beats,
             common, next_max);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int table_1[];
    int table_2[];
    int table_3[];
    int table_4[];
    int n;
    int abort_kind;
    int band;

    void'($value$plusargs("stall_in=%d", stall_in));
    void'($value$plusargs("stall_out=%d", stall_out));
    n = 6;
    abort_kind = 0;
    void'($value$plusargs("log2n=%d", n));
    void'($value$plusargs("abort=%d", abort_kind));
    band = 2 << n;
    void'($value$plusargs("band_bins=%d", band));

    for (int l = 0; l < NUM_LANES; l++) in_data[l] = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // A pass is cut by a reset (abort=1) or a flush (abort=2) in mid-traffic,
    // and the next pass starts in the first cycle after the abort ends
    if (abort_kind != 0) begin
      fork
        run_pass(1, 128, 1 << n, 0, table_4, 128, table_1);
      join_none
      repeat (200 + $urandom_range(300)) @(negedge clk);
      disable fork;
      in_valid  = 1'b0;
      out_ready = 1'b0;
      exp_valid = 1'b0;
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
      if (out_valid) error("aligner output not cleared by the abort");
      if ((abort_kind == 1) && ((align_exp != '0) || (pass_exp_max != '0))) begin
        error("aligner exponents not cleared by the reset");
      end
      $display("pass 1 cut by a %s", (abort_kind == 1) ? "reset" : "flush");
    end

    // The four passes of a job: 128 lines of the two half-grids of N, B rows
    // of 128 with aperture padding, 128 columns of B / 2 pairs, N rows of 128
    run_pass(1, 128, 1 << n, 0, table_4, 128, table_1);
    run_pass(2, band, 128, 128, table_1, band, table_2);
    run_pass(3, 128, band / 2, band, table_2, 128, table_3);
    run_pass(4, 1 << n, 128, 128, table_3, 0, table_4);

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
