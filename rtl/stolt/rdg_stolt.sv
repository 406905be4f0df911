// =============================================================================
// rdg_stolt.sv : Stolt interpolator of pass 3
// =============================================================================

module rdg_stolt
  import rdg_pkg::*;
  import rdg_stolt_pkg::*;
#(
    parameter  int NUM_LANES      = 4,
    parameter  int FFT_MAX_LOG2   = 10,
    parameter  int ITER_PER_STAGE = 1,
    parameter  bit SINC_EN        = 1'b1,
    localparam int SAT_W          = $clog2(2 * NUM_LANES + 1)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Pass control
    input  logic                            i_start,
    // The steering fields of the shared constants are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_const_t                      i_const,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            i_sinc,
    input  logic                            i_flush,
    output logic                            o_done,
    // Element stream in, an even and an odd row per lane
    input  logic                            i_valid,
    output logic                            o_ready,
    input  cplx16_t    [NUM_LANES-1:0][1:0] i_data,
    input  logic       [  STRIP_W-1:0]      i_strip,
    input  logic       [   LINE_W-1:0]      i_line,
    input  logic       [    POS_W-1:0]      i_pos,
    input  logic                            i_last,
    // Element stream out
    output logic                            o_valid,
    input  logic                            i_ready,
    output cplx16_t    [NUM_LANES-1:0]      o_data,
    output logic       [  STRIP_W-1:0]      o_strip,
    output logic       [   LINE_W-1:0]      o_line,
    output logic       [    POS_W-1:0]      o_pos,
    output logic                            o_last,
    output logic       [    SAT_W-1:0]      o_sat_inc,
    // Shared reciprocal
    input  logic                            i_share_valid,
    input  logic       [   MANT_W-1:0]      i_share_mant,
    output logic                            o_share_valid,
    output logic       [  RECIP_W-1:0]      o_share_recip
);

  localparam int LINE_SLOTS = LINES_IN_FLIGHT / NUM_LANES;
  localparam int LINE_SLOT_W = $clog2(LINE_SLOTS);
  localparam int STRIPS = LAT_SIZE / LINES_IN_FLIGHT;
  localparam int STRIP_CNT_W = $clog2(STRIPS + 1);
  localparam int RECIP_STAGES = (RECIP_W + ITER_PER_STAGE - 1) / ITER_PER_STAGE;
  localparam int ST_RD = stolt_read_stage(ITER_PER_STAGE);
  localparam int ST_OUT = stolt_out_stage(ITER_PER_STAGE);
  localparam int ST_FS = stolt_fs_stage(ITER_PER_STAGE);
  localparam int FO_SQ_W = NUM_W - 8;
  localparam int SLOPE_W = 51;
  localparam int SLOPE_SHIFT = 29;
  localparam int SLOPE_HIGH_W = SLOPE_W - SLOPE_SHIFT;
  localparam int BAND_W = FFT_MAX_LOG2 + 2;
  localparam int META_W = 3 + POS_W + LINE_SLOT_W + 2;
  localparam int FIFO_DEPTH = 4;
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int ELEM_W = NUM_LANES * 2 * SAMPLE_W;
  localparam int FIFO_W = ELEM_W + META_W + SAT_W;
  localparam int FLOOR_MARGIN = 2;
  localparam int TAG_W = LOAD_STRIP_W + POS_W + LINE_SLOT_W;
  localparam logic [STRIP_CNT_W-1:0] END_STRIP = STRIP_CNT_W'(STRIPS);

  // ---------------------------------------------------------------------------
  // Pass state
  // ---------------------------------------------------------------------------
  logic                     active_r;
  // The steering fields of the shared constants are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  job_const_t               const_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     sinc_r;
  logic       [  POS_W-1:0] last_pos;
  logic       [ BAND_W-2:0] band_start_r;
  logic       [ BAND_W-2:0] band_last_r;
  logic       [  POS_W-1:0] load_last_pos;
  logic                     en_up;
  logic                     en_down;
  logic                     wait_load;
  logic                     reload_wait;
  logic                     prefetch;
  logic       [COUNT_W-1:0] fifo_count;
  logic                     fifo_empty;
  logic                     fifo_full;
  logic                     pop;
  logic                     pop_end;
  logic                     out_pass_end;

  // The upstream stages hold for the column load and for the prefetch of a
  // sinc reload, while the downstream stages drain with bubbles.
  assign last_pos      = POS_W'((1 << const_r.log2_n) - 1);
  assign load_last_pos = POS_W'(band_last_r >> 1);
  assign en_down       = (fifo_count < COUNT_W'(FIFO_DEPTH - 1));
  assign en_up         = en_down && !wait_load && !reload_wait;
  assign prefetch      = en_down && !wait_load && reload_wait;
  assign pop           = o_valid && i_ready;
  assign pop_end       = pop && out_pass_end;

  // The constants are held for the pass, so that no arithmetic path starts at
  // a port. The band rows are taken modulo 2^11, where they are exact.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      const_r <= i_const;
      sinc_r  <= i_sinc && SINC_EN;
    end
  end

  always_ff @(posedge i_clk) begin
    band_start_r <= (BAND_W - 1)'(const_r.row_lo) + (BAND_W - 1)'(1 << (const_r.log2_n - 1));
    band_last_r  <= (BAND_W - 1)'(const_r.row_hi - const_r.row_lo);
  end

  // The pass ends when its last output beat has left and every input beat has
  // been loaded. Columns with no valid bin never wait for their samples, so the
  // output can finish while the input still arrives.
  logic                 out_end_r;
  logic                 load_end;
  logic                 pass_end;
  logic [NUM_LANES-1:0] lane_idle;

  assign pass_end = active_r && (out_end_r || pop_end) && load_end && (&lane_idle);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r  <= 1'b0;
      out_end_r <= 1'b0;
      o_done    <= 1'b0;
    end else begin
      o_done <= pass_end && !i_start;
      if (i_start) begin
        active_r  <= 1'b1;
        out_end_r <= 1'b0;
      end else if (pass_end) begin
        active_r  <= 1'b0;
        out_end_r <= 1'b0;
      end else if (pop_end) begin
        out_end_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Column load
  // ---------------------------------------------------------------------------
  logic [STRIP_CNT_W-1:0] ld_strip_r;
  logic [      POS_W-1:0] ld_pos_r;
  logic [LINE_SLOT_W-1:0] ld_slot_r;
  logic [STRIP_CNT_W-1:0] rd_strip_r;
  logic [      POS_W-1:0] rd_pos_r;
  logic [        POS_W:0] ld_floor;
  logic                   load_free;
  logic                   beat;
  logic [ LOAD_BANKS-1:0] lane_full  [NUM_LANES];
  logic [ LOAD_BANKS-1:0] load_full;
  logic [      TAG_W-1:0] load_tag;

  // A position of the next strip is free once every later read of the current
  // strip lies above it. A strip whose reads have all been issued is free.
  assign ld_floor = (POS_W + 1)'(ld_pos_r) + (POS_W + 1)'(band_start_r >> 1)
      + (POS_W + 1)'(FLOOR_MARGIN);
  assign load_free = (ld_strip_r <= rd_strip_r)
      || ((ld_strip_r == rd_strip_r + STRIP_CNT_W'(1)) && (ld_floor < (POS_W + 1)'(rd_pos_r)));
  assign load_end = (ld_strip_r == END_STRIP);
  assign load_tag = {ld_strip_r, ld_pos_r, ld_slot_r};

  // A beat goes to bank (position + slot) mod 4 in every lane, and waits for
  // room in that bank's load queue in all of them
  always_comb begin
    load_full = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      load_full = load_full | lane_full[l];
    end
  end

  assign o_ready = active_r && !load_end && load_free && !load_full[$clog2(
      LOAD_BANKS
  )'(ld_pos_r+POS_W'(ld_slot_r))];
  assign beat = i_valid && o_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      ld_strip_r <= '0;
      ld_pos_r   <= '0;
      ld_slot_r  <= '0;
    end else if (beat) begin
      ld_slot_r <= ld_slot_r + LINE_SLOT_W'(1);
      if (ld_slot_r == LINE_SLOT_W'(LINE_SLOTS - 1)) begin
        if (ld_pos_r == load_last_pos) begin
          ld_pos_r   <= '0;
          ld_strip_r <= ld_strip_r + STRIP_CNT_W'(1);
        end else begin
          ld_pos_r <= ld_pos_r + POS_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  logic [STRIP_CNT_W-1:0] is_strip_r;
  logic [      POS_W-1:0] is_pos_r;
  logic [LINE_SLOT_W-1:0] is_slot_r;
  logic                   issue;
  logic                   is_last_strip;
  logic                   is_last_pass;

  assign issue = en_up && active_r && (is_strip_r != END_STRIP);
  assign is_last_strip = (is_pos_r == last_pos) && (is_slot_r == LINE_SLOT_W'(LINE_SLOTS - 1));
  assign is_last_pass = is_last_strip && (is_strip_r == STRIP_CNT_W'(STRIPS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      is_strip_r <= '0;
      is_pos_r   <= '0;
      is_slot_r  <= '0;
    end else if (issue) begin
      is_slot_r <= is_slot_r + LINE_SLOT_W'(1);
      if (is_slot_r == LINE_SLOT_W'(LINE_SLOTS - 1)) begin
        if (is_pos_r == last_pos) begin
          is_pos_r   <= '0;
          is_strip_r <= is_strip_r + STRIP_CNT_W'(1);
        end else begin
          is_pos_r <= is_pos_r + POS_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shared terms Fo^2 and Fo CO
  // ---------------------------------------------------------------------------
  logic signed [ FBASE_W-1:0] fo1_r;
  logic        [  META_W-1:0] meta1_r;
  // Fo^2 is below 2^39 for every position of a supported job
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [FBASE_W+19:0] fo_sq;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [   DEN_W-1:0] fo_co;

  always_ff @(posedge i_clk) begin
    if (en_up) begin
      fo1_r   <= const_r.f_base + (FBASE_W'(is_pos_r) <<< 8);
      meta1_r <= {is_strip_r[2:0], is_pos_r, is_slot_r, is_last_strip, is_last_pass};
    end
  end

  rdg_mac #(
      .A_W  (FBASE_W),
      .B_W  (FBASE_W),
      .OUT_W(FBASE_W + 20),
      .SLICE(8),
      .CHUNK(21)
  ) u_fo_sq (
      .i_clk(i_clk),
      .i_en (en_up),
      .i_a  (fo1_r),
      .i_b  (fo1_r),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  ('0),
      .o_sum(fo_sq)
  );

  rdg_mac #(
      .A_W  (FBASE_W),
      .B_W  (CO_W + 1),
      .OUT_W(DEN_W),
      .SLICE(10),
      .CHUNK(24)
  ) u_fo_co (
      .i_clk(i_clk),
      .i_en (en_up),
      .i_a  (fo1_r),
      .i_b  ($signed({1'b0, const_r.co})),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  ('0),
      .o_sum(fo_co)
  );

  // ---------------------------------------------------------------------------
  // Control pipeline
  // ---------------------------------------------------------------------------
  logic              v1_r;
  logic              v_pre;
  logic [META_W-1:0] meta_pre;
  logic              v_rd_r;
  logic [META_W-1:0] meta_rd_r;
  logic              v_out;
  logic [META_W-1:0] meta_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      v1_r <= 1'b0;
    end else if (en_up) begin
      v1_r <= issue;
    end
  end

  rdg_en_delay #(
      .WIDTH(1),
      .DEPTH(ST_RD - 2),
      .RESET(1'b1)
  ) u_v_pre_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_en   (en_up),
      .i_data (v1_r),
      .o_data (v_pre)
  );

  // The position is taken from the control pipeline two stages ahead of the
  // quotient, where the lanes need 2^29 Fo - CO as the addend of their slope.
  // Every lane sees the same Fo, so the term is formed here once.
  logic        [ META_W-1:0] meta_slope;
  logic signed [FBASE_W-1:0] fo_slope_r;
  logic signed [SLOPE_W-1:0] slope_base_r;
  logic signed [     CO_W:0] neg_co_r;
  logic        [SLOPE_SHIFT-1:0] co_low;

  // CO lies below 2^SLOPE_SHIFT, so 2^29 Fo - CO is Fo less a borrow above
  // the low bits of -CO. Formed that way it needs no subtract over the full
  // width, which synthesis built as one ripple chain 1.7 ns over the clock.
  assign co_low = SLOPE_SHIFT'(const_r.co);

  rdg_en_delay #(
      .WIDTH(META_W),
      .DEPTH(ST_FS - 3)
  ) u_meta_slope_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (en_up),
      .i_data (meta1_r),
      .o_data (meta_slope)
  );

  rdg_en_delay #(
      .WIDTH(META_W),
      .DEPTH(ST_RD - ST_FS + 1)
  ) u_meta_pre_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (en_up),
      .i_data (meta_slope),
      .o_data (meta_pre)
  );

  always_ff @(posedge i_clk) begin
    if (en_up) begin
      fo_slope_r   <= const_r.f_base + (FBASE_W'(meta_slope[2+LINE_SLOT_W+:POS_W]) <<< 8);
      slope_base_r <= {SLOPE_HIGH_W'(fo_slope_r) - SLOPE_HIGH_W'(co_low != '0), -co_low};
    end
  end

  always_ff @(posedge i_clk) begin
    neg_co_r <= -$signed({1'b0, const_r.co});
  end

  if (CO_W > SLOPE_SHIFT || FBASE_W > SLOPE_HIGH_W) begin : g_bad_slope
    $error("rdg_stolt: CO and Fo must fit the two parts of the slope addend");
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      v_rd_r <= 1'b0;
    end else if (en_up) begin
      v_rd_r <= v_pre;
    end
  end

  always_ff @(posedge i_clk) begin
    if (en_up) begin
      meta_rd_r <= meta_pre;
    end
  end

  // A read stage that holds sends bubbles down
  rdg_en_delay #(
      .WIDTH(1),
      .DEPTH(ST_OUT - ST_RD),
      .RESET(1'b1)
  ) u_v_out_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_en   (en_down),
      .i_data (v_rd_r && en_up),
      .o_data (v_out)
  );

  rdg_en_delay #(
      .WIDTH(META_W),
      .DEPTH(ST_OUT - ST_RD)
  ) u_meta_out_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (en_down),
      .i_data (meta_rd_r),
      .o_data (meta_out)
  );

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------
  logic [      POS_W-1:0] pos_pre;
  logic [LINE_SLOT_W-1:0] slot_pre;
  logic [            2:0] strip_rd;
  logic [      POS_W-1:0] pos_rd;
  logic [LINE_SLOT_W-1:0] slot_rd;
  logic                   last_strip_rd;
  // The pass end travels to the output FIFO and is not needed here
  logic [            2:0] strip_pre;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   last_strip_pre;
  logic                   last_pass_pre;
  logic                   last_pass_rd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  NUM_LANES-1:0] lane_valid_pre;
  logic [      POS_W-1:0] lane_need_pre   [NUM_LANES];
  logic [  NUM_LANES-1:0] lane_valid_rd;
  logic [  NUM_LANES-1:0] lane_reload_rd;
  logic [      POS_W-1:0] lane_need_pos   [NUM_LANES];
  logic [      TAG_W-1:0] lane_front      [NUM_LANES];
  logic                   prefetch_done_r;
  logic                   wait_load_r;

  assign {strip_pre, pos_pre, slot_pre, last_strip_pre, last_pass_pre} = meta_pre;
  assign {strip_rd, pos_rd, slot_rd, last_strip_rd, last_pass_rd} = meta_rd_r;

  // The load wait is decided a cycle ahead for the token that will sit in the
  // read stage, from the oldest beat that each lane has not yet written, which
  // can only have advanced since, so the read enables and the upstream enable
  // start at registers.
  logic                   next_v;
  logic [            2:0] next_strip;
  logic [LINE_SLOT_W-1:0] next_slot;
  logic                   wait_load_nxt;

  assign next_v     = en_up ? v_pre : v_rd_r;
  assign next_strip = en_up ? strip_pre : strip_rd;
  assign next_slot  = en_up ? slot_pre : slot_rd;

  always_comb begin
    wait_load_nxt = 1'b0;
    for (int l = 0; l < NUM_LANES; l++) begin
      logic             next_valid;
      logic [POS_W-1:0] next_need;
      next_valid = en_up ? lane_valid_pre[l] : lane_valid_rd[l];
      next_need  = en_up ? lane_need_pre[l] : lane_need_pos[l];
      if (next_v && next_valid && (lane_front[l] <= {1'b0, next_strip, next_need, next_slot})) begin
        wait_load_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wait_load_r <= 1'b0;
    end else begin
      wait_load_r <= wait_load_nxt;
    end
  end

  assign wait_load   = wait_load_r;

  assign reload_wait = v_rd_r && (|lane_reload_rd) && !prefetch_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      prefetch_done_r <= 1'b0;
    end else if (en_up) begin
      prefetch_done_r <= 1'b0;
    end else if (prefetch) begin
      prefetch_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      rd_strip_r <= '0;
      rd_pos_r   <= '0;
    end else if (en_up && v_rd_r) begin
      if (last_strip_rd) begin
        rd_strip_r <= {1'b0, strip_rd} + STRIP_CNT_W'(1);
        rd_pos_r   <= '0;
      end else begin
        rd_pos_r <= pos_rd;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shared request register
  // ---------------------------------------------------------------------------
  logic              share_req_r;
  logic [MANT_W-1:0] share_mant_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      share_req_r <= 1'b0;
    end else begin
      share_req_r <= i_share_valid && !active_r;
    end
  end

  always_ff @(posedge i_clk) begin
    share_mant_r <= i_share_mant;
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  cplx16_t [NUM_LANES-1:0]      lane_data;
  logic    [NUM_LANES-1:0][1:0] lane_sat;
  // Only lane 0 serves the shared reciprocal
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [  RECIP_W-1:0]      lane_recip[NUM_LANES];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    rdg_stolt_lane #(
        .NUM_LANES     (NUM_LANES),
        .FFT_MAX_LOG2  (FFT_MAX_LOG2),
        .LANE          (l),
        .ITER_PER_STAGE(ITER_PER_STAGE),
        .SINC_EN       (SINC_EN)
    ) u_lane (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_flush       (i_flush),
        .i_en_up       (en_up),
        .i_en_down     (en_down),
        .i_bq          (const_r.bq),
        .i_sq          (const_r.sq),
        .i_neg_co      (neg_co_r),
        .i_f_base      (const_r.f_base),
        .i_rstep       (const_r.rstep),
        .i_band_start  (band_start_r),
        .i_band_last   (band_last_r),
        .i_sinc        (sinc_r),
        .i_strip1      (meta1_r[META_W-1-:3]),
        .i_slot1       (meta1_r[2+:LINE_SLOT_W]),
        .i_fo_sq       (FO_SQ_W'(fo_sq)),
        .i_fo_co       (fo_co),
        .i_slope_base  (slope_base_r),
        .i_slot_pre    (slot_pre),
        .i_first_pre   (pos_pre == '0),
        .i_v_rd        (v_rd_r),
        .i_pos_rd      (pos_rd),
        .i_prefetch    (prefetch),
        .o_valid_pre   (lane_valid_pre[l]),
        .o_need_pos_pre(lane_need_pre[l]),
        .o_valid_rd    (lane_valid_rd[l]),
        .o_reload_rd   (lane_reload_rd[l]),
        .o_need_pos    (lane_need_pos[l]),
        .i_wr_en       (beat),
        .i_wr_pos      (ld_pos_r),
        .i_wr_slot     (ld_slot_r),
        .i_wr_data     (i_data[l]),
        .i_wr_tag      (load_tag),
        .o_wr_front    (lane_front[l]),
        .o_wr_full     (lane_full[l]),
        .o_wr_idle     (lane_idle[l]),
        .i_share_sel   ((l == 0) && !active_r),
        .i_share_mant  (share_mant_r),
        .o_recip       (lane_recip[l]),
        .o_data        (lane_data[l]),
        .o_sat_count   (lane_sat[l])
    );
  end

  rdg_en_delay #(
      .WIDTH(1),
      .DEPTH(RECIP_STAGES),
      .RESET(1'b1)
  ) u_share_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (en_up),
      .i_data (share_req_r),
      .o_data (o_share_valid)
  );

  assign o_share_recip = lane_recip[0];

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  logic [      SAT_W-1:0] push_sat;
  logic [      SAT_W-1:0] out_sat;
  logic [            2:0] out_strip;
  logic [      POS_W-1:0] out_pos;
  logic [LINE_SLOT_W-1:0] out_slot;
  logic                   out_last;

  always_comb begin
    push_sat = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      push_sat = push_sat + SAT_W'(lane_sat[l]);
    end
  end

  rdg_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_push (en_down && v_out),
      .i_wdata({push_sat, lane_data, meta_out}),
      .o_full (fifo_full),
      .i_pop  (pop),
      .o_rdata({out_sat, o_data, out_strip, out_pos, out_slot, out_last, out_pass_end}),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  assign o_valid   = !fifo_empty;
  assign o_strip   = STRIP_W'(out_strip);
  assign o_line    = LINE_W'(32'(out_slot) * NUM_LANES);
  assign o_pos     = out_pos;
  assign o_last    = out_last;
  assign o_sat_inc = pop ? out_sat : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (en_down && v_out) |-> !fifo_full);

  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat |-> ((i_pos == ld_pos_r) && (i_line == LINE_W'(32'(ld_slot_r) * NUM_LANES))
      && (i_strip == STRIP_W'(ld_strip_r)) && (i_last == ((ld_pos_r == load_last_pos)
      && (ld_slot_r == LINE_SLOT_W'(LINE_SLOTS - 1))))));

  a_load_behind_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat |-> (ld_strip_r <= rd_strip_r + STRIP_CNT_W'(1)));

  a_done_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) o_done |-> load_end);

  a_share_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_share_valid |-> !active_r);

  a_prefetch_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      prefetch |=> (prefetch_done_r || en_up || !v_rd_r));

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (o_valid && !i_ready && !i_flush) |=> (o_valid && $stable(
      o_data
  ) && $stable(
      o_pos
  )));
`endif

endmodule
