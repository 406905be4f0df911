// =============================================================================
// rdg_fft_align.sv : input alignment to the common pass exponent
// =============================================================================

module rdg_fft_align
  import rdg_pkg::*;
  import rdg_fft_pkg::*;
#(
    parameter int NUM_LANES = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Pass control
    input  logic                       i_start,
    input  logic                       i_flush,
    input  pass_e                      i_pass,
    input  logic         [LINES_W-1:0] i_lines,
    // Element stream in
    input  logic                       i_valid,
    output logic                       o_ready,
    input  cplx16_pair_t               i_data        [NUM_LANES],
    input  logic         [STRIP_W-1:0] i_strip,
    input  logic         [ LINE_W-1:0] i_line,
    input  logic         [  POS_W-1:0] i_pos,
    input  logic                       i_last,
    // Element stream out
    output logic                       o_valid,
    input  logic                       i_ready,
    output cplx16_pair_t               o_data        [NUM_LANES],
    output logic         [STRIP_W-1:0] o_strip,
    output logic         [ LINE_W-1:0] o_line,
    output logic         [  POS_W-1:0] o_pos,
    output logic                       o_last,
    // Line exponents from the engine
    input  logic                       i_exp_valid,
    input  logic         [ GRID_W-1:0] i_exp_line,
    input  exp_t                       i_exp,
    output exp_t                       o_align_exp,
    output exp_t                       o_pass_exp_max
);

  localparam int BANK_DEPTH = 1 << LOG2_N_MAX;
  localparam int BANK_ADDR_W = LOG2_N_MAX;
  localparam int HALF_LAT = LAT_SIZE / 2;
  localparam int DIFF_W = EXP_W + 1;
  localparam int MAX_SHIFT = SAMPLE_W;
  localparam int AMOUNT_W = $clog2(MAX_SHIFT + 1);
  localparam int FIFO_DEPTH = 5;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int PAIR_W = $bits(cplx16_pair_t);

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] truncated;
    logic                       round_up;
  } rounding_t;

  typedef struct packed {
    logic [STRIP_W-1:0] strip;
    logic [LINE_W-1:0]  line;
    logic [POS_W-1:0]   pos;
    logic               last;
  } beat_info_t;

  localparam int FIFO_W = NUM_LANES * PAIR_W + $bits(beat_info_t);

  // ---------------------------------------------------------------------------
  // Table roles and pass exponents
  // ---------------------------------------------------------------------------
  logic               read_table_r;
  pass_e              pass_r;
  logic               shift_en_r;
  logic  [GRID_W-1:0] half_r;
  exp_t               align_exp_r;
  exp_t               max_r;
  logic               written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_table_r <= 1'b0;
      pass_r       <= PASS_AXIAL;
      shift_en_r   <= 1'b0;
      half_r       <= '0;
      align_exp_r  <= '0;
      max_r        <= '0;
      written_r    <= 1'b0;
    end else if (i_start) begin
      read_table_r <= !read_table_r;
      pass_r       <= i_pass;
      shift_en_r   <= (i_pass != PASS_AXIAL);
      half_r       <= GRID_W'(i_lines >> 1);
      align_exp_r  <= (i_pass == PASS_AXIAL) ? '0 : max_r;
      max_r        <= '0;
      written_r    <= 1'b0;
    end else if (i_exp_valid) begin
      if (!written_r || (i_exp > max_r)) begin
        max_r <= i_exp;
      end
      written_r <= 1'b1;
    end
  end

  assign o_align_exp    = align_exp_r;
  assign o_pass_exp_max = max_r;

  // ---------------------------------------------------------------------------
  // Exponent tables
  // ---------------------------------------------------------------------------
  // Line l of a pass with H = lines / 2 goes to bank l >= H at address l mod H,
  // so the two source lines of a pass-3 beat sit at one address in the two
  // banks. A bank is only written or only read during a pass, so one port
  // serves.
  logic                    accept;
  logic                    write_bank;
  bank_addr_t              write_addr;
  logic                    read_en      [2];
  bank_addr_t              read_addr    [2];
  logic       [ POS_W-1:0] lateral_addr;
  logic                    lateral_bank;
  logic       [GRID_W-1:0] strip_first;
  exp_t                    bank_rdata   [2] [2];

  assign write_bank   = (i_exp_line >= half_r);
  assign write_addr   = BANK_ADDR_W'(write_bank ? i_exp_line - half_r : i_exp_line);

  // Source banks and addresses of the beat
  assign strip_first  = GRID_W'(i_strip) << LINE_W;
  assign lateral_bank = (i_pos >= POS_W'(HALF_LAT));
  assign lateral_addr = lateral_bank ? i_pos - POS_W'(HALF_LAT) : i_pos;

  always_comb begin
    read_en   = '{1'b0, 1'b0};
    read_addr = '{'0, '0};
    unique case (pass_r)
      PASS_LATERAL: begin
        for (int b = 0; b < 2; b++) begin
          read_en[b]   = accept && ((strip_first >= half_r) == 1'(b)) && (i_pos < POS_W'(NUM_CH));
          read_addr[b] = BANK_ADDR_W'(i_pos);
        end
      end
      PASS_STOLT: begin
        for (int b = 0; b < 2; b++) begin
          read_en[b]   = accept;
          read_addr[b] = BANK_ADDR_W'(i_pos);
        end
      end
      PASS_INV_LAT: begin
        for (int b = 0; b < 2; b++) begin
          read_en[b]   = accept && (lateral_bank == 1'(b));
          read_addr[b] = BANK_ADDR_W'(lateral_addr);
        end
      end
      default: begin
        read_en   = '{1'b0, 1'b0};
        read_addr = '{'0, '0};
      end
    endcase
  end

  for (genvar t = 0; t < 2; t++) begin : g_table
    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic       write_here;
      logic       read_here;
      bank_addr_t addr;

      assign write_here = i_exp_valid && (read_table_r != 1'(t)) && (write_bank == 1'(b));
      assign read_here  = read_en[b] && (read_table_r == 1'(t));
      assign addr       = write_here ? write_addr : read_addr[b];

      rdg_ram_1p #(
          .WIDTH(EXP_W),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .i_clk  (i_clk),
          .i_en   (write_here || read_here),
          .i_we   (write_here),
          .i_addr (addr),
          .i_wdata(i_exp),
          .o_rdata(bank_rdata[t][b])
      );

      a_one_role :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_here && read_en[b] &&
          (read_table_r == 1'(t))))
      else $error("%m: exponent bank written and read in one cycle");
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------
  logic                            stage1_valid_r;
  logic                            stage2_valid_r;
  logic                            stage3_valid_r;
  logic                            stage1_table_r;
  logic                            stage1_shifted_r   [        2];
  logic                            stage1_bank_r      [        2];
  logic                            shifted            [        2];
  logic                            source_bank        [        2];
  beat_info_t                      stage1_info_r;
  beat_info_t                      stage2_info_r;
  beat_info_t                      stage3_info_r;
  cplx16_pair_t                    stage1_data_r      [NUM_LANES];
  cplx16_pair_t                    stage2_data_r      [NUM_LANES];
  diff_t                           stage2_difference_r[        2];
  logic         [    AMOUNT_W-1:0] amount             [        2];
  diff_t                           difference         [        2];
  rounding_t                       rounding           [NUM_LANES] [2][2];
  rounding_t                       stage3_rounding_r  [NUM_LANES] [2][2];
  exp_t                            source_exp         [        2];
  cplx16_pair_t                    aligned            [NUM_LANES];
  logic         [FIFO_COUNT_W-1:0] fifo_count;
  logic         [FIFO_COUNT_W-1:0] occupancy_r;
  logic         [FIFO_COUNT_W-1:0] occupancy_nxt;
  logic                            pop;
  logic                            fifo_empty;
  logic                            fifo_full;
  logic         [      FIFO_W-1:0] fifo_wdata;
  logic         [      FIFO_W-1:0] fifo_rdata;
  beat_info_t                      in_info;
  beat_info_t                      out_info;

  // Round half to even: keep one guard bit, OR the bits below it into a sticky
  // bit, and round up on a guard bit above a nonzero sticky bit or an odd result.
  // The increment is left to the next stage. It cannot carry out of SAMPLE_W
  // bits, so adding it to the truncated value alone gives the same result.
  function automatic rounding_t shift_sticky(logic signed [SAMPLE_W-1:0] value,
                                             logic [AMOUNT_W-1:0] shift);
    logic signed [SAMPLE_W:0] wide;
    logic signed [SAMPLE_W:0] halved;
    logic signed [SAMPLE_W:0] below;
    logic                     sticky;
    if (shift == '0) begin
      return '{truncated: value, round_up: 1'b0};
    end
    wide   = (SAMPLE_W + 1)'(value);
    halved = wide >>> (shift - 1);
    below  = ~('1 << (shift - 1));
    sticky = |(wide & below);
    return '{truncated: SAMPLE_W'(halved >>> 1), round_up: halved[0] && (sticky || halved[1])};
  endfunction

  assign accept  = o_ready && i_valid;
  assign in_info = '{strip: i_strip, line: i_line, pos: i_pos, last: i_last};

  // Which element is shifted, and from which bank
  always_comb begin
    shifted     = '{1'b0, 1'b0};
    source_bank = '{1'b0, 1'b1};
    unique case (pass_r)
      PASS_LATERAL: begin
        shifted[0]     = (i_pos < POS_W'(NUM_CH));
        source_bank[0] = (strip_first >= half_r);
      end
      PASS_STOLT: begin
        shifted = '{1'b1, 1'b1};
      end
      PASS_INV_LAT: begin
        shifted[0]     = 1'b1;
        source_bank[0] = lateral_bank;
      end
      default: begin
        shifted = '{1'b0, 1'b0};
      end
    endcase
  end

  // Stage 1: table read
  always_ff @(posedge i_clk) begin
    if (accept) begin
      stage1_info_r  <= in_info;
      stage1_data_r  <= i_data;
      stage1_table_r <= read_table_r;
      for (int k = 0; k < 2; k++) begin
        stage1_shifted_r[k] <= shift_en_r && shifted[k];
        stage1_bank_r[k] <= source_bank[k];
      end
    end
  end

  // Stage 2: exponent differences
  // The clamp to a shift amount waits for stage 3 because the exponent macros
  // answer late in the cycle.
  for (genvar k = 0; k < 2; k++) begin : g_difference
    assign source_exp[k] = bank_rdata[stage1_table_r][stage1_bank_r[k]];
    assign difference[k] = diff_t'(align_exp_r) - diff_t'(source_exp[k]);
  end

  always_ff @(posedge i_clk) begin
    if (stage1_valid_r) begin
      stage2_info_r <= stage1_info_r;
      stage2_data_r <= stage1_data_r;
      for (int k = 0; k < 2; k++) begin
        stage2_difference_r[k] <= stage1_shifted_r[k] ? difference[k] : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
      stage3_valid_r <= 1'b0;
    end else if (i_flush) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
      stage3_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= accept;
      stage2_valid_r <= stage1_valid_r;
      stage3_valid_r <= stage2_valid_r;
    end
  end

  // Stage 3: clamped shift amounts
  for (genvar k = 0; k < 2; k++) begin : g_amount
    always_comb begin
      if (stage2_difference_r[k] <= 0) begin
        amount[k] = '0;
      end else if (stage2_difference_r[k] >= diff_t'(MAX_SHIFT)) begin
        amount[k] = AMOUNT_W'(MAX_SHIFT);
      end else begin
        amount[k] = AMOUNT_W'(stage2_difference_r[k]);
      end
    end
  end

  // Stage 3: shift and sticky bit
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int k = 0; k < 2; k++) begin
        rounding[l][k][0] = shift_sticky(stage2_data_r[l][k].re, amount[k]);
        rounding[l][k][1] = shift_sticky(stage2_data_r[l][k].im, amount[k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage2_valid_r) begin
      stage3_info_r     <= stage2_info_r;
      stage3_rounding_r <= rounding;
    end
  end

  // Stage 4: rounding add into the FIFO
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      for (int k = 0; k < 2; k++) begin
        aligned[l][k].re = stage3_rounding_r[l][k][0].truncated +
            SAMPLE_W'(stage3_rounding_r[l][k][0].round_up);
        aligned[l][k].im = stage3_rounding_r[l][k][1].truncated +
            SAMPLE_W'(stage3_rounding_r[l][k][1].round_up);
      end
    end
  end

  always_comb begin
    fifo_wdata = FIFO_W'(stage3_info_r);
    for (int l = 0; l < NUM_LANES; l++) begin
      fifo_wdata[$bits(beat_info_t)+l*PAIR_W+:PAIR_W] = aligned[l];
    end
  end

  rdg_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_push (stage3_valid_r),
      .i_wdata(fifo_wdata),
      .o_full (fifo_full),
      .i_pop  (pop),
      .o_rdata(fifo_rdata),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  // Beats held in the stages and the FIFO
  // Every beat in the three stages holds a FIFO entry, and one entry more than
  // the stages keeps a stream of one beat per cycle from stalling. The count is
  // kept in its own register so o_ready leaves from a short compare.
  assign pop = o_valid && i_ready;

  always_comb begin
    occupancy_nxt = occupancy_r;
    if (accept && !pop) begin
      occupancy_nxt = occupancy_r + FIFO_COUNT_W'(1);
    end else if (pop && !accept) begin
      occupancy_nxt = occupancy_r - FIFO_COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupancy_r <= '0;
    end else if (i_flush) begin
      occupancy_r <= '0;
    end else begin
      occupancy_r <= occupancy_nxt;
    end
  end

  assign o_ready = i_rst_n && (occupancy_r < FIFO_COUNT_W'(FIFO_DEPTH));
  assign o_valid = i_rst_n && !fifo_empty;
  assign out_info = fifo_rdata[$bits(beat_info_t)-1:0];
  assign o_strip = out_info.strip;
  assign o_line = out_info.line;
  assign o_pos = out_info.pos;
  assign o_last = out_info.last;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_out
    assign o_data[l] = fifo_rdata[$bits(beat_info_t)+l*PAIR_W+:PAIR_W];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_fifo_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage3_valid_r |-> !fifo_full)
  else $error("%m: output FIFO overflow");

  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(occupancy_r) == 32'(fifo_count) +
      32'(stage1_valid_r) + 32'(stage2_valid_r) + 32'(stage3_valid_r))
  else $error("%m: beat count disagrees with the stages and the FIFO");

  a_swap_between_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !i_exp_valid && !stage1_valid_r && !stage2_valid_r && !stage3_valid_r &&
      fifo_empty)
  else $error("%m: exponent tables swapped during a pass");

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_valid && !i_ready |=> o_valid && $stable(
      fifo_rdata
  ))
  else $error("%m: output beat changed while stalled");

  for (genvar k = 0; k < 2; k++) begin : g_check
    a_shift_not_negative :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stage1_valid_r && stage1_shifted_r[k] |-> (difference[k] >= 0))
    else $error("%m: line exponent above the pass maximum");
  end

  a_half_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> (i_lines[LINE_W:0] == '0) && (int'(i_lines) <= GRID_MAX))
  else $error("%m: line count %0d is not a multiple of 32 up to %0d", i_lines, GRID_MAX);

  a_line_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_exp_valid |-> ((LINES_W)'(i_exp_line) < (LINES_W)'(half_r) << 1))
  else $error("%m: exponent of line %0d past the pass", i_exp_line);

endmodule
