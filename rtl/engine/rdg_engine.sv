// =============================================================================
// rdg_engine.sv : migration engine datapath and per-pass routing
// =============================================================================

module rdg_engine
  import rdg_pkg::*;
  import rdg_engine_pkg::*;
#(
    parameter  int NUM_LANES    = 4,
    parameter  int FFT_MAX_LOG2 = 10,
    parameter  bit HEALTH_EN    = 1'b0,
    parameter  bit SINC_EN      = 1'b0,
    localparam int MANT_W       = rdg_stolt_pkg::MANT_W,
    localparam int RECIP_W      = rdg_stolt_pkg::RECIP_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pass control
    input  logic                            i_start,
    input  logic                            i_flush,
    input  logic                            i_stop,
    input  engine_cfg_t                     i_cfg,
    input  rdg_stolt_pkg::job_const_t       i_const,
    input  exp_t                            i_out_exp,
    output logic                            o_pass_done,
    output logic                            o_rd_done,
    output logic                            o_idle,
    output logic                            o_err,
    output logic                      [1:0] o_err_resp,
    output rdg_reg_pkg::sat_counts_t        o_sat,

    // Tiled DMA read client
    output logic    o_ar_valid,
    output axi_ax_t o_ar,
    input  logic    i_ar_ready,
    input  logic    i_r_valid,
    input  axi_r_t  i_r,

    // Tiled DMA write client
    output logic    o_aw_valid,
    output axi_ax_t o_aw,
    input  logic    i_aw_ready,
    output logic    o_w_valid,
    output axi_w_t  o_w,
    input  logic    i_w_ready,
    input  logic    i_b_valid,
    input  axi_b_t  i_b,

    // Pass-4 rows to the compounder
    output logic                    o_row_valid,
    input  logic                    i_row_ready,
    output cplx16_t [NUM_LANES-1:0] o_row_data,
    output logic    [  STRIP_W-1:0] o_row_strip,
    output logic    [   LINE_W-1:0] o_row_line,
    output logic    [    POS_W-1:0] o_row_pos,
    output logic                    o_row_last,

    // Shared reciprocal of the Stolt interpolator
    input  logic               i_rcp_valid,
    input  logic [ MANT_W-1:0] i_rcp_mant,
    output logic               o_rcp_valid,
    output logic [RECIP_W-1:0] o_rcp_recip
);

  localparam int UNIT_SAT_W = $clog2(2 * NUM_LANES + 1);
  localparam int SAT_INC_W = rdg_reg_pkg::SAT_INC_W;

  typedef cplx16_t [NUM_LANES-1:0] lanes_t;
  typedef cplx16_t [NUM_LANES-1:0][rdg_dma_pkg::PAIR-1:0] pair_lanes_t;

  // ===========================================================================
  // Pass selection and starts
  // ===========================================================================
  // The aligner starts one cycle ahead of the other units, because the FFT
  // engine samples the common exponent that the aligner sets at its start.
  logic is_p1_r;
  logic is_p2_r;
  logic is_p3_r;
  logic is_p4_r;
  logic start_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      is_p1_r      <= 1'b0;
      is_p2_r      <= 1'b0;
      is_p3_r      <= 1'b0;
      is_p4_r      <= 1'b0;
      start_late_r <= 1'b0;
    end else begin
      is_p1_r      <= (i_cfg.pass == PASS_AXIAL);
      is_p2_r      <= (i_cfg.pass == PASS_LATERAL);
      is_p3_r      <= (i_cfg.pass == PASS_STOLT);
      is_p4_r      <= (i_cfg.pass == PASS_INV_LAT);
      start_late_r <= i_start && !i_flush;
    end
  end

  // ===========================================================================
  // Stream signals
  // ===========================================================================
  // Read side, two elements per lane in pass 3
  logic              rd_valid;
  logic              rd_ready;
  pair_lanes_t       rd_data;
  beat_tag_t         rd_tag;
  // Aligner out
  logic              al_valid;
  logic              al_ready;
  lanes_t            al_data;
  beat_tag_t         al_tag;
  // Channel mask out
  logic              mk_in_ready;
  logic              mk_valid;
  logic              mk_ready;
  lanes_t            mk_data;
  beat_tag_t         mk_tag;
  // Stolt out
  logic              st_valid;
  logic              st_ready;
  lanes_t            st_data;
  beat_tag_t         st_tag;
  // Steering in and out
  logic              sr_in_valid;
  logic              sr_in_ready;
  lanes_t            sr_in_data;
  beat_tag_t         sr_in_tag;
  logic              sr_valid;
  logic              sr_ready;
  lanes_t            sr_data;
  beat_tag_t         sr_tag;
  // FFT in and out
  logic              ff_in_valid;
  logic              ff_in_ready;
  lanes_t            ff_in_data;
  beat_tag_t         ff_in_tag;
  logic              ff_valid;
  logic              ff_ready;
  lanes_t            ff_data;
  beat_tag_t         ff_tag;
  // Sign stage in and out
  logic              sg_in_valid;
  logic              sg_in_ready;
  lanes_t            sg_in_data;
  beat_tag_t         sg_in_tag;
  logic              sg_valid;
  logic              sg_ready;
  lanes_t            sg_data;
  beat_tag_t         sg_tag;

  // ===========================================================================
  // Tiled DMA
  // ===========================================================================
  logic              rd_done;
  logic              rd_idle;
  logic              rd_err;
  logic        [1:0] rd_err_resp;
  logic              wr_done;
  logic              wr_idle;
  logic              wr_err;
  logic        [1:0] wr_err_resp;

  // An error on either side stops both; each side latches its stop
  rdg_dma_rd #(
      .NUM_LANES(NUM_LANES)
  ) u_dma_rd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_base    (i_cfg.rd_base),
      .i_rd_rows    (i_cfg.rd_rows),
      .i_rd_cols    (i_cfg.rd_cols),
      .i_rd_by_col  (i_cfg.rd_by_col),
      .i_rd_lines   (i_cfg.rd_lines),
      .i_rd_line_len(i_cfg.rd_line_len),
      .i_rd_pair    (i_cfg.rd_pair),
      .i_rd_pair_ofs(i_cfg.rd_pair_ofs),
      .i_rd_start   (start_late_r),
      .o_rd_done    (rd_done),
      .i_flush      (i_flush),
      .i_stop       (i_stop || wr_err),
      .o_idle       (rd_idle),
      .o_err        (rd_err),
      .o_err_resp   (rd_err_resp),
      .o_ar_valid   (o_ar_valid),
      .o_ar         (o_ar),
      .i_ar_ready   (i_ar_ready),
      .i_r_valid    (i_r_valid),
      .i_r          (i_r),
      .o_valid      (rd_valid),
      .i_ready      (rd_ready),
      .o_data       (rd_data),
      .o_strip      (rd_tag.strip),
      .o_line       (rd_tag.line),
      .o_pos        (rd_tag.pos),
      .o_last       (rd_tag.last)
  );

  rdg_dma_wr #(
      .NUM_LANES(NUM_LANES)
  ) u_dma_wr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_base (i_cfg.wr_base),
      .i_wr_rows (i_cfg.wr_rows),
      .i_wr_cols (i_cfg.wr_cols),
      .i_wr_split(i_cfg.wr_split),
      .i_wr_start(start_late_r && !is_p4_r),
      .o_wr_done (wr_done),
      .i_flush   (i_flush),
      .i_stop    (i_stop || rd_err),
      .o_idle    (wr_idle),
      .o_err     (wr_err),
      .o_err_resp(wr_err_resp),
      .i_valid   (sg_valid),
      .o_ready   (sg_ready),
      .i_data    (sg_data),
      .i_strip   (sg_tag.strip),
      .i_line    (sg_tag.line),
      .i_pos     (sg_tag.pos),
      .i_last    (sg_tag.last),
      .o_aw_valid(o_aw_valid),
      .o_aw      (o_aw),
      .i_aw_ready(i_aw_ready),
      .o_w_valid (o_w_valid),
      .o_w       (o_w),
      .i_w_ready (i_w_ready),
      .i_b_valid (i_b_valid),
      .i_b       (i_b)
  );

  // ===========================================================================
  // Input alignment
  // ===========================================================================
  rdg_fft_pkg::cplx16_pair_t al_in_lanes [NUM_LANES];
  rdg_fft_pkg::cplx16_pair_t al_out_lanes[NUM_LANES];
  logic    exp_valid;
  logic [GRID_W-1:0] exp_line;
  exp_t    exp_value;
  exp_t    align_exp;
  // The largest exponent of the running pass is for observation only
  /* verilator lint_off UNUSEDSIGNAL */
  exp_t    pass_exp_max;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [rdg_fft_pkg::ALIGN_SAT_W-1:0] fft_align_sat;
  logic [rdg_fft_pkg::SAT_COUNT_W-1:0] fft_sat;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      al_in_lanes[l] = rd_data[l];
      al_data[l]     = al_out_lanes[l][0];
    end
  end

  rdg_fft_align #(
      .NUM_LANES(NUM_LANES)
  ) u_align (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_flush       (i_flush),
      .i_pass        (i_cfg.pass),
      .i_lines       (rdg_fft_pkg::LINES_W'(i_cfg.lines)),
      .i_valid       (rd_valid),
      .o_ready       (rd_ready),
      .i_data        (al_in_lanes),
      .i_strip       (rd_tag.strip),
      .i_line        (rd_tag.line),
      .i_pos         (rd_tag.pos),
      .i_last        (rd_tag.last),
      .o_valid       (al_valid),
      .i_ready       (al_ready),
      .o_data        (al_out_lanes),
      .o_strip       (al_tag.strip),
      .o_line        (al_tag.line),
      .o_pos         (al_tag.pos),
      .o_last        (al_tag.last),
      .i_exp_valid   (exp_valid),
      .i_exp_line    (exp_line),
      .i_exp         (exp_value),
      .o_align_exp   (align_exp),
      .o_pass_exp_max(pass_exp_max)
  );

  // ===========================================================================
  // Channel mask (pass 2)
  // ===========================================================================
  rdg_ch_mask #(
      .NUM_LANES(NUM_LANES),
      .HEALTH_EN(HEALTH_EN)
  ) u_ch_mask (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (is_p2_r),
      .i_mask (i_cfg.ch_mask),
      .i_lines(i_cfg.lines),
      .i_flush(i_flush),
      .i_valid(al_valid && !is_p3_r),
      .o_ready(mk_in_ready),
      .i_data (al_data),
      .i_tag  (al_tag),
      .o_valid(mk_valid),
      .i_ready(mk_ready),
      .o_data (mk_data),
      .o_tag  (mk_tag)
  );

  // ===========================================================================
  // Stolt interpolator (pass 3)
  // ===========================================================================
  logic                          stolt_done;
  logic                          stolt_in_ready;
  logic    [UNIT_SAT_W-1:0]      stolt_sat;
  cplx16_t [ NUM_LANES-1:0][1:0] stolt_in_data;

  // Pass 3 bypasses the channel mask, because every lane carries an even and
  // an odd source row
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_stolt_in
    assign stolt_in_data[l] = al_out_lanes[l];
  end

  rdg_stolt #(
      .NUM_LANES   (NUM_LANES),
      .FFT_MAX_LOG2(FFT_MAX_LOG2),
      .SINC_EN     (SINC_EN)
  ) u_stolt (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (start_late_r && is_p3_r),
      .i_const      (i_const),
      .i_sinc       (i_cfg.sinc),
      .i_flush      (i_flush),
      .o_done       (stolt_done),
      .i_valid      (al_valid && is_p3_r),
      .o_ready      (stolt_in_ready),
      .i_data       (stolt_in_data),
      .i_strip      (al_tag.strip),
      .i_line       (al_tag.line),
      .i_pos        (al_tag.pos),
      .i_last       (al_tag.last),
      .o_valid      (st_valid),
      .i_ready      (st_ready),
      .o_data       (st_data),
      .o_strip      (st_tag.strip),
      .o_line       (st_tag.line),
      .o_pos        (st_tag.pos),
      .o_last       (st_tag.last),
      .o_sat_inc    (stolt_sat),
      .i_share_valid(i_rcp_valid),
      .i_share_mant (i_rcp_mant),
      .o_share_valid(o_rcp_valid),
      .o_share_recip(o_rcp_recip)
  );

  // ===========================================================================
  // Steering unit (lane inputs of passes 1, 2 and 4)
  // ===========================================================================
  logic                  steer_done;
  logic [UNIT_SAT_W-1:0] steer_sat;

  assign sr_in_valid = mk_valid && !is_p3_r;
  assign sr_in_data  = mk_data;
  assign sr_in_tag   = mk_tag;

  rdg_steer #(
      .NUM_LANES(NUM_LANES)
  ) u_steer (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (start_late_r && !is_p3_r),
      .i_pass   (i_cfg.pass),
      .i_const  (i_const),
      .i_flush  (i_flush),
      .o_done   (steer_done),
      .i_valid  (sr_in_valid),
      .o_ready  (sr_in_ready),
      .i_data   (sr_in_data),
      .i_strip  (sr_in_tag.strip),
      .i_line   (sr_in_tag.line),
      .i_pos    (sr_in_tag.pos),
      .i_last   (sr_in_tag.last),
      .o_valid  (sr_valid),
      .i_ready  (sr_ready),
      .o_data   (sr_data),
      .o_strip  (sr_tag.strip),
      .o_line   (sr_tag.line),
      .o_pos    (sr_tag.pos),
      .o_last   (sr_tag.last),
      .o_sat_inc(steer_sat)
  );

  // ===========================================================================
  // FFT engine
  // ===========================================================================
  cplx16_t ff_in_lanes [NUM_LANES];
  cplx16_t ff_out_lanes[NUM_LANES];
  logic    fft_done;
  logic [GRID_W-1:0] band_lo;
  logic [rdg_fft_pkg::LINES_W-1:0] band_bins;

  assign band_bins = rdg_fft_pkg::LINES_W'(i_cfg.band);
  assign band_lo   = GRID_W'(i_cfg.band_lo);

  always_comb begin
    if (is_p3_r) begin
      ff_in_valid = st_valid;
      ff_in_data  = st_data;
      ff_in_tag   = st_tag;
    end else begin
      ff_in_valid = sr_valid;
      ff_in_data  = sr_data;
      ff_in_tag   = sr_tag;
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      ff_in_lanes[l] = ff_in_data[l];
      ff_data[l]     = ff_out_lanes[l];
    end
  end

  rdg_fft_engine #(
      .NUM_LANES   (NUM_LANES),
      .FFT_MAX_LOG2(FFT_MAX_LOG2)
  ) u_fft (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (start_late_r),
      .i_flush          (i_flush),
      .i_pass           (i_cfg.pass),
      .i_log2_n         (i_cfg.log2_n),
      .i_inverse        (i_cfg.inverse),
      .i_sched          (i_cfg.sched),
      .i_out_exp        (i_out_exp),
      .i_align_exp      (align_exp),
      .i_lines          (rdg_fft_pkg::LINES_W'(i_cfg.lines)),
      .i_band_lo        (band_lo),
      .i_band_bins      (band_bins),
      .o_done           (fft_done),
      .i_valid          (ff_in_valid),
      .o_ready          (ff_in_ready),
      .i_data           (ff_in_lanes),
      .i_strip          (ff_in_tag.strip),
      .i_line           (ff_in_tag.line),
      .i_pos            (ff_in_tag.pos),
      .i_last           (ff_in_tag.last),
      .o_valid          (ff_valid),
      .i_ready          (ff_ready),
      .o_data           (ff_out_lanes),
      .o_strip          (ff_tag.strip),
      .o_line           (ff_tag.line),
      .o_pos            (ff_tag.pos),
      .o_last           (ff_tag.last),
      .o_exp_valid      (exp_valid),
      .o_exp_line       (exp_line),
      .o_exp            (exp_value),
      .o_sat_count      (fft_sat),
      .o_align_sat_count(fft_align_sat)
  );

  // ===========================================================================
  // Sign stage (enabled in pass 3) and pass-4 rows
  // ===========================================================================
  logic [UNIT_SAT_W-1:0] sign_sat;

  assign sg_in_valid = ff_valid && !is_p4_r;
  assign sg_in_data  = ff_data;
  assign sg_in_tag   = ff_tag;

  rdg_stolt_sign #(
      .NUM_LANES(NUM_LANES)
  ) u_sign (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (is_p3_r),
      .i_flush  (i_flush),
      .i_valid  (sg_in_valid),
      .o_ready  (sg_in_ready),
      .i_data   (sg_in_data),
      .i_strip  (sg_in_tag.strip),
      .i_line   (sg_in_tag.line),
      .i_pos    (sg_in_tag.pos),
      .i_last   (sg_in_tag.last),
      .o_valid  (sg_valid),
      .i_ready  (sg_ready),
      .o_data   (sg_data),
      .o_strip  (sg_tag.strip),
      .o_line   (sg_tag.line),
      .o_pos    (sg_tag.pos),
      .o_last   (sg_tag.last),
      .o_sat_inc(sign_sat)
  );

  assign o_row_valid = ff_valid && is_p4_r;
  assign o_row_data = ff_data;
  assign o_row_strip = ff_tag.strip;
  assign o_row_line = ff_tag.line;
  assign o_row_pos = ff_tag.pos;
  assign o_row_last = ff_tag.last;

  // ===========================================================================
  // Backpressure
  // ===========================================================================
  assign al_ready = is_p3_r ? stolt_in_ready : mk_in_ready;
  assign mk_ready = sr_in_ready;
  assign ff_ready = is_p4_r ? i_row_ready : sg_in_ready;
  assign sr_ready = !is_p3_r && ff_in_ready;
  assign st_ready = is_p3_r && ff_in_ready;

  // ===========================================================================
  // Pass completion
  // ===========================================================================
  // Each unit of the pass reports its own end; the pass ends when the last of
  // them has, which for passes 1 to 3 includes every write response.
  logic active_r;
  logic rd_seen_r;
  logic wr_seen_r;
  logic fft_seen_r;
  logic steer_seen_r;
  logic stolt_seen_r;
  logic need_wr;
  logic need_steer;
  logic need_stolt;
  logic all_seen;

  assign need_wr = !is_p4_r;
  assign need_steer = !is_p3_r;
  assign need_stolt = is_p3_r;
  assign all_seen   = rd_seen_r && (wr_seen_r || !need_wr) && fft_seen_r &&
                      (steer_seen_r || !need_steer) && (stolt_seen_r || !need_stolt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r     <= 1'b0;
      rd_seen_r    <= 1'b0;
      wr_seen_r    <= 1'b0;
      fft_seen_r   <= 1'b0;
      steer_seen_r <= 1'b0;
      stolt_seen_r <= 1'b0;
      o_pass_done  <= 1'b0;
    end else begin
      o_pass_done <= active_r && all_seen;
      if (i_start) begin
        active_r     <= 1'b1;
        rd_seen_r    <= 1'b0;
        wr_seen_r    <= 1'b0;
        fft_seen_r   <= 1'b0;
        steer_seen_r <= 1'b0;
        stolt_seen_r <= 1'b0;
      end else begin
        if (active_r && all_seen) active_r <= 1'b0;
        if (rd_done) rd_seen_r <= 1'b1;
        if (wr_done) wr_seen_r <= 1'b1;
        if (fft_done) fft_seen_r <= 1'b1;
        if (steer_done) steer_seen_r <= 1'b1;
        if (stolt_done) stolt_seen_r <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Errors, idle and saturation counts
  // ===========================================================================
  // The Stolt and sign counts come late out of their units, so each is
  // registered before the two are summed
  logic [UNIT_SAT_W-1:0] stolt_sat_r;
  logic [UNIT_SAT_W-1:0] sign_sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stolt_sat_r <= '0;
      sign_sat_r  <= '0;
    end else begin
      stolt_sat_r <= stolt_sat;
      sign_sat_r  <= sign_sat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_err      <= 1'b0;
      o_err_resp <= AXI_RESP_OKAY;
      o_rd_done  <= 1'b0;
      o_idle     <= 1'b1;
      o_sat      <= '0;
    end else begin
      o_err       <= rd_err || wr_err;
      o_err_resp  <= rd_err ? rd_err_resp : wr_err_resp;
      o_rd_done   <= rd_done;
      o_idle      <= rd_idle && wr_idle && !i_flush;
      o_sat       <= '0;
      o_sat.fft   <= SAT_INC_W'(fft_sat);
      o_sat.align <= SAT_INC_W'(fft_align_sat);
      o_sat.steer <= SAT_INC_W'(steer_sat);
      o_sat.stolt <= SAT_INC_W'(stolt_sat_r) + SAT_INC_W'(sign_sat_r);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_one_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({is_p1_r, is_p2_r, is_p3_r, is_p4_r}))
  else $error("%m: more than one pass selected");

  a_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) active_r |-> $stable(i_cfg))
  else $error("%m: pass configuration changed during a pass");

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !active_r && o_idle)
  else $error("%m: pass started while the previous one runs");

  // A flush drops the beat held in its own cycle, with the compounder flushed alongside
  a_row_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (o_row_valid && !i_row_ready && !i_flush) |=> o_row_valid)
  else $error("%m: pass-4 row beat withdrawn before it was taken");

  a_no_write_in_pass4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_p4_r |-> !sg_in_valid)
  else $error("%m: element routed to the write side in pass 4");

  a_rows_only_in_pass4 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ff_valid && is_p4_r) |-> !sg_in_valid)
  else $error("%m: pass-4 rows also routed to the sign stage");

endmodule
