// =============================================================================
// rdg_fft_ctrl.sv : FFT step control, stage sequencing and twiddles
// =============================================================================

module rdg_fft_ctrl
  import rdg_pkg::*;
  import rdg_fft_pkg::*;
#(
    parameter  int NUM_LANES  = 4,
    parameter  int MAX_LOG2   = 10,
    localparam int INTERLEAVE = LINES_IN_FLIGHT / NUM_LANES,
    localparam int LOG2_I     = $clog2(INTERLEAVE),
    localparam int NUM_TW     = num_twiddles(MAX_LOG2),
    localparam int ADDR_W     = $clog2(stage_delay(MAX_LOG2, INTERLEAVE, 0)),
    localparam int ENTRY_W    = 3
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  logic                       i_flush,
    input  logic        [LOG2_N_W-1:0] i_log2_n,
    input  logic                       i_inverse,
    input  logic        [ SCHED_W-1:0] i_sched,
    input  logic        [ LINES_W-1:0] i_lines,
    input  logic                       i_push,
    input  logic                       i_valid,
    input  logic                       i_valid_nxt,
    input  logic        [ STRIP_W-1:0] i_strip,
    input  logic        [  LINE_W-1:0] i_line,
    input  logic        [   POS_W-1:0] i_pos,
    input  logic                       i_last,
    input  logic                       i_obuf_wr_ok,
    input  logic                       i_obuf_wr_ok_nxt,
    input  logic                       i_obuf_idle,
    output logic                       o_accept,
    output logic                       o_pop,
    output logic                       o_step,
    output logic        [MAX_LOG2-1:0] o_entry_sel_nxt,
    output stage_ctrl_t                o_stage_ctrl_nxt[MAX_LOG2],
    output logic                       o_stage_load,
    output rotate_t                    o_rotate_ahead  [MAX_LOG2],
    output logic        [  ADDR_W-1:0] o_stage_addr    [MAX_LOG2],
    output twiddle_t                   o_twiddle       [  NUM_TW],
    output logic                       o_tw_count      [  NUM_TW],
    output logic                       o_wr_en,
    output logic                       o_done
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_FEED,
    ST_DRAIN,
    ST_FINISH
  } state_e;

  state_e                state_r;
  state_e                state_nxt;
  state_e                state_run;
  logic   [LOG2_N_W-1:0] log2_n_r;
  logic                  inverse_r;
  logic   [ ENTRY_W-1:0] entry_r;
  logic   [MAX_LOG2-1:0] shift_mask_r;
  step_t                 total_r;
  step_t                 last_r;
  step_t                 in_count_r;
  step_t                 push_count_r;
  logic                  push_r;
  logic                  push_open_r;
  logic                  push_final;
  step_t                 out_count_r;
  logic                  out_real_r;
  step_t                 stage_count_r[MAX_LOG2];
  logic   [  ADDR_W-1:0] stage_addr_r [MAX_LOG2];
  logic                  step;
  logic                  feed_ready;
  logic                  out_real_nxt;
  logic                  out_real_run;
  logic                  step_nxt;
  logic                  step_r;
  logic                  done_r;

  // ---------------------------------------------------------------------------
  // Offsets for the entry stage
  // ---------------------------------------------------------------------------
  function automatic int entry_base(logic [ENTRY_W-1:0] entry);
    int base;
    base = 0;
    for (int u = 0; u <= MAX_LOG2 - LOG2_N_MIN; u++) begin
      if (int'(entry) == u) begin
        base = stage_base(MAX_LOG2, INTERLEAVE, u);
      end
    end
    return base;
  endfunction

  // Beat index at the input of stage t when the first beat enters
  function automatic step_t stage_start(logic [ENTRY_W-1:0] entry, int t);
    return step_t'(entry_base(entry) - stage_base(MAX_LOG2, INTERLEAVE, t) - 1);
  endfunction

  function automatic logic in_pass(step_t count, step_t total);
    return (count >= 0) && (count < total);
  endfunction

  // Same as in_pass(count + 1, last + 1), without the increment ahead of the
  // compare
  function automatic logic next_in_pass(step_t count, step_t last);
    return ((count >= 0) || (count == -1)) && (count < last);
  endfunction

  // Rotation of stage t for a step count, by -j forward and +j inverse
  function automatic rotate_t stage_rotate(int t, step_t count, logic [LOG2_N_W-1:0] log2_n,
                                           logic inverse);
    int   r;
    int   phase_bit;
    logic rotate;
    r         = MAX_LOG2 - t;
    phase_bit = r - 1 + LOG2_I;
    rotate    = 1'b0;
    if ((r % 2 == 1) && (r < MAX_LOG2)) begin
      rotate = count[phase_bit] && count[phase_bit+1] && (r < int'(log2_n));
    end
    return '{neg: rotate && !inverse, pos: rotate && inverse};
  endfunction

  // Fill and rotation controls of stage t for a step count. The caller sets
  // the shift and count fields.
  function automatic stage_ctrl_t stage_ctrl(int t, step_t count, logic [LOG2_N_W-1:0] log2_n,
                                             logic inverse);
    stage_ctrl_t ctrl;
    rotate_t     rotate;
    rotate          = stage_rotate(t, count, log2_n, inverse);
    ctrl            = '0;
    ctrl.fill       = !count[MAX_LOG2-t-1+LOG2_I];
    ctrl.rotate_neg = rotate.neg;
    ctrl.rotate_pos = rotate.pos;
    return ctrl;
  endfunction

  // ---------------------------------------------------------------------------
  // Pass configuration
  // ---------------------------------------------------------------------------
  logic  [ ENTRY_W-1:0] start_entry;
  step_t                start_total;
  logic  [MAX_LOG2-1:0] start_mask;

  assign start_entry = ENTRY_W'(MAX_LOG2 - int'(i_log2_n));
  assign start_total = step_t'((STEP_W'(i_lines) << i_log2_n) >> $clog2(NUM_LANES));

  // Bit t of the mask is schedule bit t - entry
  assign start_mask  = MAX_LOG2'({{MAX_LOG2{1'b0}}, i_sched} << start_entry);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log2_n_r     <= LOG2_N_W'(MAX_LOG2);
      inverse_r    <= 1'b0;
      entry_r      <= '0;
      shift_mask_r <= '0;
      total_r      <= '0;
      last_r       <= -1;
    end else if (i_start) begin
      log2_n_r     <= i_log2_n;
      inverse_r    <= i_inverse;
      entry_r      <= start_entry;
      shift_mask_r <= start_mask;
      total_r      <= start_total;
      last_r       <= start_total - 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pass state
  // ---------------------------------------------------------------------------
  // The step is registered because it enables every register of every lane.
  // It is decided from the next state of the input FIFO, the pass counters
  // and the output buffer.
  assign feed_ready = !out_real_run || i_obuf_wr_ok_nxt;

  // The flush is applied to the step decision last, so the run values leave
  // it out
  always_comb begin
    if (i_start) begin
      out_real_run = 1'b0;
    end else if (step) begin
      out_real_run = next_in_pass(out_count_r, last_r);
    end else begin
      out_real_run = out_real_r;
    end
  end

  assign out_real_nxt = out_real_run && !i_flush;

  always_comb begin
    unique case (state_run)
      ST_FEED:  step_nxt = i_valid_nxt && feed_ready && !i_flush;
      ST_DRAIN: step_nxt = feed_ready && !i_flush;
      default:  step_nxt = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= 1'b0;
    end else begin
      step_r <= step_nxt;
    end
  end

  // The engine resets this module one cycle after its own reset, so the step
  // is held low in reset to keep the RAM enables known and quiet
  assign step = step_r && i_rst_n;

  always_comb begin
    state_run = state_r;
    unique case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          state_run = ST_FEED;
        end
      end
      ST_FEED: begin
        if (step && (in_count_r == last_r)) begin
          state_run = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (step && out_real_r && (out_count_r == last_r)) begin
          state_run = ST_FINISH;
        end
      end
      ST_FINISH: begin
        if (i_obuf_idle) begin
          state_run = ST_IDLE;
        end
      end
      default: state_run = ST_IDLE;
    endcase
  end

  assign state_nxt = i_flush ? ST_IDLE : state_run;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      done_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      done_r  <= (state_r == ST_FINISH) && (state_nxt == ST_IDLE) && !i_flush;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat counters
  // ---------------------------------------------------------------------------
  // The push counter runs one cycle behind i_push, so the input handshake
  // only reaches an enable. The open flag is exact, from the lagging count
  // and the push it has not yet counted.
  assign push_final = (push_count_r + step_t'(push_r)) == last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r       <= 1'b0;
      push_count_r <= '0;
      push_open_r  <= 1'b0;
    end else if (i_start) begin
      push_r       <= 1'b0;
      push_count_r <= '0;
      push_open_r  <= 1'b1;
    end else begin
      push_r       <= i_push;
      push_count_r <= push_count_r + step_t'(push_r);
      if (i_push && push_final) begin
        push_open_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_count_r  <= '0;
      out_count_r <= '0;
      out_real_r  <= 1'b0;
    end else if (i_start) begin
      in_count_r <= '0;
      out_count_r <= step_t'(entry_base(
          start_entry
      ) - stage_base(
          MAX_LOG2, INTERLEAVE, MAX_LOG2
      ) - 1);
      out_real_r <= 1'b0;
    end else if (step) begin
      in_count_r  <= in_count_r + step_t'(state_r == ST_FEED);
      out_count_r <= out_count_r + 1;
      out_real_r  <= out_real_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage counters and controls
  // ---------------------------------------------------------------------------
  for (genvar t = 0; t < MAX_LOG2; t++) begin : g_stage
    localparam int DELAY = stage_delay(MAX_LOG2, INTERLEAVE, t);

    step_t       count_start;
    step_t       count_step;
    step_t       count_nxt;
    stage_ctrl_t ctrl_start;
    stage_ctrl_t ctrl_step;
    stage_ctrl_t ctrl_nxt;

    // Start and step values are formed apart and chosen last, so the start
    // pulse, which reaches every stage, only drives the final multiplexer
    assign count_start = stage_start(start_entry, t);
    assign count_step  = stage_count_r[t] + 1;

    always_comb begin
      ctrl_start = stage_ctrl(t, count_start, i_log2_n, i_inverse);
      ctrl_start.shift = start_mask[t];
      // Every stage from the entry on starts before the first beat reaches it
      ctrl_start.count = 1'b0;

      ctrl_step = stage_ctrl(t, count_step, log2_n_r, inverse_r);
      ctrl_step.shift = shift_mask_r[t];
      // Stages ahead of the entry stage still step on the input data, so they
      // must not count saturations
      ctrl_step.count = next_in_pass(stage_count_r[t], last_r) && (t >= int'(entry_r));
    end

    assign count_nxt = i_start ? count_start : count_step;
    assign ctrl_nxt = i_start ? ctrl_start : ctrl_step;

    // Every butterfly keeps its own copy of the control register, so the
    // rotation and fill bits drive one lane's sums each
    assign o_stage_ctrl_nxt[t] = ctrl_nxt;

    // Rotation of the step after the next, which the stage before applies to
    // the word it hands over
    rotate_t rotate_ahead_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rotate_ahead_r <= '0;
      end else if (i_start) begin
        rotate_ahead_r <= stage_rotate(t, count_start + 1, i_log2_n, i_inverse);
      end else if (step) begin
        rotate_ahead_r <= stage_rotate(t, stage_count_r[t] + 2, log2_n_r, inverse_r);
      end
    end

    assign o_rotate_ahead[t] = rotate_ahead_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stage_count_r[t] <= '0;
      end else if (i_start || step) begin
        stage_count_r[t] <= count_nxt;
      end
    end

    a_start_before_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_start && (t >= int'(start_entry)) |-> (count_start < 0))
    else $error("%m: stage %0d starts inside the pass", t);

    // Delay line address
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stage_addr_r[t] <= '0;
      end else if (step) begin
        if (stage_addr_r[t] == ADDR_W'(delay_words(DELAY) - 1)) begin
          stage_addr_r[t] <= '0;
        end else begin
          stage_addr_r[t] <= stage_addr_r[t] + 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Twiddle generators
  // ---------------------------------------------------------------------------
  for (genvar t = 0; t < MAX_LOG2; t++) begin : g_twiddle
    if (has_twiddle(MAX_LOG2, t)) begin : g_present
      localparam int R = MAX_LOG2 - t;
      localparam int TW = twiddle_index(MAX_LOG2, t);
      localparam int DELAY = stage_delay(MAX_LOG2, INTERLEAVE, t);

      step_t                     lead_r;
      step_t                     lead_nxt;
      logic     [     POS_W-1:0] position;
      logic     [         R-2:0] n3;
      logic     [           1:0] multiple;
      logic     [  TW_EXP_W-1:0] exponent;
      logic     [  TW_EXP_W-1:0] exponent_r;
      logic                      count1_r;
      logic                      count2_r;
      logic                      count3_r;
      logic     [           1:0] quadrant_r;
      logic     [TW_VALUE_W-1:0] cos_value;
      logic     [TW_VALUE_W-1:0] sin_value;
      twiddle_t                  twiddle_r;
      logic     [TW_INDEX_W-1:0] rom_index;

      // The lead counter runs TW_LEAD steps ahead of the multiplier input
      always_comb begin
        if (i_start) begin
          lead_nxt = stage_start(start_entry, t) - step_t'(DELAY + BFLY_STAGES - TW_LEAD);
        end else begin
          lead_nxt = lead_r + 1;
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          lead_r <= '0;
        end else if (i_start || step) begin
          lead_r <= lead_nxt;
        end
      end

      // Exponent on the 1,024-point circle
      assign position = POS_W'(lead_r >>> LOG2_I) & POS_W'((1 << log2_n_r) - 1);
      assign n3 = position[R-2:0];
      assign multiple = {position[R-1], (R < LOG2_N_MAX) ? position[R] : 1'b0};

      always_comb begin
        unique case (multiple)
          2'd0: exponent = '0;
          2'd1: exponent = TW_EXP_W'(n3);
          2'd2: exponent = TW_EXP_W'(n3) << 1;
          default: exponent = TW_EXP_W'(n3) + (TW_EXP_W'(n3) << 1);
        endcase
      end

      always_ff @(posedge i_clk) begin
        if (step) begin
          exponent_r <= exponent << (TW_TABLE_LOG2 - 1 - R);
          quadrant_r <= exponent_r[TW_EXP_W-1-:2];
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          count1_r <= 1'b0;
          count2_r <= 1'b0;
          count3_r <= 1'b0;
        end else if (i_start) begin
          count1_r <= 1'b0;
          count2_r <= 1'b0;
          count3_r <= 1'b0;
        end else if (step) begin
          count1_r <= in_pass(lead_r, total_r) && (t >= int'(entry_r));
          count2_r <= count1_r;
          count3_r <= count2_r;
        end
      end

      // Table
      assign rom_index = exponent_r[TW_INDEX_W-1:0];

      rdg_fft_twiddle_rom u_rom (
          .i_clk  (i_clk),
          .i_en   (step),
          .i_index(rom_index),
          .o_cos  (cos_value),
          .o_sin  (sin_value)
      );

      // Quadrant fold and conjugate
      always_ff @(posedge i_clk) begin
        if (step) begin
          unique case (quadrant_r)
            2'd0: begin
              twiddle_r.re <= TW_W'(cos_value);
              twiddle_r.im <= inverse_r ? TW_W'(sin_value) : -TW_W'(sin_value);
            end
            2'd1: begin
              twiddle_r.re <= -TW_W'(sin_value);
              twiddle_r.im <= inverse_r ? TW_W'(cos_value) : -TW_W'(cos_value);
            end
            default: begin
              twiddle_r.re <= -TW_W'(cos_value);
              twiddle_r.im <= inverse_r ? -TW_W'(sin_value) : TW_W'(sin_value);
            end
          endcase
        end
      end

      assign o_twiddle[TW]  = twiddle_r;
      assign o_tw_count[TW] = count3_r;

      a_quadrant :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
          step && count2_r |-> (quadrant_r != 2'd3))
      else $error("%m: twiddle exponent past three quadrants");
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_accept        = (state_r == ST_FEED) && push_open_r;
  assign o_pop           = step && (state_r == ST_FEED);
  assign o_step          = step;
  assign o_entry_sel_nxt = MAX_LOG2'(1) << start_entry;
  assign o_stage_load    = i_start || step;
  assign o_stage_addr    = stage_addr_r;
  assign o_wr_en         = step && out_real_r;
  assign o_done          = done_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The reset can come from a register, which rises at the edge where it
  // first resets this unit, so every check also waits for the sampled reset
  logic [POS_W-1:0] expect_pos;
  logic [LINE_W-1:0] expect_line;
  logic [STRIP_W-1:0] expect_strip;
  logic expect_last;

  assign expect_pos = POS_W'((in_count_r >>> LOG2_I) & step_t'((1 << log2_n_r) - 1));
  assign expect_line = LINE_W'(32'(in_count_r[LOG2_I-1:0]) * NUM_LANES);
  assign expect_strip = STRIP_W'(in_count_r >>> (LOG2_I + int'(log2_n_r)));
  assign expect_last = (expect_pos == POS_W'((1 << log2_n_r) - 1)) &&
      (in_count_r[LOG2_I-1:0] == LOG2_I'(INTERLEAVE - 1));

  a_input_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      (state_r == ST_FEED) && step |->
      (i_pos == expect_pos) && (i_line == expect_line) && (i_strip == expect_strip) &&
      (i_last == expect_last))
  else
    $error(
        "%m: input beat out of order (pos %0d line %0d strip %0d, expected %0d %0d %0d)",
        i_pos,
        i_line,
        i_strip,
        expect_pos,
        expect_line,
        expect_strip
    );

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_start |-> (state_r == ST_IDLE))
  else $error("%m: pass started while busy");

  a_size_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_start |-> (int'(i_log2_n) >= LOG2_N_MIN) && (int'(i_log2_n) <= MAX_LOG2))
  else $error("%m: transform size 2^%0d out of range", i_log2_n);

  a_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_start |-> (i_lines != 0) && (i_lines[LINE_W-1:0] == '0) && (int'(i_lines) <= GRID_MAX))
  else $error("%m: line count %0d is not a multiple of 16 up to %0d", i_lines, GRID_MAX);

  // Lanes in lockstep: every stage keeps its fixed offset from the one before
  for (genvar t = 1; t < MAX_LOG2; t++) begin : g_lockstep
    localparam step_t OFFSET = step_t'(stage_base(
        MAX_LOG2, INTERLEAVE, t
    ) - stage_base(
        MAX_LOG2, INTERLEAVE, t - 1
    ));

    a_stage_offset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        (state_r != ST_IDLE) |-> (stage_count_r[t-1] - stage_count_r[t] == OFFSET))
    else $error("%m: stage %0d out of step with stage %0d", t, t - 1);
  end

  a_step_has_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n)) o_pop |-> i_valid)
  else $error("%m: step without an input beat");

  a_push_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_push |-> o_accept)
  else $error("%m: input beat taken past the end of the pass");

  a_no_write_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      o_wr_en |-> i_obuf_wr_ok)
  else $error("%m: lane output written into a full output buffer");

endmodule
