// =============================================================================
// rdg_compounder.sv : coherent compounding and B-mode detection
// =============================================================================

module rdg_compounder
  import rdg_pkg::*;
  import rdg_comp_pkg::*;
#(
    parameter int NUM_LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pass control
    input  logic       i_start,
    input  logic       i_flush,
    input  logic       i_stop,
    output logic       o_done,
    output logic       o_idle,
    output logic       o_err,
    output logic [1:0] o_err_resp,

    // Job configuration, stable from i_start to o_done
    input logic                    i_first_angle,
    input logic                    i_last_angle,
    input logic                    i_bmode_en,
    input logic                    i_cplx_en,
    input logic [  AXI_ADDR_W-1:0] i_accum_base,
    input logic [  AXI_ADDR_W-1:0] i_bmode_base,
    input logic [  AXI_ADDR_W-1:0] i_cplx_base,
    input logic [       LEN_W-1:0] i_rows,
    input logic [       DET_W-1:0] i_det_gain,
    input logic [       DET_W-1:0] i_det_range,
    input logic [CPLX_SHIFT_W-1:0] i_cplx_shift,

    // Pass-4 rows from the FFT engine
    input  logic                                  i_valid,
    output logic                                  o_ready,
    input  cplx16_t [              NUM_LANES-1:0] i_data,
    input  logic    [rdg_engine_pkg::STRIP_W-1:0] i_strip,
    input  logic    [                 LINE_W-1:0] i_line,
    input  logic    [                  POS_W-1:0] i_pos,
    input  logic                                  i_last,

    // AXI read client (accumulator)
    output logic    o_ar_valid,
    output axi_ax_t o_ar,
    input  logic    i_ar_ready,
    input  logic    i_r_valid,
    input  axi_r_t  i_r,

    // AXI write client (accumulator and images)
    output logic    o_aw_valid,
    output axi_ax_t o_aw,
    input  logic    i_aw_ready,
    output logic    o_w_valid,
    output axi_w_t  o_w,
    input  logic    i_w_ready,
    input  logic    i_b_valid,
    input  axi_b_t  i_b,

    // Saturated components and pixels per cycle
    output logic [SAT_COUNT_W-1:0] o_comp_sat_count,
    output logic [SAT_COUNT_W-1:0] o_det_sat_count
);

  typedef logic [UNIT_SLOTS_W-1:0] unit_t;
  typedef logic signed [ACC_W:0] wide_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;

  function automatic logic acc_clips(input wide_t value);
    return value[ACC_W] != value[ACC_W-1];
  endfunction

  function automatic acc_t sat_acc(input wide_t value);
    if (!acc_clips(value)) begin
      return acc_t'(value);
    end
    return value[ACC_W] ? {1'b1, {(ACC_W - 1) {1'b0}}} : {1'b0, {(ACC_W - 1) {1'b1}}};
  endfunction

  function automatic logic sample_clips(input wide_t value);
    return (value > wide_t'(2 ** (SAMPLE_W - 1) - 1)) || (value < -wide_t'(2 ** (SAMPLE_W - 1)));
  endfunction

  function automatic sample_t sat_sample(input wide_t value);
    if (!sample_clips(value)) begin
      return sample_t'(value);
    end
    return value[ACC_W] ? {1'b1, {(SAMPLE_W - 1) {1'b0}}} : {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  endfunction

  // ===========================================================================
  // Pass state
  // ===========================================================================
  comp_state_e                  state_r;
  comp_state_e                  state_nxt;
  logic                         read_en_r;
  logic                         write_back_r;
  logic                         bmode_en_r;
  logic                         cplx_en_r;
  unit_t                        unit_slots_r;
  logic                         err_seen_r;
  logic                         stop_r;
  logic                         stop;
  logic                         rd_quiet;
  logic                         rd_done;
  logic                         rd_err;
  logic        [           1:0] rd_err_resp;
  logic                         wr_quiet;
  logic                         wr_done;
  logic                         wr_err;
  logic        [           1:0] wr_err_resp;
  logic                         quads_done;
  logic                         take_r;
  logic                         total_valid_r;
  logic                         add_valid_r;
  logic                         finish;
  wr_mode_e                     wr_mode;
  logic        [QUAD_CNT_W-1:0] quads;

  assign stop = stop_r || err_seen_r || rd_err || wr_err;
  assign quads = QUAD_CNT_W'(i_rows) << (COL_W - QUAD_ROWS_W);
  assign wr_mode = !i_last_angle ? WR_ACCUM : ((i_bmode_en || i_cplx_en) ? WR_IMAGE : WR_NONE);
  assign finish  = (state_r == COMP_RUN) && quads_done && !take_r && !total_valid_r &&
                   !add_valid_r && rd_done && wr_done && !err_seen_r;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      COMP_IDLE: begin
        if (i_flush) begin
          state_nxt = COMP_FLUSH;
        end else if (i_start) begin
          state_nxt = COMP_RUN;
        end
      end
      COMP_RUN: begin
        if (i_flush) begin
          state_nxt = COMP_FLUSH;
        end else if (finish) begin
          state_nxt = COMP_IDLE;
        end
      end
      COMP_FLUSH: begin
        if (!i_flush && rd_quiet && wr_quiet) begin
          state_nxt = COMP_IDLE;
        end
      end
      default: state_nxt = COMP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r     <= 1'b0;
      state_r    <= COMP_IDLE;
      o_done     <= 1'b0;
      err_seen_r <= 1'b0;
    end else begin
      stop_r  <= i_stop;
      state_r <= state_nxt;
      o_done  <= finish && !i_flush;
      if (i_start) begin
        err_seen_r <= 1'b0;
      end else if (rd_err || wr_err) begin
        err_seen_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_en_r    <= 1'b0;
      write_back_r <= 1'b0;
      bmode_en_r   <= 1'b0;
      cplx_en_r    <= 1'b0;
      unit_slots_r <= '0;
    end else if (i_start) begin
      read_en_r <= !i_first_angle;
      write_back_r <= !i_last_angle;
      bmode_en_r <= i_last_angle && i_bmode_en;
      cplx_en_r <= i_last_angle && i_cplx_en;
      unit_slots_r <= !i_last_angle ? unit_t'(1) :
                      (i_cplx_en ? unit_t'(CPLX_SLOTS) : '0) + unit_t'(i_bmode_en);
    end
  end

  assign o_idle = (state_r == COMP_IDLE);

  // One error is reported per pass, the read side first
  always_comb begin
    o_err      = (rd_err || wr_err) && !err_seen_r;
    o_err_resp = rd_err ? rd_err_resp : wr_err_resp;
  end

  // ===========================================================================
  // Accumulator reads
  // ===========================================================================
  logic      rd_beat_valid;
  logic      rd_pop;
  acc_beat_t rd_beat;

  rdg_comp_rd u_rd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_flush     (i_flush),
      .i_stop      (stop),
      .i_enable    (!i_first_angle),
      .i_base      (i_accum_base),
      .i_bursts    (BURST_IDX_W'(i_rows) << 1),
      .o_quiet     (rd_quiet),
      .o_done      (rd_done),
      .o_err       (rd_err),
      .o_err_resp  (rd_err_resp),
      .o_ar_valid  (o_ar_valid),
      .o_ar        (o_ar),
      .i_ar_ready  (i_ar_ready),
      .i_r_valid   (i_r_valid),
      .i_r         (i_r),
      .o_beat_valid(rd_beat_valid),
      .i_pop       (rd_pop),
      .o_beat      (rd_beat)
  );

  // ===========================================================================
  // Input rows
  // ===========================================================================
  logic                        quad_valid;
  logic                        quad_ready;
  quad_t                       quad;
  logic  [          COL_W-1:0] quad_col;
  logic                        quad_fire;
  logic                        unit_start;
  logic  [IBUF_SLOT_CNT_W-1:0] slots_free;
  logic                        unit_alloc;
  logic                        unit_alloc_r;
  logic                        room_r;

  // A row group, or an accumulator burst, is only started with its image
  // buffer slots reserved, so nothing behind the adder ever stalls
  assign unit_start = write_back_r ? (quad_col[WORD_W-1:0] == '0) : (quad_col == '0);
  assign quad_ready = (state_r == COMP_RUN) && !stop && (!read_en_r || rd_beat_valid) &&
                      (!unit_start || (room_r && !unit_alloc_r));
  assign quad_fire = quad_valid && quad_ready;
  assign unit_alloc = quad_fire && unit_start && (unit_slots_r != '0);

  // The room is compared a cycle ahead, because the free count and the
  // compare do not fit the cycle of the wide row and read-beat enables. Freed
  // slots are then seen a cycle late, which only understates the room, and a
  // unit that would start in the cycle after an allocation waits for the
  // count to take that allocation in.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      room_r       <= 1'b0;
      unit_alloc_r <= 1'b0;
    end else begin
      room_r       <= (slots_free >= IBUF_SLOT_CNT_W'(unit_slots_r));
      unit_alloc_r <= unit_alloc;
    end
  end
  assign rd_pop = quad_fire && read_en_r;

  rdg_comp_quad #(
      .NUM_LANES(NUM_LANES)
  ) u_quad (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_flush     (i_flush),
      .i_enable    ((state_r == COMP_RUN) && !stop),
      .i_quads     (quads),
      .i_valid     (i_valid),
      .o_ready     (o_ready),
      .i_data      (i_data),
      .i_strip     (i_strip),
      .i_line      (i_line),
      .i_pos       (i_pos),
      .i_last      (i_last),
      .o_quad_valid(quad_valid),
      .i_quad_ready(quad_ready),
      .o_quad      (quad),
      .o_col       (quad_col),
      .o_done      (quads_done)
  );

  // ===========================================================================
  // Accumulation
  // ===========================================================================
  // The row beat and its accumulator beat are registered before the adder,
  // so the adder does not share its cycle with the engine's output path.
  // The first angle adds to zero and so never saturates.
  quad_t     quad_r;
  acc_beat_t acc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      take_r <= 1'b0;
    end else begin
      take_r <= quad_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (quad_fire) begin
      quad_r <= quad;
      acc_r  <= read_en_r ? rd_beat : '0;
    end
  end

  // The 33-bit sum is split at bit 16. The low halves are added first, and
  // the upper half of the accumulator then only moves by -1, 0 or +1.
  typedef logic [SAMPLE_W-1:0] half_t;
  typedef logic signed [ACC_W-SAMPLE_W:0] upper_t;

  half_t     [2*QUAD_ROWS-1:0] low_r;
  logic      [2*QUAD_ROWS-1:0] carry_r;
  logic      [2*QUAD_ROWS-1:0] sign_r;
  half_t     [2*QUAD_ROWS-1:0] upper_r;
  acc_beat_t                   sum;
  acc_beat_t                   sum_r;
  logic      [2*QUAD_ROWS-1:0] clips;
  logic      [2*QUAD_ROWS-1:0] clips_r;
  acc_t      [2*QUAD_ROWS-1:0] acc_parts;
  sample_t   [2*QUAD_ROWS-1:0] quad_parts;

  always_comb begin
    for (int row = 0; row < QUAD_ROWS; row++) begin
      acc_parts[2*row]    = acc_r[row].re;
      acc_parts[2*row+1]  = acc_r[row].im;
      quad_parts[2*row]   = quad_r[row].re;
      quad_parts[2*row+1] = quad_r[row].im;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_r) begin
      for (int part = 0; part < 2 * QUAD_ROWS; part++) begin
        {carry_r[part], low_r[part]} <= {1'b0, acc_parts[part][SAMPLE_W-1:0]} +
                                         {1'b0, half_t'(quad_parts[part])};
        sign_r[part] <= quad_parts[part][SAMPLE_W-1];
        upper_r[part] <= acc_parts[part][ACC_W-1:SAMPLE_W];
      end
    end
  end

  always_comb begin
    wide_t  total;
    upper_t upper;
    for (int part = 0; part < 2 * QUAD_ROWS; part++) begin
      upper = upper_t'($signed(upper_r[part])) + upper_t'($signed({1'b0, carry_r[part]})) -
          upper_t'($signed({1'b0, sign_r[part]}));
      total = {upper, low_r[part]};
      clips[part] = acc_clips(total);
      if (part % 2 == 0) begin
        sum[part/2].re = sat_acc(total);
      end else begin
        sum[part/2].im = sat_acc(total);
      end
    end
  end

  // The count of clipped parts follows the sum by one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      total_valid_r    <= 1'b0;
      add_valid_r      <= 1'b0;
      clips_r          <= '0;
      o_comp_sat_count <= '0;
    end else begin
      total_valid_r    <= take_r;
      add_valid_r      <= total_valid_r;
      clips_r          <= total_valid_r ? clips : '0;
      o_comp_sat_count <= SAT_COUNT_W'($countones(clips_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (total_valid_r) begin
      sum_r <= sum;
    end
  end

  // ===========================================================================
  // Accumulator write-back
  // ===========================================================================
  logic [IBUF_ADDR_W-1:0] back_addr_r;
  logic                   back_write;

  assign back_write = add_valid_r && write_back_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      back_addr_r <= '0;
    end else if (back_write) begin
      back_addr_r <= back_addr_r + 1'b1;
    end
  end

  // ===========================================================================
  // Detection
  // ===========================================================================
  // The frame registers are stable for the pass. The complex shift is
  // registered here and each detector registers its own gain and range, so
  // the range multiply and the complex shift start from nearby flip-flops.
  logic [CPLX_SHIFT_W-1:0] cplx_shift_r;

  always_ff @(posedge i_clk) begin
    cplx_shift_r <= i_cplx_shift;
  end

  logic        [QUAD_ROWS-1:0] det_valid;
  logic        [QUAD_ROWS-1:0] det_sat;
  pixel_quad_t                 det_pixels;

  for (genvar row = 0; row < QUAD_ROWS; row++) begin : g_detect
    rdg_detect u_detect (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_gain (i_det_gain),
        .i_range(i_det_range),
        .i_valid(add_valid_r && bmode_en_r),
        .i_data (sum_r[row]),
        .o_valid(det_valid[row]),
        .o_pixel(det_pixels[row]),
        .o_sat  (det_sat[row])
    );
  end

  // ===========================================================================
  // Complex image
  // ===========================================================================
  // Each part is rounded half up at the shift and saturated to 16 bits. The
  // rounding shift by k is taken as a shift by k - 1, an increment and a
  // shift by one, so no full adder sits in the path.
  typedef logic signed [ACC_W+1:0] part_t;

  part_t [  QUAD_ROWS-1:0][1:0] part_r;
  wide_t [  QUAD_ROWS-1:0][1:0] rounded_r;
  logic                         part_valid_r;
  logic                         round_valid_r;
  quad_t                        cplx_pixels_r;
  logic                         cplx_valid_r;
  logic  [SAT_COUNT_W-1:0]      cplx_sat_r;
  logic  [SAT_COUNT_W-1:0]      cplx_clips;

  function automatic part_t pre_shift(input acc_t value, input logic [CPLX_SHIFT_W-1:0] shift);
    if (shift == '0) begin
      return part_t'(value) <<< 1;
    end
    return part_t'(value) >>> (shift - 1'b1);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < QUAD_ROWS; row++) begin
      part_r[row][0] <= pre_shift(sum_r[row].re, cplx_shift_r);
      part_r[row][1] <= pre_shift(sum_r[row].im, cplx_shift_r);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < QUAD_ROWS; row++) begin
      for (int part = 0; part < 2; part++) begin
        rounded_r[row][part] <= wide_t'((part_r[row][part] + part_t'(1)) >>> 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int row = 0; row < QUAD_ROWS; row++) begin
      cplx_pixels_r[row].re <= sat_sample(rounded_r[row][0]);
      cplx_pixels_r[row].im <= sat_sample(rounded_r[row][1]);
    end
  end

  always_comb begin
    cplx_clips = '0;
    for (int row = 0; row < QUAD_ROWS; row++) begin
      cplx_clips = cplx_clips + SAT_COUNT_W'(sample_clips(rounded_r[row][0])) +
          SAT_COUNT_W'(sample_clips(rounded_r[row][1]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      part_valid_r  <= 1'b0;
      round_valid_r <= 1'b0;
      cplx_valid_r  <= 1'b0;
      cplx_sat_r    <= '0;
    end else begin
      part_valid_r  <= add_valid_r && cplx_en_r;
      round_valid_r <= part_valid_r;
      cplx_valid_r  <= round_valid_r;
      cplx_sat_r    <= round_valid_r ? cplx_clips : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_det_sat_count <= '0;
    end else begin
      o_det_sat_count <= cplx_sat_r + SAT_COUNT_W'($countones(det_sat));
    end
  end

  // ===========================================================================
  // Image buffer and writes
  // ===========================================================================
  logic                    pack_wr_en;
  logic  [IBUF_ADDR_W-1:0] pack_wr_addr;
  logic  [ AXI_DATA_W-1:0] pack_wr_data;
  logic                    pack_complete;
  unit_t                   pack_complete_slots;

  rdg_comp_pack u_pack (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_flush         (i_flush),
      .i_cplx_en       (i_last_angle && i_cplx_en),
      .i_bmode_en      (i_last_angle && i_bmode_en),
      .i_cplx_valid    (cplx_valid_r),
      .i_cplx          (cplx_pixels_r),
      .i_bmode_valid   (det_valid[0]),
      .i_bmode         (det_pixels),
      .o_wr_en         (pack_wr_en),
      .o_wr_addr       (pack_wr_addr),
      .o_wr_data       (pack_wr_data),
      .o_complete      (pack_complete),
      .o_complete_slots(pack_complete_slots)
  );

  rdg_comp_wr u_wr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_flush(i_flush),
      .i_stop(stop),
      .i_mode(wr_mode),
      .i_cplx_en(i_cplx_en),
      .i_bmode_en(i_bmode_en),
      .i_accum_base(i_accum_base),
      .i_cplx_base(i_cplx_base),
      .i_bmode_base(i_bmode_base),
      .i_rows(i_rows),
      .o_quiet(wr_quiet),
      .o_done(wr_done),
      .o_err(wr_err),
      .o_err_resp(wr_err_resp),
      .o_free(slots_free),
      .i_alloc(unit_alloc),
      .i_alloc_slots(unit_slots_r),
      .i_wr_en(write_back_r ? back_write : pack_wr_en),
      .i_wr_addr(write_back_r ? back_addr_r : pack_wr_addr),
      .i_wr_data(write_back_r ? AXI_DATA_W'(sum_r) : pack_wr_data),
      .i_complete(write_back_r ? (back_write && (back_addr_r[WORD_W-1:0] == '1)) : pack_complete),
      .i_complete_slots(write_back_r ? unit_t'(1) : pack_complete_slots),
      .o_aw_valid(o_aw_valid),
      .o_aw(o_aw),
      .i_aw_ready(i_aw_ready),
      .o_w_valid(o_w_valid),
      .o_w(o_w),
      .i_w_ready(i_w_ready),
      .i_b_valid(i_b_valid),
      .i_b(i_b)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == COMP_IDLE))
  else $error("%m: start while a pass runs");

  a_rows_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> (i_rows >= LEN_W'(REC_LEN_MIN)) && (i_rows <= LEN_W'(REC_LEN_MAX)) &&
                  ((i_rows & (i_rows - 1'b1)) == '0))
  else $error("%m: %0d rows is not a power of two from 64 to 1024", i_rows);

  a_config_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == COMP_RUN) |-> $stable(
      {
        i_first_angle,
        i_last_angle,
        i_bmode_en,
        i_cplx_en,
        i_rows,
        i_det_gain,
        i_det_range,
        i_cplx_shift
      }
  ))
  else $error("%m: configuration changed during the pass");

  a_stream_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && !o_ready && (state_r == COMP_RUN) && !i_flush) |=> i_valid)
  else $error("%m: beat withdrawn before it was taken");

  a_no_read_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r == COMP_RUN) && !read_en_r) |-> !o_ar_valid)
  else $error("%m: accumulator read in a first angle");

  a_lanes_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (det_valid == '0) || (det_valid == '1))
  else $error("%m: detector lanes out of step");

  a_done_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> rd_quiet && wr_quiet && !take_r && !total_valid_r && !add_valid_r)
  else $error("%m: pass done with traffic outstanding");
`endif

endmodule
