// =============================================================================
// rdg_fft_obuf.sv : output buffers, reordering, normalization, line exponents
// =============================================================================

module rdg_fft_obuf
  import rdg_pkg::*;
  import rdg_fft_pkg::*;
#(
    parameter  int NUM_LANES  = 4,
    parameter  int MAX_LOG2   = 10,
    localparam int INTERLEAVE = LINES_IN_FLIGHT / NUM_LANES,
    localparam int LOG2_I     = $clog2(INTERLEAVE),
    localparam int INDEX_W    = MAX_LOG2 + LOG2_I
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic                      i_flush,
    input  pass_e                     i_pass,
    input  logic    [   LOG2_N_W-1:0] i_log2_n,
    input  logic    [    SCHED_W-1:0] i_sched,
    input  logic    [    LINES_W-1:0] i_lines,
    input  logic    [     GRID_W-1:0] i_band_lo,
    input  logic    [    LINES_W-1:0] i_band_bins,
    input  exp_t                      i_align_exp,
    input  exp_t                      i_out_exp,
    input  logic                      i_wr_en,
    input  cplx18_t                   i_wr_data        [NUM_LANES],
    output logic                      o_wr_ok,
    output logic                      o_wr_ok_nxt,
    output logic                      o_idle,
    output logic                      o_valid,
    input  logic                      i_ready,
    output cplx16_t                   o_data           [NUM_LANES],
    output logic    [    STRIP_W-1:0] o_strip,
    output logic    [     LINE_W-1:0] o_line,
    output logic    [      POS_W-1:0] o_pos,
    output logic                      o_last,
    output logic                      o_exp_valid,
    output logic    [     GRID_W-1:0] o_exp_line,
    output exp_t                      o_exp,
    output logic    [SAT_COUNT_W-1:0] o_sat_count,
    output logic    [ALIGN_SAT_W-1:0] o_align_sat_count
);

  localparam int GROUP = 4 / NUM_LANES;
  localparam int LOG2_G = $clog2(GROUP);
  localparam int DEPTH = INTERLEAVE << MAX_LOG2;
  localparam int FRAME_W = STRIP_W + 1;
  localparam int EXP_CALC_W = EXP_W + 3;
  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int ELEMENT_W = 2 * SAMPLE_W;
  localparam int FIFO_W = NUM_LANES * ELEMENT_W + STRIP_W + LINE_W + POS_W + 1;
  localparam int WRITES_W = $clog2(LINES_IN_FLIGHT);

  typedef logic signed [EXP_CALC_W-1:0] exp_calc_t;
  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [FRAME_W-1:0] frame_t;

  typedef struct packed {
    logic [STRIP_W-1:0] strip;
    logic [LINE_W-1:0]  line;
    logic [POS_W-1:0]   pos;
    logic               last;
  } beat_info_t;

  // ---------------------------------------------------------------------------
  // Pass configuration
  // ---------------------------------------------------------------------------
  logic                     pass4_r;
  logic                     offset_r;
  logic      [LOG2_N_W-1:0] log2_n_r;
  frame_t                   strips_r;
  index_t                   frame_last_r;
  index_t                   rd_first_r;
  index_t                   rd_last_r;
  logic      [   POS_W-1:0] band_first_r;
  logic      [   POS_W-1:0] band_last_r;
  logic      [   POS_W-1:0] band_span_r;
  index_t                   index_span_r;
  logic                     setup_r;
  shift_t                   fill_top_r;
  exp_calc_t                line_base_r;
  shift_t                   pass4_shift_r;
  exp_calc_t                start_base;
  exp_calc_t                setup_delta;
  shift_t                   setup_pass4_shift;
  logic      [ SCHED_W-1:0] start_sched;
  logic      [   POS_W-1:0] start_band_first;
  logic      [     POS_W:0] start_band_half;

  assign start_sched = i_sched & SCHED_W'((1 << i_log2_n) - 1);

  // Band window of pass 1 in output positions q, where q holds bin
  // (q + N/2) mod N. The other passes read every position. The window's first
  // position and length are registered at the start, and its ends one cycle
  // later, long before the first frame is read.
  always_comb begin
    if (i_pass == PASS_AXIAL) begin
      start_band_first = POS_W'(i_band_lo >> 1) + POS_W'(1 << (i_log2_n - 1));
      start_band_half  = (POS_W + 1)'(i_band_bins >> 1);
    end else begin
      start_band_first = '0;
      start_band_half  = (POS_W + 1)'(1 << i_log2_n);
    end
  end

  always_comb begin
    start_base = exp_calc_t'(i_align_exp);
    for (int s = 0; s < SCHED_W; s++) begin
      start_base += exp_calc_t'(start_sched[s]);
    end
  end

  // Pass 4 left shift, -(OUT_EXP - A - S), clamped where the result no longer
  // changes. It is formed in the cycle after the start from the registered
  // A + S.
  always_comb begin
    setup_delta = line_base_r - exp_calc_t'(i_out_exp);
    if (setup_delta > exp_calc_t'(DATA_W - 1)) begin
      setup_pass4_shift = shift_t'(DATA_W - 1);
    end else if (setup_delta < -exp_calc_t'(DATA_W)) begin
      setup_pass4_shift = -shift_t'(DATA_W);
    end else begin
      setup_pass4_shift = shift_t'(setup_delta);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass4_r      <= 1'b0;
      offset_r     <= 1'b0;
      log2_n_r     <= LOG2_N_W'(MAX_LOG2);
      strips_r     <= '0;
      frame_last_r <= '0;
      band_first_r <= '0;
      band_span_r  <= '0;
      index_span_r <= '0;
      fill_top_r   <= '0;
      line_base_r  <= '0;
    end else if (i_flush) begin
      strips_r <= '0;
    end else if (i_start) begin
      pass4_r      <= (i_pass == PASS_INV_LAT);
      offset_r     <= (i_pass == PASS_AXIAL);
      log2_n_r     <= i_log2_n;
      strips_r     <= frame_t'(i_lines >> LINE_W);
      frame_last_r <= index_t'((INTERLEAVE << i_log2_n) - 1);
      band_first_r <= start_band_first;
      band_span_r  <= POS_W'(start_band_half - 1'b1);
      index_span_r <= index_t'(((INDEX_W + 1)'(start_band_half) << LOG2_I) - 1'b1);
      fill_top_r   <= (i_pass == PASS_AXIAL) ? shift_t'(SAMPLE_W - 2) : shift_t'(SAMPLE_W - 1);
      line_base_r  <= start_base;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r <= 1'b0;
    end else begin
      setup_r <= i_start && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_first_r    <= '0;
      rd_last_r     <= '0;
      band_last_r   <= '0;
      pass4_shift_r <= '0;
    end else if (setup_r) begin
      pass4_shift_r <= setup_pass4_shift;
      rd_first_r <= index_t'(band_first_r) << LOG2_I;
      rd_last_r <= (index_t'(band_first_r) << LOG2_I) + index_span_r;
      band_last_r <= band_first_r + band_span_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  index_t               wr_index_r;
  frame_t               wr_frame_r;
  logic                 complete_r;
  logic                 wr_reverse_r;
  logic   [  POS_W-1:0] wr_xor_r;
  logic   [  POS_W-1:0] wr_position;
  logic   [  POS_W-1:0] wr_mapped;
  logic   [  POS_W-1:0] next_position;
  logic   [  POS_W-1:0] next_output_position;
  logic                 next_in_band_r;
  logic                 wr_in_band_r;
  logic                 start_in_band;
  logic   [  LINES_W:0] start_band_top;
  logic   [INDEX_W-1:0] wr_addr;
  logic                 wr_frame_end;
  index_t               rd_index_r;
  index_t               rd_index_nxt;
  index_t               wr_index_nxt;
  frame_t               rd_frame_nxt;
  frame_t               wr_frame_nxt;
  logic                 complete_nxt;
  index_t               wr_index_run;
  frame_t               wr_frame_run;
  logic                 complete_run;
  index_t               rd_index_run;
  frame_t               rd_frame_run;
  logic                 wr_ok_nxt;
  logic                 wr_ok_r;
  frame_t               rd_frame_r;
  shift_t               norm_shift           [NUM_LANES][INTERLEAVE];
  exp_t                 line_exp             [NUM_LANES][INTERLEAVE];

  assign wr_position = POS_W'(wr_index_r >> LOG2_I);
  assign wr_mapped = (wr_reverse_r ? reverse_bits(wr_position, log2_n_r) : wr_position) ^ wr_xor_r;
  assign wr_frame_end = (wr_index_r == frame_last_r);

  // Whether the bin being written is read out, for the width of the line. The
  // flag of the next position is formed a position ahead, at least three
  // writes, so the bit reversal and compares end in a register of their own.
  assign next_position = (wr_position + 1'b1) & POS_W'((1 << log2_n_r) - 1);
  assign next_output_position = reverse_bits(
      next_position, log2_n_r
  ) ^ (offset_r ? POS_W'(1 << (log2_n_r - 1)) : '0);
  // Position 0 holds bin 0, which is in the window when BAND_LO <= 0 < BAND_LO + B
  assign start_band_top = (LINES_W + 1)'($signed(i_band_lo)) + (LINES_W + 1)'(i_band_bins);
  assign start_in_band = (i_pass != PASS_AXIAL) || (($signed(
      i_band_lo
  ) <= 0) && ($signed(
      start_band_top
  ) > 0));

  always_ff @(posedge i_clk) begin
    next_in_band_r <= (next_output_position >= band_first_r) &&
        (next_output_position <= band_last_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_in_band_r <= 1'b1;
    end else if (i_start) begin
      wr_in_band_r <= start_in_band;
    end else if (i_wr_en && (wr_index_r[LOG2_I-1:0] == LOG2_I'(INTERLEAVE - 1))) begin
      wr_in_band_r <= next_in_band_r;
    end
  end

  always_comb begin
    if (pass4_r) begin
      wr_addr = wr_index_r | (index_t'(wr_frame_r[0]) << (INDEX_W - 1));
    end else begin
      wr_addr = index_t'({wr_mapped, wr_index_r[LOG2_I-1:0]});
    end
  end

  // The run values leave out the start and the flush, which the buffer-full
  // decision applies last, so the flush input is one gate from the step
  always_comb begin
    wr_index_run = wr_index_r;
    complete_run = 1'b0;
    if (i_wr_en) begin
      wr_index_run = wr_frame_end ? '0 : wr_index_r + 1;
      complete_run = wr_frame_end;
    end
  end

  assign wr_frame_run = complete_r ? wr_frame_r + 1 : wr_frame_r;
  assign wr_index_nxt = (i_start || i_flush) ? '0 : wr_index_run;
  assign wr_frame_nxt = (i_start || i_flush) ? '0 : wr_frame_run;
  assign complete_nxt = complete_run && !(i_start || i_flush);

  // A single buffer writes behind the read of the previous frame, and in pass
  // 4 two frames occupy the two halves. The decision is registered because it
  // gates the step of every lane.
  always_comb begin
    if (i_start || i_flush) begin
      wr_ok_nxt = 1'b1;
    end else if (complete_run) begin
      wr_ok_nxt = 1'b0;
    end else if (pass4_r) begin
      wr_ok_nxt = (wr_frame_run - rd_frame_run) < frame_t'(2);
    end else begin
      wr_ok_nxt = (wr_frame_run == rd_frame_run) ||
          ((wr_frame_run == rd_frame_run + 1) && (wr_index_run < rd_index_run));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ok_r <= 1'b1;
    end else begin
      wr_ok_r <= wr_ok_nxt;
    end
  end

  assign o_wr_ok     = wr_ok_r;
  assign o_wr_ok_nxt = wr_ok_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_index_r   <= '0;
      wr_frame_r   <= '0;
      complete_r   <= 1'b0;
      wr_reverse_r <= 1'b0;
      wr_xor_r     <= '0;
    end else begin
      wr_index_r <= wr_index_nxt;
      wr_frame_r <= wr_frame_nxt;
      complete_r <= complete_nxt;
      if (i_start || i_flush) begin
        wr_reverse_r <= 1'b0;
        wr_xor_r     <= '0;
      end else if (complete_r) begin
        wr_reverse_r <= !wr_reverse_r;
        wr_xor_r     <= wr_xor_r ^ map_step(wr_reverse_r, offset_r, log2_n_r);
      end
    end
  end

  // Address map g becomes g(rev(j) xor o) after every frame
  function automatic logic [POS_W-1:0] map_step(logic reverse, logic offset,
                                                logic [LOG2_N_W-1:0] size_log2);
    if (!offset) begin
      return '0;
    end else if (reverse) begin
      return POS_W'(1) << (size_log2 - 1);
    end else begin
      return POS_W'(1);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Line widths, shifts and exponents
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_width
    for (genvar s = 0; s < INTERLEAVE; s++) begin : g_slot
      logic      [ MAG_W-1:0] width_slot_r;
      shift_t                 shift_slot_r;
      exp_t                   exp_slot_r;
      logic      [BITS_W-1:0] width_bits;
      shift_t                 shift;
      exp_calc_t              exponent;

      assign width_bits = bit_length(width_slot_r);
      assign shift      = fill_top_r - shift_t'(width_bits);
      assign exponent   = line_base_r - exp_calc_t'(shift);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          width_slot_r <= '0;
        end else if (i_start || complete_r) begin
          width_slot_r <= '0;
        end else if (i_wr_en && wr_in_band_r && (wr_index_r[LOG2_I-1:0] == LOG2_I'(s))) begin
          width_slot_r <= width_slot_r | magnitude(i_wr_data[l].re) | magnitude(i_wr_data[l].im);
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          shift_slot_r <= '0;
          exp_slot_r   <= '0;
        end else if (complete_r) begin
          shift_slot_r <= shift;
          if (exponent > exp_calc_t'(127)) begin
            exp_slot_r <= 8'sd127;
          end else if (exponent < -exp_calc_t'(128)) begin
            exp_slot_r <= -8'sd128;
          end else begin
            exp_slot_r <= exp_t'(exponent);
          end
        end
      end

      assign norm_shift[l][s] = shift_slot_r;
      assign line_exp[l][s]   = exp_slot_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Exponent writes
  // ---------------------------------------------------------------------------
  logic                         exp_busy_r;
  logic [         WRITES_W-1:0] exp_index_r;
  logic [          STRIP_W-1:0] exp_strip_r;
  logic [           LOG2_I-1:0] exp_slot;
  logic [$clog2(NUM_LANES)-1:0] exp_lane;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_busy_r  <= 1'b0;
      exp_index_r <= '0;
      exp_strip_r <= '0;
    end else if (i_start || i_flush) begin
      exp_busy_r  <= 1'b0;
      exp_index_r <= '0;
    end else if (complete_r && !pass4_r) begin
      exp_busy_r  <= 1'b1;
      exp_index_r <= '0;
      exp_strip_r <= STRIP_W'(wr_frame_r);
    end else if (exp_busy_r) begin
      exp_index_r <= exp_index_r + 1;
      exp_busy_r  <= (exp_index_r != WRITES_W'(LINES_IN_FLIGHT - 1));
    end
  end

  assign exp_lane    = exp_index_r[$clog2(NUM_LANES)-1:0];
  assign exp_slot    = exp_index_r[WRITES_W-1-:LOG2_I];
  assign o_exp_valid = exp_busy_r;
  assign o_exp_line  = {exp_strip_r, exp_index_r};
  assign o_exp       = line_exp[exp_lane][exp_slot];

  // ---------------------------------------------------------------------------
  // Buffers
  // ---------------------------------------------------------------------------
  logic    [INDEX_W-1:0] rd_addr;
  logic                  rd_issue;
  logic                  ram_busy;
  cplx18_t               rd_data  [NUM_LANES];

  rdg_fft_obuf_ram #(
      .NUM_LANES(NUM_LANES),
      .DEPTH    (DEPTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_flush  (i_flush),
      .i_pass4  (pass4_r),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(i_wr_data),
      .i_rd_en  (rd_issue),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .o_busy   (ram_busy)
  );

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  logic                          rd_reverse_r;
  logic       [       POS_W-1:0] rd_xor_r;
  logic       [       POS_W-1:0] rd_position;
  logic       [       POS_W-1:0] rd_mapped;
  logic       [      LOG2_I-1:0] rd_slot;
  logic                          rd_frame_end;
  logic                          stage1_valid_r;
  logic                          stage2_valid_r;
  logic                          stage3_valid_r;
  logic                          stage4_valid_r;
  logic                          stage1_pass4_r;
  logic                          stage2_pass4_r;
  logic                          stage3_pass4_r;
  beat_info_t                    stage1_info_r;
  beat_info_t                    stage2_info_r;
  beat_info_t                    stage3_info_r;
  beat_info_t                    stage4_info_r;
  beat_info_t                    rd_info;
  shift_t                        stage1_shift_r [NUM_LANES];
  shift_t                        stage2_shift_r [NUM_LANES];
  cplx18_t                       stage2_data_r  [NUM_LANES];
  shifted_t                      stage3_re_r    [NUM_LANES];
  shifted_t                      stage3_im_r    [NUM_LANES];
  cplx16_t                       stage4_data_r  [NUM_LANES];
  logic       [FIFO_COUNT_W-1:0] fifo_count;
  logic                          fifo_empty;
  logic                          fifo_full;
  logic       [      FIFO_W-1:0] fifo_wdata;
  logic       [      FIFO_W-1:0] fifo_rdata;
  logic                          credit;
  beat_info_t                    out_info;

  // Read order: position major in passes 1 to 3, row major in pass 4
  always_comb begin
    if (pass4_r) begin
      rd_position = POS_W'(rd_index_r >> LOG2_G) & POS_W'((1 << log2_n_r) - 1);
      rd_slot = LOG2_I'(((rd_index_r >> (LOG2_G + int'(log2_n_r))) << LOG2_G) |
                        (rd_index_r & index_t'(GROUP - 1)));
      rd_mapped = reverse_bits(rd_position, log2_n_r);
      rd_addr = index_t'({rd_mapped, rd_slot}) | (index_t'(rd_frame_r[0]) << (INDEX_W - 1));
    end else begin
      rd_position = POS_W'(rd_index_r >> LOG2_I);
      rd_slot = rd_index_r[LOG2_I-1:0];
      rd_mapped = (rd_reverse_r ? reverse_bits(rd_position, log2_n_r) : rd_position) ^ rd_xor_r;
      rd_addr = index_t'({rd_mapped, rd_slot});
    end
  end

  assign rd_frame_end = (rd_index_r == rd_last_r);
  assign credit = (32'(fifo_count) + 32'(stage1_valid_r) + 32'(stage2_valid_r) +
                   32'(stage3_valid_r) + 32'(stage4_valid_r)) < FIFO_DEPTH;
  assign rd_issue = i_rst_n && (rd_frame_r < wr_frame_r) && credit;

  assign rd_info.strip = STRIP_W'(rd_frame_r);
  assign rd_info.line = LINE_W'(rd_slot * NUM_LANES);
  assign rd_info.pos = pass4_r ? rd_position : rd_position - band_first_r;
  assign rd_info.last = rd_frame_end;

  // The read starts at the band window, set up the cycle after the start,
  // while every frame is still to be written
  always_comb begin
    rd_index_run = rd_index_r;
    rd_frame_run = rd_frame_r;
    if (rd_issue) begin
      rd_index_run = rd_frame_end ? rd_first_r : rd_index_r + 1;
      rd_frame_run = rd_frame_end ? rd_frame_r + 1 : rd_frame_r;
    end
  end

  always_comb begin
    if (i_start || i_flush) begin
      rd_index_nxt = '0;
      rd_frame_nxt = '0;
    end else if (setup_r) begin
      rd_index_nxt = index_t'(band_first_r) << LOG2_I;
      rd_frame_nxt = '0;
    end else begin
      rd_index_nxt = rd_index_run;
      rd_frame_nxt = rd_frame_run;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_index_r   <= '0;
      rd_frame_r   <= '0;
      rd_reverse_r <= 1'b1;
      rd_xor_r     <= '0;
    end else begin
      rd_index_r <= rd_index_nxt;
      rd_frame_r <= rd_frame_nxt;
      if (i_start || i_flush) begin
        rd_reverse_r <= 1'b1;
        rd_xor_r     <= (i_pass == PASS_AXIAL) ? POS_W'(1) : '0;
      end else if (rd_issue && rd_frame_end) begin
        rd_reverse_r <= !rd_reverse_r;
        rd_xor_r     <= rd_xor_r ^ map_step(rd_reverse_r, offset_r, log2_n_r);
      end
    end
  end

  // Stage 1: buffer read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
      stage3_valid_r <= 1'b0;
      stage4_valid_r <= 1'b0;
    end else if (i_flush) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
      stage3_valid_r <= 1'b0;
      stage4_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= rd_issue;
      stage2_valid_r <= stage1_valid_r;
      stage3_valid_r <= stage2_valid_r;
      stage4_valid_r <= stage3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_issue) begin
      stage1_info_r  <= rd_info;
      stage1_pass4_r <= pass4_r;
      for (int l = 0; l < NUM_LANES; l++) begin
        stage1_shift_r[l] <= pass4_r ? pass4_shift_r : norm_shift[l][rd_slot];
      end
    end
  end

  // Stage 2: read data register, which keeps the macro output away from the
  // shifters
  always_ff @(posedge i_clk) begin
    if (stage1_valid_r) begin
      stage2_info_r  <= stage1_info_r;
      stage2_pass4_r <= stage1_pass4_r;
      stage2_shift_r <= stage1_shift_r;
      stage2_data_r  <= rd_data;
    end
  end

  // Stage 3: scaling shift
  // These registers load every cycle, because stage 4 and the saturation
  // counts take them only with stage3_valid_r. An enable would hang some 300
  // loads on stage2_valid_r, which also starts the read credit path.
  always_ff @(posedge i_clk) begin
    stage3_info_r  <= stage2_info_r;
    stage3_pass4_r <= stage2_pass4_r;
    for (int l = 0; l < NUM_LANES; l++) begin
      stage3_re_r[l] <= scale_shift(stage2_data_r[l].re, stage2_shift_r[l]);
      stage3_im_r[l] <= scale_shift(stage2_data_r[l].im, stage2_shift_r[l]);
    end
  end

  // Stage 4: rounding and saturation
  logic    [SAT_COUNT_W-1:0] fft_sat_r;
  logic    [ALIGN_SAT_W-1:0] align_sat_r;
  logic    [ALIGN_SAT_W-1:0] scale_sat;
  logic                      scale_re_sat[NUM_LANES];
  logic                      scale_im_sat[NUM_LANES];
  cplx16_t                   scaled      [NUM_LANES];

  always_comb begin
    scale_sat = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      {scale_re_sat[l], scaled[l].re} = scale_round(stage3_re_r[l]);
      {scale_im_sat[l], scaled[l].im} = scale_round(stage3_im_r[l]);
      scale_sat += ALIGN_SAT_W'(scale_re_sat[l]) + ALIGN_SAT_W'(scale_im_sat[l]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage3_valid_r) begin
      stage4_info_r <= stage3_info_r;
      stage4_data_r <= scaled;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fft_sat_r   <= '0;
      align_sat_r <= '0;
    end else begin
      fft_sat_r   <= (stage3_valid_r && !stage3_pass4_r) ? SAT_COUNT_W'(scale_sat) : '0;
      align_sat_r <= (stage3_valid_r && stage3_pass4_r) ? scale_sat : '0;
    end
  end

  assign o_sat_count       = fft_sat_r;
  assign o_align_sat_count = align_sat_r;

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  always_comb begin
    fifo_wdata = FIFO_W'({stage4_info_r});
    for (int l = 0; l < NUM_LANES; l++) begin
      fifo_wdata[$bits(beat_info_t)+l*ELEMENT_W+:ELEMENT_W] = stage4_data_r[l];
    end
  end

  rdg_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_push (stage4_valid_r),
      .i_wdata(fifo_wdata),
      .o_full (fifo_full),
      .i_pop  (o_valid && i_ready),
      .o_rdata(fifo_rdata),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  assign o_valid = i_rst_n && !fifo_empty;
  assign out_info = fifo_rdata[$bits(beat_info_t)-1:0];
  assign o_strip  = out_info.strip;
  assign o_line   = out_info.line;
  assign o_pos    = out_info.pos;
  assign o_last   = out_info.last;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_out
    assign o_data[l] = fifo_rdata[$bits(beat_info_t)+l*ELEMENT_W+:ELEMENT_W];
  end

  assign o_idle = !ram_busy && (rd_frame_r == strips_r) && (wr_frame_r == strips_r) && !stage1_valid_r &&
      !stage2_valid_r && !stage3_valid_r && !stage4_valid_r && fifo_empty && !exp_busy_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The reset can come from a register, which rises at the edge where it
  // first resets this unit, so every check also waits for the sampled reset
  a_fifo_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      stage4_valid_r |-> !fifo_full)
  else $error("%m: output FIFO overflow");

  a_write_into_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_wr_en |-> o_wr_ok)
  else $error("%m: write into a full output buffer");

  a_write_past_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_wr_en |-> (wr_frame_r < strips_r))
  else $error("%m: write past the last strip of the pass");

  a_exp_writer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      complete_r && !pass4_r |-> !exp_busy_r)
  else $error("%m: line exponents of the previous strip still being written");

  a_band_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_start && (i_pass == PASS_AXIAL) |->
      (i_band_bins != '0) && (i_band_bins[4:0] == '0) && (i_band_lo[4:0] == '0) &&
      (int'(start_band_first) + int'(start_band_half) <= (1 << i_log2_n)))
  else
    $error(
        "%m: band window %0d bins from %0d outside the pass-1 spectrum",
        i_band_bins,
        $signed(
            i_band_lo
        )
    );

  a_pass4_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_start && (i_pass == PASS_INV_LAT) |-> (int'(i_log2_n) < MAX_LOG2))
  else $error("%m: pass 4 needs two frames in the buffer");

  // A flush empties the FIFO, so the beat held in its cycle is dropped
  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n) || i_flush)
      o_valid && !i_ready && !i_flush |=> o_valid && $stable(
      fifo_rdata
  ))
  else $error("%m: output beat changed while stalled");

endmodule
