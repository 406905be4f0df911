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
  localparam int TAIL = REP_STAGES + 3;
  localparam int STAGES = TAIL + 2;
  localparam int FIFO_DEPTH = 23;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int CREDIT_W = $clog2(FIFO_DEPTH + STAGES + 1);
  localparam int LINEAR_DONE = 6;
  localparam int VECTOR_DELAY = REP_STAGES + 1;
  localparam int FETCH_POS = 6;
  localparam int SUM_W = REP_PROD_W + 2;
  localparam int SUM_SHIFT = 21;

  typedef cplx16_t [NUM_LANES-1:0] lanes_t;
  typedef rep_phase_t [NUM_LANES-1:0] phases_t;

  typedef enum logic [2:0] {
    KIND_NONE,
    KIND_PASS,
    KIND_ZERO,
    KIND_GOOD,
    KIND_COPY_A,
    KIND_COPY_B,
    KIND_INTERP,
    KIND_ESTIMATE
  } kind_e;

  typedef struct packed {
    lanes_t    data;
    beat_tag_t tag;
  } beat_t;

  typedef struct packed {
    kind_e kind;
    logic  forward;
    logic  backward;
    beat_t beat;
  } pipe_t;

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
  logic [     CREDIT_W-1:0] held_r;

  // Beats held in the stages and the queue, counted in a register so that the
  // search of the next stage does not wait for a sum of the stage flags
  assign credit = held_r < CREDIT_W'(FIFO_DEPTH - 1);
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
  logic  [      NUM_CH-1:0] forward_ok;
  logic  [      NUM_CH-1:0] backward_ok;
  logic  [      NUM_CH-1:0] good_after_next;
  logic  [    CH_POS_W-1:0] a_left_r;
  logic  [    CH_POS_W-1:0] a_right_r;
  logic                     a_has_left_r;
  logic                     a_has_right_r;
  logic                     a_good_r;
  logic                     a_forward;
  logic                     a_backward;
  logic                     a_good_after_next;
  kind_e                    a_kind;
  beat_t                    a_out;
  logic                     a_write;
  logic                     a_fetch_cur;
  logic                     a_fetch_next;
  logic                     a_step;
  logic                     a_rd_en;
  logic  [    CH_POS_W-1:0] a_rd_x;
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

  assign a_pos             = a_beat_r.tag.pos;
  assign a_x               = a_pos[CH_POS_W-1:0];
  assign a_upper           = (a_pos >= POS_W'(NUM_CH));

  // Good neighbours of the position, taken from the registered position to
  // keep them off the search path from i_tag. Bit x of each mask belongs to
  // position x, and channels beyond either edge count as masked.
  assign forward_ok        = (i_good << 1) & (i_good << 2);
  assign backward_ok       = (i_good >> 1) & (i_good >> 2);
  assign good_after_next   = i_good >> 2;
  assign a_forward         = forward_ok[a_x];
  assign a_backward        = backward_ok[a_x];
  assign a_good_after_next = good_after_next[a_x];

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
      end else if (a_forward || a_backward) begin
        a_kind = KIND_ESTIMATE;
      end else if (a_has_right_r) begin
        a_kind = a_has_left_r ? KIND_INTERP : KIND_COPY_B;
      end else if (a_has_left_r) begin
        a_kind = KIND_COPY_A;
      end else begin
        a_kind = KIND_ZERO;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer of elements and phases
  // ---------------------------------------------------------------------------
  // Every step of the output reads position x + 2 into the window of its
  // slot. When x + 2 is masked its value is never used, so the read goes to
  // the nearest good position above instead, which the interpolation needs
  // exactly when x + 1 and x + 2 are both masked. Positions 0 and 1 are
  // fetched while the strip fills.
  assign a_write = a_valid_r && a_repair_r && !a_upper && !a_drain_r;
  assign a_fetch_cur = a_write && (a_x == CH_POS_W'(FETCH_POS));
  assign a_fetch_next = a_write && (a_x == CH_POS_W'(FETCH_POS + 1));
  assign a_step = a_valid_r && a_repair_r && a_upper;
  assign a_rd_en = a_fetch_cur || a_fetch_next || (a_step && (a_good_after_next || a_has_right_r));

  always_comb begin
    if (a_fetch_cur) begin
      a_rd_x = '0;
    end else if (a_fetch_next) begin
      a_rd_x = CH_POS_W'(1);
    end else if (a_good_after_next) begin
      a_rd_x = a_x + CH_POS_W'(2);
    end else begin
      a_rd_x = a_right_r;
    end
  end

  assign a_rd_addr = {a_rd_x, a_slot_r};

  lanes_t b_buffer;

  rdg_ram_2p #(
      .WIDTH($bits(lanes_t)),
      .DEPTH(BUF_DEPTH)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_wr_en  (a_write),
      .i_wr_addr({a_x, a_slot_r}),
      .i_wdata  (a_beat_r.data),
      .i_rd_en  (a_rd_en),
      .i_rd_addr(a_rd_addr),
      .o_rdata  (b_buffer)
  );

  // The phases are written when the CORDIC has found them
  phases_t                    write_phase;
  phases_t                    b_phase;
  logic    [VECTOR_DELAY-1:0] phase_wr_r;
  logic    [  BUF_ADDR_W-1:0] phase_addr_r[VECTOR_DELAY];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_vector
    rdg_health_vector u_vector (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_data (a_beat_r.data[lane]),
        .o_phase(write_phase[lane])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      phase_wr_r <= '0;
    end else begin
      phase_wr_r <= {phase_wr_r[VECTOR_DELAY-2:0], a_write};
    end
  end

  always_ff @(posedge i_clk) begin
    phase_addr_r[0] <= {a_x, a_slot_r};
    for (int k = 1; k < VECTOR_DELAY; k++) begin
      phase_addr_r[k] <= phase_addr_r[k-1];
    end
  end

  rdg_ram_2p #(
      .WIDTH($bits(phases_t)),
      .DEPTH(BUF_DEPTH)
  ) u_phase (
      .i_clk    (i_clk),
      .i_wr_en  (phase_wr_r[VECTOR_DELAY-1]),
      .i_wr_addr(phase_addr_r[VECTOR_DELAY-1]),
      .i_wdata  (write_phase),
      .i_rd_en  (a_rd_en),
      .i_rd_addr(a_rd_addr),
      .o_rdata  (b_phase)
  );

  // ---------------------------------------------------------------------------
  // Stage B: window of each slot
  // ---------------------------------------------------------------------------
  logic                     b_valid_r;
  logic                     b_fetch_cur_r;
  logic                     b_fetch_next_r;
  logic                     b_step_r;
  kind_e                    b_kind_r;
  logic                     b_forward_r;
  logic                     b_backward_r;
  logic                     b_right_next_r;
  logic  [INTERLEAVE_W-1:0] b_slot_r;
  beat_t                    b_beat_r;
  logic  [    CH_POS_W-1:0] b_gap_r;
  logic  [    CH_POS_W-1:0] b_offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      b_valid_r      <= 1'b0;
      b_fetch_cur_r  <= 1'b0;
      b_fetch_next_r <= 1'b0;
      b_step_r       <= 1'b0;
    end else begin
      b_valid_r      <= a_valid_r && (a_kind != KIND_NONE);
      b_fetch_cur_r  <= a_fetch_cur;
      b_fetch_next_r <= a_fetch_next;
      b_step_r       <= a_step;
    end
  end

  always_ff @(posedge i_clk) begin
    b_kind_r       <= a_kind;
    b_forward_r    <= a_forward;
    b_backward_r   <= a_backward;
    b_right_next_r <= (a_right_r == a_x + CH_POS_W'(1));
    b_slot_r       <= a_slot_r;
    b_beat_r       <= a_out;
    b_gap_r        <= a_right_r - a_left_r;
    b_offset_r     <= a_x - a_left_r;
  end

  // Elements x - 1 and x to x + 1 of every line with their phases, the phase
  // of x - 2 and the last good element
  lanes_t  cur_r         [INTERLEAVE];
  phases_t cur_phase_r   [INTERLEAVE];
  lanes_t  next_r        [INTERLEAVE];
  phases_t next_phase_r  [INTERLEAVE];
  lanes_t  prev_r        [INTERLEAVE];
  phases_t prev_phase_r  [INTERLEAVE];
  phases_t before_phase_r[INTERLEAVE];
  lanes_t  last_good_r   [INTERLEAVE];

  always_ff @(posedge i_clk) begin
    if (b_fetch_cur_r) begin
      cur_r[b_slot_r]       <= b_buffer;
      cur_phase_r[b_slot_r] <= b_phase;
    end
    if (b_fetch_next_r) begin
      next_r[b_slot_r]       <= b_buffer;
      next_phase_r[b_slot_r] <= b_phase;
    end
    if (b_step_r) begin
      before_phase_r[b_slot_r] <= prev_phase_r[b_slot_r];
      prev_r[b_slot_r]         <= cur_r[b_slot_r];
      prev_phase_r[b_slot_r]   <= cur_phase_r[b_slot_r];
      cur_r[b_slot_r]          <= next_r[b_slot_r];
      cur_phase_r[b_slot_r]    <= next_phase_r[b_slot_r];
      next_r[b_slot_r]         <= b_buffer;
      next_phase_r[b_slot_r]   <= b_phase;
      if (b_kind_r == KIND_GOOD) begin
        last_good_r[b_slot_r] <= cur_r[b_slot_r];
      end
    end
  end

  lanes_t b_here;
  lanes_t b_left;
  lanes_t b_right;

  assign b_here  = cur_r[b_slot_r];
  assign b_left  = last_good_r[b_slot_r];
  assign b_right = b_right_next_r ? next_r[b_slot_r] : b_buffer;

  // ---------------------------------------------------------------------------
  // Phase-step estimates
  // ---------------------------------------------------------------------------
  // An estimate that does not exist is rotated from zero by zero, so that no
  // unknown phase of an unused neighbour reaches the pair sum in simulation.
  // Each rotator takes the phase step from the far neighbour to the near one.
  // Rotated elements of both estimates before the last stage,
  // [lane][forward, backward]
  rep_coord_t rotated_re  [NUM_LANES][2];
  rep_coord_t rotated_im  [NUM_LANES][2];
  rep_angle_t rotated_turn[NUM_LANES][2];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_rotate
    rdg_health_rotate u_forward (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_data      (b_forward_r ? prev_r[b_slot_r][lane] : '0),
        .i_near_phase(b_forward_r ? prev_phase_r[b_slot_r][lane] : '0),
        .i_far_phase (b_forward_r ? before_phase_r[b_slot_r][lane] : '0),
        .o_re        (rotated_re[lane][0]),
        .o_im        (rotated_im[lane][0]),
        .o_turn      (rotated_turn[lane][0])
    );

    rdg_health_rotate u_backward (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_data      (b_backward_r ? next_r[b_slot_r][lane] : '0),
        .i_near_phase(b_backward_r ? next_phase_r[b_slot_r][lane] : '0),
        .i_far_phase (b_backward_r ? b_phase[lane] : '0),
        .o_re        (rotated_re[lane][1]),
        .o_im        (rotated_im[lane][1]),
        .o_turn      (rotated_turn[lane][1])
    );
  end

  // Last stage and pair sum
  // The gain is linear and every term is exact, so both estimates are added
  // before their one gain product. The last stage of both rotators is taken
  // here, to register the sum in its place.
  typedef logic signed [REP_COORD_W:0] pair_t;

  rep_coord_t last_re  [NUM_LANES] [2];
  rep_coord_t last_im  [NUM_LANES] [2];
  rep_angle_t last_turn[NUM_LANES] [2];
  pair_t      pair_re_r[NUM_LANES];
  pair_t      pair_im_r[NUM_LANES];

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int side = 0; side < 2; side++) begin
        rep_coord_t x[REP_STEPS_PER_STAGE+1];
        rep_coord_t y[REP_STEPS_PER_STAGE+1];
        rep_angle_t z[REP_STEPS_PER_STAGE+1];
        x[0] = rotated_re[lane][side];
        y[0] = rotated_im[lane][side];
        z[0] = rotated_turn[lane][side];
        for (int k = 0; k < REP_STEPS_PER_STAGE; k++) begin
          rep_cordic_step(x[k], y[k], z[k], (REP_STAGES - 1) * REP_STEPS_PER_STAGE + k,
                          !z[k][REP_ANGLE_W-1], x[k+1], y[k+1], z[k+1]);
        end
        last_re[lane][side]   = x[REP_STEPS_PER_STAGE];
        last_im[lane][side]   = y[REP_STEPS_PER_STAGE];
        last_turn[lane][side] = z[REP_STEPS_PER_STAGE];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      pair_re_r[lane] <= pair_t'(last_re[lane][0]) + pair_t'(last_re[lane][1]);
      pair_im_r[lane] <= pair_t'(last_im[lane][0]) + pair_t'(last_im[lane][1]);
    end
  end

  // Gain correction
  // The constant is split into nibbles, one partial product each, which the
  // next stage adds
  rep_part_t partial_re[NUM_LANES][REP_GAIN_PARTS];
  rep_part_t partial_im[NUM_LANES][REP_GAIN_PARTS];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int k = 0; k < REP_GAIN_PARTS; k++) begin
        partial_re[lane][k] <= rep_part_t'(pair_re_r[lane]) *
                               rep_part_t'({1'b0, REP_GAIN_INV[k*REP_GAIN_SPLIT+:REP_GAIN_SPLIT]});
        partial_im[lane][k] <= rep_part_t'(pair_im_r[lane]) *
                               rep_part_t'({1'b0, REP_GAIN_INV[k*REP_GAIN_SPLIT+:REP_GAIN_SPLIT]});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Delay line and linear interpolation
  // ---------------------------------------------------------------------------
  pipe_t             pipe_r       [TAIL];
  logic   [TAIL-1:0] pipe_valid_r;
  pipe_t             pipe_in;
  lanes_t            interp_step;

  // An interpolated position carries its left value until the step is added
  always_comb begin
    pipe_in.kind     = b_kind_r;
    pipe_in.forward  = b_forward_r;
    pipe_in.backward = b_backward_r;
    pipe_in.beat     = b_beat_r;
    unique case (b_kind_r)
      KIND_GOOD:                pipe_in.beat.data = b_here;
      KIND_COPY_B:              pipe_in.beat.data = b_right;
      KIND_COPY_A, KIND_INTERP: pipe_in.beat.data = b_left;
      KIND_ZERO, KIND_ESTIMATE: pipe_in.beat.data = '0;
      default:                  pipe_in.beat.data = b_beat_r.data;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[TAIL-2:0], b_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_r[0] <= pipe_in;
    for (int k = 1; k < TAIL; k++) begin
      pipe_r[k] <= pipe_r[k-1];
    end
    if (pipe_r[LINEAR_DONE-1].kind == KIND_INTERP) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        pipe_r[LINEAR_DONE].beat.data[lane].re <= pipe_r[LINEAR_DONE-1].beat.data[lane].re +
                                                  interp_step[lane].re;
        pipe_r[LINEAR_DONE].beat.data[lane].im <= pipe_r[LINEAR_DONE-1].beat.data[lane].im +
                                                  interp_step[lane].im;
      end
    end
  end

  rdg_health_linear #(
      .NUM_LANES(NUM_LANES)
  ) u_linear (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (b_valid_r && (b_kind_r == KIND_INTERP)),
      .i_gap   (b_gap_r),
      .i_offset(b_offset_r),
      .i_left  (b_left),
      .i_right (b_right),
      .o_step  (interp_step)
  );

  // ---------------------------------------------------------------------------
  // Mean of the estimates
  // ---------------------------------------------------------------------------
  typedef logic signed [SUM_W-1:0] sum_t;

  logic  ahead_both;
  pipe_t last;
  beat_t out_beat;
  sum_t  sum_r   [NUM_LANES][2];

  assign ahead_both = pipe_r[TAIL-2].forward && pipe_r[TAIL-2].backward;
  assign last = pipe_r[TAIL-1];

  // An estimate that does not exist enters its rotator as zero and comes out
  // as zero, so the sum needs no select. The mean of two estimates drops one
  // bit more than a single one.
  function automatic sum_t total(input rep_part_t parts[REP_GAIN_PARTS], input logic both);
    sum_t value;
    value = both ? sum_t'(1 << (SUM_SHIFT - 1)) : sum_t'(1 << (SUM_SHIFT - 2));
    for (int k = 0; k < REP_GAIN_PARTS; k++) begin
      value += sum_t'(parts[k]) <<< (k * REP_GAIN_SPLIT);
    end
    return value;
  endfunction

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      sum_r[lane][0] <= total(partial_re[lane], ahead_both);
      sum_r[lane][1] <= total(partial_im[lane], ahead_both);
    end
  end

  function automatic logic signed [SAMPLE_W-1:0] limit(input sum_t sum, input logic both);
    sum_t value;
    value = both ? (sum >>> SUM_SHIFT) : (sum >>> (SUM_SHIFT - 1));
    if (value > sum_t'(32767)) return 16'sh7FFF;
    if (value < -sum_t'(32768)) return 16'sh8000;
    return value[SAMPLE_W-1:0];
  endfunction

  always_comb begin
    out_beat = last.beat;
    if (last.kind == KIND_ESTIMATE) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        out_beat.data[lane].re = limit(sum_r[lane][0], last.forward && last.backward);
        out_beat.data[lane].im = limit(sum_r[lane][1], last.forward && last.backward);
      end
    end
  end

  assign stage_valid = {pipe_valid_r, b_valid_r, a_valid_r};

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
      .i_push (pipe_valid_r[TAIL-1]),
      .i_wdata(out_beat),
      .o_full (fifo_full),
      .i_pop  (o_valid && i_ready),
      .o_rdata(fifo_head),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  assign o_valid = !fifo_empty && i_rst_n;
  assign o_data  = fifo_head.data;
  assign o_tag   = fifo_head.tag;

  // Held beats: one more for each beat that enters, one fewer for each that
  // stage A drops or the queue sends
  logic a_drop;

  assign a_drop = a_valid_r && (a_kind == KIND_NONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + CREDIT_W'(enter) - CREDIT_W'(a_drop) - CREDIT_W'(o_valid && i_ready);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // A phase reaches the buffer VECTOR_DELAY + 1 cycles after its element, and
  // position 0 of a slot is fetched FETCH_POS interleave groups later.
  if (FETCH_POS * INTERLEAVE <= VECTOR_DELAY + 1) begin : g_bad_fetch
    $error("rdg_health_repair: positions 0 and 1 fetched before their phases are written");
  end

  // Beats in the stages, for the check below only
  logic [CREDIT_W-1:0] in_flight;

  always_comb begin
    in_flight = '0;
    for (int s = 0; s < STAGES; s++) begin
      in_flight += CREDIT_W'(stage_valid[s]);
    end
  end

  a_held_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   held_r == CREDIT_W'(fifo_count) + in_flight)
  else $error("%m: held beats differ from the stages and the queue");

  // Every 12-bit phase is turned to within one unit of the angle. The check
  // takes only known angles of beats that delay-line stage REP_STAGES - 1
  // holds, because the phase of a neighbour that is never used can be unknown
  // and the registers start from random values under Verilator.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_check_turn
    for (genvar side = 0; side < 2; side++) begin : g_side
      a_angle_converged :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                       pipe_valid_r[REP_STAGES-1] && !$isunknown(
          last_turn[lane][side]
      ) |-> ($signed(
          last_turn[lane][side]
      ) <= 1) && ($signed(
          last_turn[lane][side]
      ) >= -1))
      else $error("%m: rotation angle not used up");
    end
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   pipe_valid_r[TAIL-1] |-> !fifo_full)
  else $error("%m: output queue overflow");

  // A read of the nearest good position may overtake the phase write of
  // position 63, but that phase is never used
  a_phase_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   (a_fetch_cur || a_fetch_next || (a_step && a_good_after_next)) &&
                   phase_wr_r[VECTOR_DELAY-1] |-> (a_rd_addr != phase_addr_r[VECTOR_DELAY-1]))
  else $error("%m: phase read in the cycle it is written");

  a_estimate_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   pipe_valid_r[TAIL-1] && (last.kind == KIND_ESTIMATE) |->
                   (last.forward || last.backward))
  else $error("%m: estimate without a source");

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
