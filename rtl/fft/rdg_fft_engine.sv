// =============================================================================
// rdg_fft_engine.sv : FFT engine, lanes with output buffers
// =============================================================================

module rdg_fft_engine
  import rdg_pkg::*;
  import rdg_fft_pkg::*;
#(
    parameter int NUM_LANES    = 4,
    parameter int FFT_MAX_LOG2 = 10
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Pass control
    input  logic                      i_start,
    input  logic                      i_flush,
    input  pass_e                     i_pass,
    input  logic    [   LOG2_N_W-1:0] i_log2_n,
    input  logic                      i_inverse,
    input  logic    [    SCHED_W-1:0] i_sched,
    input  exp_t                      i_out_exp,
    input  exp_t                      i_align_exp,
    input  logic    [    LINES_W-1:0] i_lines,
    input  logic    [     GRID_W-1:0] i_band_lo,
    input  logic    [    LINES_W-1:0] i_band_bins,
    output logic                      o_done,
    // Element stream in
    input  logic                      i_valid,
    output logic                      o_ready,
    input  cplx16_t                   i_data           [NUM_LANES],
    input  logic    [    STRIP_W-1:0] i_strip,
    input  logic    [     LINE_W-1:0] i_line,
    input  logic    [      POS_W-1:0] i_pos,
    input  logic                      i_last,
    // Element stream out
    output logic                      o_valid,
    input  logic                      i_ready,
    output cplx16_t                   o_data           [NUM_LANES],
    output logic    [    STRIP_W-1:0] o_strip,
    output logic    [     LINE_W-1:0] o_line,
    output logic    [      POS_W-1:0] o_pos,
    output logic                      o_last,
    // Line exponents
    output logic                      o_exp_valid,
    output logic    [     GRID_W-1:0] o_exp_line,
    output exp_t                      o_exp,
    // Saturation events
    output logic    [SAT_COUNT_W-1:0] o_sat_count,
    output logic    [ALIGN_SAT_W-1:0] o_align_sat_count
);

  localparam int INTERLEAVE = LINES_IN_FLIGHT / NUM_LANES;
  localparam int NUM_TW = num_twiddles(FFT_MAX_LOG2);
  localparam int ADDR_W = $clog2(stage_delay(FFT_MAX_LOG2, INTERLEAVE, 0));
  localparam int LANE_SAT_W = 6;

  localparam int IN_DEPTH = 2;

  logic                 rst_n_r;
  logic                 live;
  logic                 start_r;
  pass_e                cfg_pass_r;
  logic  [LOG2_N_W-1:0] cfg_log2_n_r;
  logic                 cfg_inverse_r;
  logic  [ SCHED_W-1:0] cfg_sched_r;
  exp_t                 cfg_out_exp_r;
  exp_t                 cfg_align_exp_r;
  logic  [ LINES_W-1:0] cfg_lines_r;
  logic  [  GRID_W-1:0] cfg_band_lo_r;
  logic  [ LINES_W-1:0] cfg_band_bins_r;

  typedef struct packed {
    logic [STRIP_W-1:0] strip;
    logic [LINE_W-1:0]  line;
    logic [POS_W-1:0]   pos;
    logic               last;
  } beat_info_t;

  typedef struct packed {
    cplx16_t [NUM_LANES-1:0] data;
    beat_info_t              info;
  } in_word_t;

  in_word_t                             in_word;
  in_word_t                             head_word;
  beat_info_t                           head;
  cplx16_t                              head_data      [   NUM_LANES];
  logic                                 head_valid;
  logic                                 in_full;
  logic                                 in_empty;
  logic        [$clog2(IN_DEPTH+1)-1:0] in_count;
  logic                                 accept;
  logic                                 push;
  logic                                 pop;
  logic                                 step;
  logic        [      FFT_MAX_LOG2-1:0] entry_sel_nxt;
  stage_ctrl_t                          stage_ctrl_nxt [FFT_MAX_LOG2];
  logic                                 stage_load;
  rotate_t                              rotate_ahead   [FFT_MAX_LOG2];
  logic        [            ADDR_W-1:0] stage_addr     [FFT_MAX_LOG2];
  twiddle_t                             twiddle        [      NUM_TW];
  logic                                 tw_count       [      NUM_TW];
  logic                                 wr_en;
  logic                                 wr_ok;
  logic                                 wr_ok_nxt;
  logic                                 head_valid_nxt;
  logic                                 obuf_idle;
  cplx18_t                              lane_data      [   NUM_LANES];
  delay_row_t                           row_wdata      [   NUM_LANES] [FFT_MAX_LOG2];
  delay_row_t                           row_rdata      [   NUM_LANES] [FFT_MAX_LOG2];
  logic        [        LANE_SAT_W-1:0] lane_sat       [   NUM_LANES];
  logic        [       SAT_COUNT_W-1:0] obuf_sat;
  logic        [       SAT_COUNT_W-1:0] sat_sum;
  logic        [       SAT_COUNT_W-1:0] sat_count_r;
  logic                                 obuf_valid;
  logic                                 obuf_exp_valid;
  logic        [       ALIGN_SAT_W-1:0] obuf_align_sat;
  logic                                 done;

  // ---------------------------------------------------------------------------
  // Reset pipeline
  // ---------------------------------------------------------------------------
  // The control of the lanes, the stage counters and the output buffer take
  // the reset one cycle late, so the port delay of i_rst_n does not meet the
  // fan-out of its tree. The ports are held off from both, to keep the engine
  // quiet while the late reset is still under way.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rst_n_r <= 1'b0;
    end else begin
      rst_n_r <= 1'b1;
    end
  end

  assign live = i_rst_n && rst_n_r;

  // ---------------------------------------------------------------------------
  // Pass configuration
  // ---------------------------------------------------------------------------
  // The pass starts one cycle after i_start from registered settings, so no
  // input port delay reaches the stage counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
    end else begin
      start_r <= i_start && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_pass_r      <= PASS_AXIAL;
      cfg_log2_n_r    <= LOG2_N_W'(FFT_MAX_LOG2);
      cfg_inverse_r   <= 1'b0;
      cfg_sched_r     <= '0;
      cfg_out_exp_r   <= '0;
      cfg_align_exp_r <= '0;
      cfg_lines_r     <= '0;
      cfg_band_lo_r   <= '0;
      cfg_band_bins_r <= '0;
    end else if (i_start) begin
      cfg_pass_r      <= i_pass;
      cfg_log2_n_r    <= i_log2_n;
      cfg_inverse_r   <= i_inverse;
      cfg_sched_r     <= i_sched;
      cfg_out_exp_r   <= i_out_exp;
      cfg_align_exp_r <= i_align_exp;
      cfg_lines_r     <= i_lines;
      cfg_band_lo_r   <= i_band_lo;
      cfg_band_bins_r <= i_band_bins;
    end
  end

  // ---------------------------------------------------------------------------
  // Input FIFO
  // ---------------------------------------------------------------------------
  // Two words decouple the input handshake from the step decision, so the
  // step does not wait for i_valid before it reaches every lane
  always_comb begin
    in_word.info = '{strip: i_strip, line: i_line, pos: i_pos, last: i_last};
    for (int l = 0; l < NUM_LANES; l++) begin
      in_word.data[l] = i_data[l];
    end
  end

  assign o_ready = live && accept && !in_full;
  assign push    = i_valid && o_ready;

  rdg_fifo #(
      .WIDTH($bits(in_word_t)),
      .DEPTH(IN_DEPTH)
  ) u_in_fifo (
      .i_clk  (i_clk),
      .i_rst_n(rst_n_r && !i_flush),
      .i_push (push),
      .i_wdata(in_word),
      .o_full (in_full),
      .i_pop  (pop),
      .o_rdata(head_word),
      .o_empty(in_empty),
      .o_count(in_count)
  );

  assign head_valid     = !in_empty;
  assign head_valid_nxt = push || (in_count > (pop ? 2'd1 : 2'd0));
  assign head           = head_word.info;
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_head
    assign head_data[l] = head_word.data[l];
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  rdg_fft_ctrl #(
      .NUM_LANES(NUM_LANES),
      .MAX_LOG2 (FFT_MAX_LOG2)
  ) u_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_start         (start_r),
      .i_flush         (i_flush),
      .i_log2_n        (cfg_log2_n_r),
      .i_inverse       (cfg_inverse_r),
      .i_sched         (cfg_sched_r),
      .i_lines         (cfg_lines_r),
      .i_push          (push),
      .i_valid         (head_valid),
      .i_valid_nxt     (head_valid_nxt),
      .i_strip         (head.strip),
      .i_line          (head.line),
      .i_pos           (head.pos),
      .i_last          (head.last),
      .i_obuf_wr_ok    (wr_ok),
      .i_obuf_wr_ok_nxt(wr_ok_nxt),
      .i_obuf_idle     (obuf_idle),
      .o_accept        (accept),
      .o_pop           (pop),
      .o_step          (step),
      .o_entry_sel_nxt (entry_sel_nxt),
      .o_stage_ctrl_nxt(stage_ctrl_nxt),
      .o_stage_load    (stage_load),
      .o_rotate_ahead  (rotate_ahead),
      .o_stage_addr    (stage_addr),
      .o_twiddle       (twiddle),
      .o_tw_count      (tw_count),
      .o_wr_en         (wr_en),
      .o_done          (done)
  );

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    rdg_fft_lane #(
        .MAX_LOG2  (FFT_MAX_LOG2),
        .INTERLEAVE(INTERLEAVE)
    ) u_lane (
        .i_clk           (i_clk),
        .i_rst_n         (rst_n_r),
        .i_step          (step),
        .i_entry_load    (start_r),
        .i_entry_sel_nxt (entry_sel_nxt),
        .i_stage_ctrl_nxt(stage_ctrl_nxt),
        .i_stage_load    (stage_load),
        .i_rotate_ahead  (rotate_ahead),
        .i_stage_addr    (stage_addr),
        .i_twiddle       (twiddle),
        .i_tw_count      (tw_count),
        .i_data          (head_data[l]),
        .o_data          (lane_data[l]),
        .o_sat_count     (lane_sat[l]),
        .o_row_wdata     (row_wdata[l]),
        .i_row_rdata     (row_rdata[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Shared delay lines
  // ---------------------------------------------------------------------------
  // The rows of a wider RAM hold the rows of every lane, lane 0 lowest
  for (genvar t = 0; t < FFT_MAX_LOG2; t++) begin : g_delay
    localparam int DELAY = stage_delay(FFT_MAX_LOG2, INTERLEAVE, t);
    localparam int STAGE_ADDR_W = $clog2(DELAY);
    localparam int ROW_W = $bits(delay_row_t);

    if (delay_shared(DELAY)) begin : g_shared
      logic [NUM_LANES*ROW_W-1:0] wdata;
      logic [NUM_LANES*ROW_W-1:0] rdata;

      for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
        assign wdata[l*ROW_W+:ROW_W] = row_wdata[l][t];
        assign row_rdata[l][t]       = rdata[l*ROW_W+:ROW_W];
      end

      rdg_ram_1p #(
          .WIDTH        (NUM_LANES * ROW_W),
          .DEPTH        (DELAY / 2),
          .MAX_FLOP_BITS(0),
          .SPLIT        (1'b1)
      ) u_delay (
          .i_clk  (i_clk),
          .i_en   (step),
          .i_we   (stage_addr[t][0]),
          .i_addr (stage_addr[t][STAGE_ADDR_W-1:1]),
          .i_wdata(wdata),
          .o_rdata(rdata)
      );
    end else begin : g_none
      for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
        assign row_rdata[l][t] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffers
  // ---------------------------------------------------------------------------
  rdg_fft_obuf #(
      .NUM_LANES(NUM_LANES),
      .MAX_LOG2 (FFT_MAX_LOG2)
  ) u_obuf (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n_r),
      .i_start          (start_r),
      .i_flush          (i_flush),
      .i_pass           (cfg_pass_r),
      .i_log2_n         (cfg_log2_n_r),
      .i_sched          (cfg_sched_r),
      .i_lines          (cfg_lines_r),
      .i_band_lo        (cfg_band_lo_r),
      .i_band_bins      (cfg_band_bins_r),
      .i_align_exp      (cfg_align_exp_r),
      .i_out_exp        (cfg_out_exp_r),
      .i_wr_en          (wr_en),
      .i_wr_data        (lane_data),
      .o_wr_ok          (wr_ok),
      .o_wr_ok_nxt      (wr_ok_nxt),
      .o_idle           (obuf_idle),
      .o_valid          (obuf_valid),
      .i_ready          (i_ready && live),
      .o_data           (o_data),
      .o_strip          (o_strip),
      .o_line           (o_line),
      .o_pos            (o_pos),
      .o_last           (o_last),
      .o_exp_valid      (obuf_exp_valid),
      .o_exp_line       (o_exp_line),
      .o_exp            (o_exp),
      .o_sat_count      (obuf_sat),
      .o_align_sat_count(obuf_align_sat)
  );

  // ---------------------------------------------------------------------------
  // Saturation count
  // ---------------------------------------------------------------------------
  always_comb begin
    sat_sum = obuf_sat;
    for (int l = 0; l < NUM_LANES; l++) begin
      sat_sum += SAT_COUNT_W'(lane_sat[l]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      sat_count_r <= '0;
    end else begin
      sat_count_r <= sat_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_valid           = live && obuf_valid;
  assign o_done            = live && done;
  assign o_exp_valid       = live && obuf_exp_valid;
  assign o_sat_count       = live ? sat_count_r : '0;
  assign o_align_sat_count = live ? obuf_align_sat : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if ((NUM_LANES != 4) && (NUM_LANES != 2)) begin : g_bad_lanes
    $error("rdg_fft_engine: NUM_LANES must be 4 or 2");
  end

  if ((FFT_MAX_LOG2 != 10) && (FFT_MAX_LOG2 != 9)) begin : g_bad_size
    $error("rdg_fft_engine: FFT_MAX_LOG2 must be 10 or 9");
  end

  a_ready_in_reset :
  assert property (@(posedge i_clk) !live |-> !o_ready && !o_valid && !o_done && !o_exp_valid)
  else $error("%m: handshake or event offered during reset");

  a_pop_empty :
  assert property (@(posedge i_clk) disable iff (!rst_n_r || !$sampled(rst_n_r))
      pop |-> (in_count != '0))
  else $error("%m: input FIFO popped while empty");

  a_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_valid && !o_ready |=> i_valid)
  else $error("%m: input valid dropped before it was accepted");

  logic busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (i_flush || o_done) begin
      busy_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
    end
  end

  a_config_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) busy_r && !o_done |-> $stable(
      {
        i_pass,
        i_log2_n,
        i_inverse,
        i_sched,
        i_out_exp,
        i_align_exp,
        i_lines,
        i_band_lo,
        i_band_bins
      }
  ))
  else $error("%m: configuration changed during a pass");

endmodule
