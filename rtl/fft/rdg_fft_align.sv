// =============================================================================
// rdg_fft_align.sv : input alignment to the common pass exponent
// =============================================================================

module rdg_fft_align
  import rdg_pkg::*;
  import rdg_fft_pkg::*;
#(
    parameter int NUM_LANES = 4
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Pass control
    input  logic                     i_start,
    input  logic                     i_flush,
    input  pass_e                    i_pass,
    // Element stream in
    input  logic                     i_valid,
    output logic                     o_ready,
    input  cplx16_t                  i_data        [NUM_LANES],
    input  logic    [   STRIP_W-1:0] i_strip,
    input  logic    [    LINE_W-1:0] i_line,
    input  logic    [     POS_W-1:0] i_pos,
    input  logic                     i_last,
    // Element stream out
    output logic                     o_valid,
    input  logic                     i_ready,
    output cplx16_t                  o_data        [NUM_LANES],
    output logic    [   STRIP_W-1:0] o_strip,
    output logic    [    LINE_W-1:0] o_line,
    output logic    [     POS_W-1:0] o_pos,
    output logic                     o_last,
    // Line exponents from the engine
    input  logic                     i_exp_valid,
    input  logic    [LOG2_N_MAX-1:0] i_exp_line,
    input  exp_t                     i_exp,
    output exp_t                     o_align_exp,
    output exp_t                     o_pass_exp_max
);

  localparam int TABLE_DEPTH = 1 << LOG2_N_MAX;
  localparam int COUNT_W = LOG2_N_MAX + 1;
  localparam int DIFF_W = EXP_W + 1;
  localparam int MAX_SHIFT = SAMPLE_W;
  localparam int AMOUNT_W = $clog2(MAX_SHIFT + 1);
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int ELEMENT_W = 2 * SAMPLE_W;

  typedef logic signed [DIFF_W-1:0] diff_t;

  typedef struct packed {
    logic [STRIP_W-1:0] strip;
    logic [LINE_W-1:0]  line;
    logic [POS_W-1:0]   pos;
    logic               last;
  } beat_info_t;

  localparam int FIFO_W = NUM_LANES * ELEMENT_W + $bits(beat_info_t);

  // ---------------------------------------------------------------------------
  // Table roles and pass exponents
  // ---------------------------------------------------------------------------
  logic               read_table_r;
  logic               shift_en_r;
  exp_t               align_exp_r;
  exp_t               max_r;
  logic [COUNT_W-1:0] lines_r;
  logic [COUNT_W-1:0] prev_lines_r;
  logic               written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_table_r <= 1'b0;
      shift_en_r   <= 1'b0;
      align_exp_r  <= '0;
      max_r        <= '0;
      lines_r      <= '0;
      prev_lines_r <= '0;
      written_r    <= 1'b0;
    end else if (i_start) begin
      read_table_r <= !read_table_r;
      shift_en_r   <= (i_pass != PASS_AXIAL);
      align_exp_r  <= (i_pass == PASS_AXIAL) ? '0 : max_r;
      prev_lines_r <= lines_r;
      max_r        <= '0;
      lines_r      <= '0;
      written_r    <= 1'b0;
    end else if (i_exp_valid) begin
      if (!written_r || (i_exp > max_r)) begin
        max_r <= i_exp;
      end
      if (COUNT_W'(i_exp_line) >= lines_r) begin
        lines_r <= COUNT_W'(i_exp_line) + 1;
      end
      written_r <= 1'b1;
    end
  end

  assign o_align_exp    = align_exp_r;
  assign o_pass_exp_max = max_r;

  // ---------------------------------------------------------------------------
  // Exponent tables
  // ---------------------------------------------------------------------------
  logic accept;
  exp_t table_rdata[2];

  for (genvar b = 0; b < 2; b++) begin : g_table
    rdg_ram_2p #(
        .WIDTH(EXP_W),
        .DEPTH(TABLE_DEPTH)
    ) u_table (
        .i_clk    (i_clk),
        .i_wr_en  (i_exp_valid && (read_table_r != 1'(b))),
        .i_wr_addr(i_exp_line),
        .i_wdata  (i_exp),
        .i_rd_en  (accept && (read_table_r == 1'(b))),
        .i_rd_addr(i_pos),
        .o_rdata  (table_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------
  logic                          stage1_valid_r;
  logic                          stage2_valid_r;
  logic                          stage1_table_r;
  logic                          stage1_inside_r;
  beat_info_t                    stage1_info_r;
  beat_info_t                    stage2_info_r;
  cplx16_t                       stage1_data_r   [NUM_LANES];
  cplx16_t                       stage2_data_r   [NUM_LANES];
  logic       [    AMOUNT_W-1:0] stage2_amount_r;
  logic       [    AMOUNT_W-1:0] amount;
  diff_t                         difference;
  exp_t                          source_exp;
  cplx16_t                       aligned         [NUM_LANES];
  logic       [FIFO_COUNT_W-1:0] fifo_count;
  logic                          fifo_empty;
  logic                          fifo_full;
  logic       [      FIFO_W-1:0] fifo_wdata;
  logic       [      FIFO_W-1:0] fifo_rdata;
  beat_info_t                    in_info;
  beat_info_t                    out_info;

  // Round half to even: keep one guard bit, OR the bits below it into a sticky
  // bit, and round up on a guard bit above a nonzero sticky bit or an odd result
  function automatic logic signed [SAMPLE_W-1:0] round_shift(logic signed [SAMPLE_W-1:0] value,
                                                             logic [AMOUNT_W-1:0] shift);
    logic signed [SAMPLE_W:0] wide;
    logic signed [SAMPLE_W:0] halved;
    logic signed [SAMPLE_W:0] below;
    logic                     sticky;
    if (shift == '0) begin
      return value;
    end
    wide   = (SAMPLE_W + 1)'(value);
    halved = wide >>> (shift - 1);
    below  = ~('1 << (shift - 1));
    sticky = |(wide & below);
    return SAMPLE_W'((halved >>> 1) + (SAMPLE_W + 1)'(halved[0] && (sticky || halved[1])));
  endfunction

  assign accept  = o_ready && i_valid;
  assign in_info = '{strip: i_strip, line: i_line, pos: i_pos, last: i_last};

  // Stage 1: table read
  always_ff @(posedge i_clk) begin
    if (accept) begin
      stage1_info_r   <= in_info;
      stage1_data_r   <= i_data;
      stage1_table_r  <= read_table_r;
      stage1_inside_r <= shift_en_r && (COUNT_W'(i_pos) < prev_lines_r);
    end
  end

  // Stage 2: shift amount
  assign source_exp = table_rdata[stage1_table_r];
  assign difference = diff_t'(align_exp_r) - diff_t'(source_exp);

  always_comb begin
    if (!stage1_inside_r || (difference <= 0)) begin
      amount = '0;
    end else if (difference >= diff_t'(MAX_SHIFT)) begin
      amount = AMOUNT_W'(MAX_SHIFT);
    end else begin
      amount = AMOUNT_W'(difference);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage1_valid_r) begin
      stage2_info_r   <= stage1_info_r;
      stage2_data_r   <= stage1_data_r;
      stage2_amount_r <= amount;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
    end else if (i_flush) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= accept;
      stage2_valid_r <= stage1_valid_r;
    end
  end

  // Stage 3: rounding shift into the FIFO
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      aligned[l].re = round_shift(stage2_data_r[l].re, stage2_amount_r);
      aligned[l].im = round_shift(stage2_data_r[l].im, stage2_amount_r);
    end
  end

  always_comb begin
    fifo_wdata = FIFO_W'(stage2_info_r);
    for (int l = 0; l < NUM_LANES; l++) begin
      fifo_wdata[$bits(beat_info_t)+l*ELEMENT_W+:ELEMENT_W] = aligned[l];
    end
  end

  rdg_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_push (stage2_valid_r),
      .i_wdata(fifo_wdata),
      .o_full (fifo_full),
      .i_pop  (o_valid && i_ready),
      .o_rdata(fifo_rdata),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  assign o_ready = i_rst_n &&
      ((32'(fifo_count) + 32'(stage1_valid_r) + 32'(stage2_valid_r)) < FIFO_DEPTH);
  assign o_valid = i_rst_n && !fifo_empty;
  assign out_info = fifo_rdata[$bits(beat_info_t)-1:0];
  assign o_strip = out_info.strip;
  assign o_line = out_info.line;
  assign o_pos = out_info.pos;
  assign o_last = out_info.last;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_out
    assign o_data[l] = fifo_rdata[$bits(beat_info_t)+l*ELEMENT_W+:ELEMENT_W];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_fifo_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage2_valid_r |-> !fifo_full)
  else $error("%m: output FIFO overflow");

  a_swap_between_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !i_exp_valid && !stage1_valid_r && !stage2_valid_r && fifo_empty)
  else $error("%m: exponent tables swapped during a pass");

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_valid && !i_ready |=> o_valid && $stable(
      fifo_rdata
  ))
  else $error("%m: output beat changed while stalled");

  a_shift_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage1_valid_r && stage1_inside_r |-> (difference >= 0))
  else $error("%m: line exponent above the pass maximum");

endmodule
