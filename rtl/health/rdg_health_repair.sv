// =============================================================================
// rdg_health_repair.sv : channel interpolation on the pass-2 input
// =============================================================================

module rdg_health_repair
  import rdg_pkg::*;
  import rdg_engine_pkg::*;
  import rdg_health_pkg::*;
#(
    parameter int NUM_LANES = 4
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_en,
    input  logic      [   NUM_CH-1:0] i_good,
    input  logic      [     GRID_W:0] i_lines,
    input  logic                      i_flush,
    // Element stream in
    input  logic                      i_valid,
    output logic                      o_ready,
    input  cplx16_t   [NUM_LANES-1:0] i_data,
    input  beat_tag_t                 i_tag,
    // Element stream out
    output logic                      o_valid,
    input  logic                      i_ready,
    output cplx16_t   [NUM_LANES-1:0] o_data,
    output beat_tag_t                 o_tag
);

  localparam int INTERLEAVE = LINES_IN_FLIGHT / NUM_LANES;
  localparam int INTERLEAVE_W = $clog2(INTERLEAVE);
  localparam int CH_POS_W = $clog2(NUM_CH);
  localparam int BUF_DEPTH = NUM_CH * INTERLEAVE;
  localparam int BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int DRAIN_W = BUF_ADDR_W;
  localparam int STRIP_COUNT_W = GRID_W + 1;
  localparam int LINES_PER_STRIP_W = $clog2(LINES_IN_FLIGHT);
  localparam int DIFF_W = SAMPLE_W + 1;
  localparam int PROD_W = DIFF_W + RECIP_TABLE_W;
  localparam int FIFO_DEPTH = 8;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int STAGES = 4;

  typedef cplx16_t [NUM_LANES-1:0] lanes_t;

  typedef enum logic [2:0] {
    KIND_NONE,
    KIND_PASS,
    KIND_ZERO,
    KIND_GOOD,
    KIND_COPY_A,
    KIND_COPY_B,
    KIND_INTERP
  } kind_e;

  typedef struct packed {
    lanes_t    data;
    beat_tag_t tag;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Interpolation weights
  // ---------------------------------------------------------------------------
  // R[d] = 2^16 / d rounded, for the gap d between two good channels
  typedef logic [RECIP_TABLE_W-1:0] recip_table_t[NUM_CH];

  function automatic recip_table_t recip_table();
    recip_table_t table_value;
    for (int d = 0; d < NUM_CH; d++) begin
      table_value[d] = (d < 2) ? '0 : RECIP_TABLE_W'((2 ** 17 + d) / (2 * d));
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  // ---------------------------------------------------------------------------
  // Stream position
  // ---------------------------------------------------------------------------
  logic                     take;
  logic                     drain_take;
  logic                     enter;
  logic                     drain_r;
  logic [      DRAIN_W-1:0] drain_count_r;
  logic [ INTERLEAVE_W-1:0] slot_r;
  logic [STRIP_COUNT_W-1:0] strips_r;
  logic                     have_prev_r;
  logic [      STRIP_W-1:0] prev_strip_r;
  logic [       LINE_W-1:0] prev_line_r   [INTERLEAVE];
  logic                     strip_end;
  logic                     pass_end;
  logic [STRIP_COUNT_W-1:0] strips_total;
  logic                     credit;
  logic [ FIFO_COUNT_W-1:0] fifo_count;
  logic [       STAGES-1:0] stage_valid;
  logic [ FIFO_COUNT_W-1:0] in_flight;

  always_comb begin
    in_flight = '0;
    for (int s = 0; s < STAGES; s++) begin
      in_flight += FIFO_COUNT_W'(stage_valid[s]);
    end
  end

  assign credit = (fifo_count + in_flight) < FIFO_COUNT_W'(FIFO_DEPTH - 1);
  assign o_ready = i_rst_n && credit && !drain_r;
  assign take = i_valid && o_ready;
  assign drain_take = drain_r && credit;
  assign enter = take || drain_take;
  assign strips_total = STRIP_COUNT_W'(i_lines >> LINES_PER_STRIP_W);
  assign strip_end    = take && i_en && (slot_r == INTERLEAVE_W'(INTERLEAVE - 1)) &&
                        (i_tag.pos == POS_W'(2 * NUM_CH - 1));
  assign pass_end = strip_end && (strips_r == strips_total - STRIP_COUNT_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || !i_en) begin
      slot_r        <= '0;
      strips_r      <= '0;
      have_prev_r   <= 1'b0;
      drain_r       <= 1'b0;
      drain_count_r <= '0;
    end else begin
      if (take) begin
        slot_r <= slot_r + INTERLEAVE_W'(1);
      end
      if (pass_end) begin
        strips_r <= '0;
        drain_r  <= 1'b1;
      end else if (strip_end) begin
        strips_r    <= strips_r + STRIP_COUNT_W'(1);
        have_prev_r <= 1'b1;
      end
      if (drain_take) begin
        drain_count_r <= drain_count_r + DRAIN_W'(1);
        if (drain_count_r == '1) begin
          drain_r     <= 1'b0;
          have_prev_r <= 1'b0;
        end
      end
    end
  end

  // The padding of a strip leaves with the tags of that strip's last position
  always_ff @(posedge i_clk) begin
    if (take && (i_tag.pos == POS_W'(2 * NUM_CH - 1))) begin
      prev_strip_r        <= i_tag.strip;
      prev_line_r[slot_r] <= i_tag.line;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A: classify and address the buffer
  // ---------------------------------------------------------------------------
  logic                     a_valid_r;
  logic                     a_repair_r;
  logic                     a_drain_r;
  logic  [INTERLEAVE_W-1:0] a_slot_r;
  beat_t                    a_beat_r;
  logic  [       POS_W-1:0] a_pos;
  logic  [    CH_POS_W-1:0] a_x;
  logic                     a_upper;
  logic  [    CH_POS_W-1:0] enter_x;
  logic  [      NUM_CH-1:0] enter_below;
  logic  [      NUM_CH-1:0] enter_above;
  logic  [    CH_POS_W-1:0] enter_left;
  logic  [    CH_POS_W-1:0] enter_right;
  logic  [    CH_POS_W-1:0] a_left_r;
  logic  [    CH_POS_W-1:0] a_right_r;
  logic                     a_has_left_r;
  logic                     a_has_right_r;
  logic                     a_good_r;
  kind_e                    a_kind;
  beat_t                    a_out;
  logic                     a_wr_en;
  logic                     a_rd_en;
  logic  [  BUF_ADDR_W-1:0] a_rd_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= enter;
    end
  end

  // Nearest good channels below and above the position, found before the
  // stage so that the buffer address comes from registers
  assign enter_x = drain_take ? drain_count_r[DRAIN_W-1:INTERLEAVE_W] : i_tag.pos[CH_POS_W-1:0];

  // Index of the highest or the lowest set bit, 0 when none is set, by a tree
  // of pairs so that the search has the depth of the channel index
  function automatic logic [CH_POS_W-1:0] find_one(input logic [NUM_CH-1:0] bits,
                                                   input logic highest);
    logic [  NUM_CH-1:0] any;
    logic [CH_POS_W-1:0] index      [NUM_CH];
    logic                take_upper;
    for (int c = 0; c < NUM_CH; c++) begin
      any[c]   = bits[c];
      index[c] = CH_POS_W'(c);
    end
    for (int width = NUM_CH / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        take_upper = highest ? any[2*i+1] : !any[2*i];
        index[i]   = take_upper ? index[2*i+1] : index[2*i];
        any[i]     = any[2*i] || any[2*i+1];
      end
    end
    return any[0] ? index[0] : '0;
  endfunction

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      enter_below[c] = i_good[c] && (CH_POS_W'(c) < enter_x);
      enter_above[c] = i_good[c] && (CH_POS_W'(c) > enter_x);
    end
    enter_left  = find_one(enter_below, 1'b1);
    enter_right = find_one(enter_above, 1'b0);
  end

  always_ff @(posedge i_clk) begin
    if (enter) begin
      a_left_r      <= enter_left;
      a_right_r     <= enter_right;
      a_has_left_r  <= (enter_below != '0);
      a_has_right_r <= (enter_above != '0);
      a_good_r      <= i_good[enter_x];
      a_repair_r    <= i_en;
      a_drain_r     <= drain_take;
      a_slot_r      <= drain_take ? drain_count_r[INTERLEAVE_W-1:0] : slot_r;
      if (drain_take) begin
        a_beat_r.data    <= '0;
        a_beat_r.tag     <= '0;
        a_beat_r.tag.pos <= POS_W'(drain_count_r[DRAIN_W-1:INTERLEAVE_W]);
      end else begin
        a_beat_r.data <= i_data;
        a_beat_r.tag  <= i_tag;
      end
    end
  end

  assign a_pos   = a_beat_r.tag.pos;
  assign a_x     = a_pos[CH_POS_W-1:0];
  assign a_upper = (a_pos >= POS_W'(NUM_CH));

  always_comb begin
    a_out = a_beat_r;
    if (!a_repair_r) begin
      a_kind = KIND_PASS;
    end else if (!a_upper) begin
      // Padding of the previous strip leaves while this strip fills the buffer
      a_kind = (have_prev_r || a_drain_r) ? KIND_ZERO : KIND_NONE;
      a_out.tag.strip = prev_strip_r;
      a_out.tag.line = prev_line_r[a_slot_r];
      a_out.tag.pos = a_pos + POS_W'(NUM_CH);
      a_out.tag.last = (a_slot_r == INTERLEAVE_W'(INTERLEAVE - 1)) && (a_pos == POS_W'(NUM_CH - 1));
    end else begin
      a_out.tag.pos  = POS_W'(a_x);
      a_out.tag.last = 1'b0;
      if (a_good_r) begin
        a_kind = KIND_GOOD;
      end else if (a_has_right_r) begin
        a_kind = a_has_left_r ? KIND_INTERP : KIND_COPY_B;
      end else if (a_has_left_r) begin
        a_kind = KIND_COPY_A;
      end else begin
        a_kind = KIND_ZERO;
      end
    end
  end

  lanes_t b_buffer;

  assign a_wr_en = a_valid_r && a_repair_r && !a_upper && !a_drain_r;
  assign a_rd_en   = a_valid_r && ((a_kind == KIND_GOOD) || (a_kind == KIND_COPY_B) ||
                                   (a_kind == KIND_INTERP));
  assign a_rd_addr = {(a_kind == KIND_GOOD) ? a_x : a_right_r, a_slot_r};

  rdg_ram_2p #(
      .WIDTH($bits(lanes_t)),
      .DEPTH(BUF_DEPTH)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_wr_en  (a_wr_en),
      .i_wr_addr({a_x, a_slot_r}),
      .i_wdata  (a_beat_r.data),
      .i_rd_en  (a_rd_en),
      .i_rd_addr(a_rd_addr),
      .o_rdata  (b_buffer)
  );

  // ---------------------------------------------------------------------------
  // Stage B: weight and difference
  // ---------------------------------------------------------------------------
  logic                      b_valid_r;
  kind_e                     b_kind_r;
  logic   [INTERLEAVE_W-1:0] b_slot_r;
  beat_t                     b_beat_r;
  logic   [    CH_POS_W-1:0] b_gap_r;
  logic   [    CH_POS_W-1:0] b_offset_r;
  lanes_t                    last_good_r[INTERLEAVE];
  lanes_t                    b_left;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r && (a_kind != KIND_NONE);
    end
  end

  always_ff @(posedge i_clk) begin
    b_kind_r   <= a_kind;
    b_slot_r   <= a_slot_r;
    b_beat_r   <= a_out;
    b_gap_r    <= a_right_r - a_left_r;
    b_offset_r <= a_x - a_left_r;
  end

  assign b_left = last_good_r[b_slot_r];

  always_ff @(posedge i_clk) begin
    if (b_valid_r && (b_kind_r == KIND_GOOD)) begin
      last_good_r[b_slot_r] <= b_buffer;
    end
  end

  logic                                         c_valid_r;
  kind_e                                        c_kind_r;
  beat_t                                        c_beat_r;
  logic        [   WEIGHT_W:0]                  c_weight_r;
  lanes_t                                       c_left_r;
  logic signed [NUM_LANES-1:0][1:0][DIFF_W-1:0] c_diff_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c_kind_r   <= b_kind_r;
    c_left_r   <= b_left;
    c_weight_r <= (WEIGHT_W + 1)'(b_offset_r * RECIP[b_gap_r]);
    c_beat_r   <= b_beat_r;
    unique case (b_kind_r)
      KIND_GOOD, KIND_COPY_B: c_beat_r.data <= b_buffer;
      KIND_COPY_A:            c_beat_r.data <= b_left;
      KIND_ZERO, KIND_INTERP: c_beat_r.data <= '0;
      default:                c_beat_r.data <= b_beat_r.data;
    endcase
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      c_diff_r[lane][0] <= DIFF_W'(b_buffer[lane].re) - DIFF_W'(b_left[lane].re);
      c_diff_r[lane][1] <= DIFF_W'(b_buffer[lane].im) - DIFF_W'(b_left[lane].im);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage C: products
  // ---------------------------------------------------------------------------
  logic                                         d_valid_r;
  kind_e                                        d_kind_r;
  beat_t                                        d_beat_r;
  lanes_t                                       d_left_r;
  logic signed [NUM_LANES-1:0][1:0][PROD_W-1:0] d_prod_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    d_kind_r <= c_kind_r;
    d_beat_r <= c_beat_r;
    d_left_r <= c_left_r;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int part = 0; part < 2; part++) begin
        d_prod_r[lane][part] <=
            PROD_W'($signed(c_diff_r[lane][part]) * $signed({1'b0, c_weight_r}));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage D: interpolated value
  // ---------------------------------------------------------------------------
  localparam logic signed [PROD_W-1:0] ROUND_HALF = PROD_W'(2 ** (WEIGHT_W - 1));

  beat_t d_out;

  // The step lies within the difference, so its upper bits are not needed
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [PROD_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    rounded = '0;
    d_out   = d_beat_r;
    if (d_kind_r == KIND_INTERP) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        rounded = $signed(d_prod_r[lane][0]) + ROUND_HALF;
        d_out.data[lane].re = d_left_r[lane].re + rounded[WEIGHT_W+:SAMPLE_W];
        rounded = $signed(d_prod_r[lane][1]) + ROUND_HALF;
        d_out.data[lane].im = d_left_r[lane].im + rounded[WEIGHT_W+:SAMPLE_W];
      end
    end
  end

  assign stage_valid = {d_valid_r, c_valid_r, b_valid_r, a_valid_r};

  // ---------------------------------------------------------------------------
  // Output queue
  // ---------------------------------------------------------------------------
  beat_t fifo_head;
  logic  fifo_empty;
  // The credit check keeps the queue from filling
  /* verilator lint_off UNUSEDSIGNAL */
  logic  fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */

  rdg_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_push (d_valid_r),
      .i_wdata(d_out),
      .o_full (fifo_full),
      .i_pop  (o_valid && i_ready),
      .o_rdata(fifo_head),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  assign o_valid = !fifo_empty && i_rst_n;
  assign o_data  = fifo_head.data;
  assign o_tag   = fifo_head.tag;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) d_valid_r |-> !fifo_full)
  else $error("%m: output queue overflow");

  // Position of the last beat taken, for the check below only
  logic [POS_W-1:0] taken_pos_r;

  always_ff @(posedge i_clk) begin
    if (take) begin
      taken_pos_r <= i_tag.pos;
    end
  end

  a_slot_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   take && i_en && (slot_r != '0) |-> (i_tag.pos == taken_pos_r))
  else $error("%m: position changed inside an interleave group");

  a_last_at_strip_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   take && i_en |-> (i_tag.last == ((slot_r == INTERLEAVE_W'(INTERLEAVE - 1)) &&
                                                    (i_tag.pos == POS_W'(2 * NUM_CH - 1)))))
  else $error("%m: last flag away from the end of a strip");

  a_no_input_while_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) drain_r |-> !take)
  else $error("%m: input taken while the padding drains");

endmodule
