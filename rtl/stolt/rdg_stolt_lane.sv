// =============================================================================
// rdg_stolt_lane.sv : Stolt mapping, interpolation and centring of a lane
// =============================================================================

module rdg_stolt_lane
  import rdg_pkg::*;
  import rdg_stolt_pkg::*;
#(
    parameter  int NUM_LANES      = 4,
    parameter  int FFT_MAX_LOG2   = 10,
    parameter  int LANE           = 0,
    parameter  int ITER_PER_STAGE = 1,
    parameter  bit SINC_EN        = 1'b1,
    localparam int LINE_SLOTS     = LINES_IN_FLIGHT / NUM_LANES,
    localparam int LINE_SLOT_W    = $clog2(LINE_SLOTS),
    localparam int FO_SQ_W        = NUM_W - 8,
    localparam int SLOPE_W        = 51,
    localparam int BAND_W         = FFT_MAX_LOG2 + 2,
    localparam int TAG_W          = LOAD_STRIP_W + POS_W + LINE_SLOT_W
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_flush,
    input  logic                          i_en_up,
    input  logic                          i_en_down,
    // Constants
    input  logic        [       BQ_W-1:0] i_bq,
    input  logic signed [       SQ_W-1:0] i_sq,
    input  logic signed [         CO_W:0] i_neg_co,
    input  logic signed [    FBASE_W-1:0] i_f_base,
    input  logic        [    RSTEP_W-1:0] i_rstep,
    input  logic        [     BAND_W-2:0] i_band_start,
    input  logic        [     BAND_W-2:0] i_band_last,
    input  logic                          i_sinc,
    // Issued position, stage 1
    input  logic        [            2:0] i_strip1,
    input  logic        [LINE_SLOT_W-1:0] i_slot1,
    // Shared terms Fo^2 and Fo CO, stage 5, and 2^29 Fo - CO at the quotient
    input  logic        [    FO_SQ_W-1:0] i_fo_sq,
    input  logic signed [      DEN_W-1:0] i_fo_co,
    input  logic signed [    SLOPE_W-1:0] i_slope_base,
    // Read stage
    input  logic        [LINE_SLOT_W-1:0] i_slot_pre,
    input  logic                          i_first_pre,
    input  logic                          i_v_rd,
    // Used by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [      POS_W-1:0] i_pos_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_prefetch,
    output logic                          o_valid_pre,
    output logic        [      POS_W-1:0] o_need_pos_pre,
    output logic                          o_valid_rd,
    output logic                          o_reload_rd,
    output logic        [      POS_W-1:0] o_need_pos,
    // Column load
    input  logic                          i_wr_en,
    input  logic        [      POS_W-1:0] i_wr_pos,
    input  logic        [LINE_SLOT_W-1:0] i_wr_slot,
    input  cplx16_t     [            1:0] i_wr_data,
    input  logic        [      TAG_W-1:0] i_wr_tag,
    output logic        [      TAG_W-1:0] o_wr_front,
    output logic        [ LOAD_BANKS-1:0] o_wr_full,
    output logic                          o_wr_idle,
    // Shared reciprocal
    input  logic                          i_share_sel,
    input  logic        [     MANT_W-1:0] i_share_mant,
    output logic        [    RECIP_W-1:0] o_recip,
    // Result
    output cplx16_t                       o_data,
    output logic        [            1:0] o_sat_count
);

  // Latency of rdg_sincos from phase to sine and cosine
  localparam int SINCOS_LAT = 7;
  localparam int RECIP_STAGES = (RECIP_W + ITER_PER_STAGE - 1) / ITER_PER_STAGE;
  localparam int WIN = SINC_EN ? 6 : 2;
  localparam int PAIRS = WIN / 2;
  localparam int KX_SQ_LAT = 3;
  localparam int ST_TERMS = 5;
  localparam int ST_QUOT = STOLT_QUOTIENT_STAGE;
  localparam int ST_MANT = ST_QUOT + 2;
  localparam int ST_Y = ST_MANT + RECIP_STAGES;
  localparam int ST_FS = stolt_fs_stage(ITER_PER_STAGE);
  localparam int SLOPE_LAT = 5;
  localparam int ST_SLOPE = ST_FS + SLOPE_LAT;
  localparam int ST_RD = stolt_read_stage(ITER_PER_STAGE);
  localparam int ST_TAP = ST_RD + 3;
  localparam int TAP_LAT = 4;
  localparam int ADD_LAT = 2;
  localparam int ST_S = ST_TAP + TAP_LAT + 2 * ADD_LAT;
  localparam int WPROD_LAT = 5;
  localparam int ST_WPROD = ST_RD + WPROD_LAT;
  localparam int ST_W = ST_S;
  localparam int U_LAT = 5;
  localparam int ST_U = ST_W + U_LAT;
  localparam int PPROD_LAT = 3;
  localparam int ST_FS_ROT = ST_U - 1 - SINCOS_LAT - 1 - PPROD_LAT;
  localparam int ROT_LAT = 5;
  localparam int ST_OUT = ST_U + ROT_LAT;
  localparam int MU_W = 12;
  localparam int WEIGHT_W = 16;
  // A row of weights sums to at most 24078 in magnitude, so every pair sum
  // and S stay below 2^30 in magnitude and fit 31 bits
  localparam int PAIR_W = 31;
  localparam int S_W = 31;
  localparam int WGT_W = 19;
  localparam int WGT_FRAC = 36;
  localparam int WS_W = 31;
  localparam int UPROD_W = S_W + WGT_W + 1;
  localparam int WPROD_W = WGT_FRAC + WGT_W + 1;
  localparam int PPROD_W = PHASE_W - 8;
  localparam int MSB_W = 6;
  localparam int NORM_POS = MANT_W - 1;
  localparam int J_W = FS_W + 3;
  localparam int R0_W = J_W - MU_W;
  localparam int SINC_INDEX_W = 7;
  localparam logic [WEIGHT_W-1:0] UNIT_WEIGHT = WEIGHT_W'(1 << 14);

  // The top level times its control pipeline by the package's stage counts
  if (ST_OUT != stolt_out_stage(ITER_PER_STAGE) || ST_SLOPE + 2 != ST_RD) begin : g_bad_stages
    $error("rdg_stolt_lane: stages differ from the package");
  end

  if (ST_Y >= ST_SLOPE + 1 || ST_WPROD >= ST_W || ST_FS_ROT <= ST_RD) begin : g_bad_order
    $error("rdg_stolt_lane: a delay line would have no stage");
  end

  // ---------------------------------------------------------------------------
  // Column terms m^2 BQ and m SQ
  // ---------------------------------------------------------------------------
  logic        [      6:0] line1;
  logic signed [      7:0] kx1;
  logic signed [      7:0] kx_terms;
  // The sign bit of the square is always 0
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [     13:0] kx_sq;
  logic signed [  NUM_W:0] num_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     12:0] kx_sq_q;
  logic signed [DEN_W-1:0] den;

  assign line1 = {i_strip1, 4'((32'(i_slot1) * NUM_LANES) + LANE)};
  assign kx1   = line1[6] ? ($signed({1'b0, line1}) - 8'sd128) : $signed({1'b0, line1});

  rdg_mac #(
      .A_W  (8),
      .B_W  (8),
      .OUT_W(14),
      .SLICE(5),
      .CHUNK(14)
  ) u_kx_sq (
      .i_clk(i_clk),
      .i_en (i_en_up),
      .i_a  (kx1),
      .i_b  (kx1),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  ('0),
      .o_sum(kx_sq)
  );

  rdg_en_delay #(
      .WIDTH(13),
      .DEPTH(ST_TERMS - 1 - KX_SQ_LAT)
  ) u_kx_sq_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en_up),
      .i_data (13'(kx_sq)),
      .o_data (kx_sq_q)
  );

  rdg_en_delay #(
      .WIDTH(8),
      .DEPTH(ST_TERMS - 1)
  ) u_kx_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en_up),
      .i_data (kx1),
      .o_data (kx_terms)
  );

  // The per-job factors are registered in the lane to end their fan-out from
  // the top level there. They hold still while a pass runs, so the register
  // adds no latency that the data sees.
  logic        [BQ_W-1:0] bq_r;
  logic signed [SQ_W-1:0] sq_r;

  always_ff @(posedge i_clk) begin
    bq_r <= i_bq;
    sq_r <= i_sq;
  end

  // NUM = 256 Fo^2 + m^2 BQ and DEN = Fo CO + m SQ, with the shared terms as
  // addends
  rdg_mac #(
      .A_W  (14),
      .B_W  (BQ_W + 1),
      .OUT_W(NUM_W + 1),
      .SLICE(10),
      .CHUNK(24)
  ) u_num (
      .i_clk(i_clk),
      .i_en (i_en_up),
      .i_a  ($signed({1'b0, kx_sq_q})),
      .i_b  ($signed({1'b0, bq_r})),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  ($signed({1'b0, i_fo_sq, 8'b0})),
      .o_sum(num_sum)
  );

  rdg_mac #(
      .A_W  (8),
      .B_W  (SQ_W),
      .OUT_W(DEN_W),
      .SLICE(7),
      .CHUNK(24)
  ) u_den (
      .i_clk(i_clk),
      .i_en (i_en_up),
      .i_a  (kx_terms),
      .i_b  (sq_r),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  (i_fo_co),
      .o_sum(den)
  );

  // ---------------------------------------------------------------------------
  // Source frequency
  // ---------------------------------------------------------------------------
  logic [FS_W-1:0] quot;
  logic [FS_W-1:0] fs_r;

  rdg_divide #(
      .NUM_W         (NUM_W),
      .DEN_W         (DEN_W - 1),
      .Q_W           (FS_W),
      .PRE           (20),
      .ITER_PER_STAGE(ITER_PER_STAGE)
  ) u_divide (
      .i_clk  (i_clk),
      .i_en   (i_en_up),
      .i_num  (NUM_W'(num_sum)),
      .i_den  ((DEN_W - 1)'(den)),
      .i_force(den <= 0),
      .o_quot (quot)
  );

  always_ff @(posedge i_clk) begin
    if (i_en_up) begin
      fs_r <= quot;
    end
  end

  // ---------------------------------------------------------------------------
  // Divisor normalization and reciprocal
  // ---------------------------------------------------------------------------
  // The leading one is found in one stage and the shift made in the next
  logic [  DEN_W-2:0] den_norm_r;
  logic [  MSB_W-1:0] msb;
  logic [  MSB_W-1:0] msb_r;
  logic [ MANT_W-1:0] mant_r;
  logic [ MANT_W-1:0] recip_mant;
  logic [RECIP_W-1:0] recip;

  always_comb begin
    msb = '0;
    for (int b = 0; b < DEN_W - 1; b++) begin
      if (den[b]) begin
        msb = MSB_W'(b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en_up) begin
      den_norm_r <= (DEN_W - 1)'(den);
      msb_r      <= msb;
      if (msb_r > MSB_W'(NORM_POS)) begin
        mant_r <= MANT_W'(den_norm_r >> (msb_r - MSB_W'(NORM_POS)));
      end else begin
        mant_r <= MANT_W'(den_norm_r << (MSB_W'(NORM_POS) - msb_r));
      end
    end
  end

  assign recip_mant = i_share_sel ? i_share_mant : mant_r;

  rdg_recip #(
      .MANT_W        (MANT_W),
      .ITER_PER_STAGE(ITER_PER_STAGE)
  ) u_recip (
      .i_clk  (i_clk),
      .i_en   (i_en_up),
      .i_mant (recip_mant),
      .o_recip(recip)
  );

  assign o_recip = recip;

  // ---------------------------------------------------------------------------
  // Slope and source position
  // ---------------------------------------------------------------------------
  // WN = 2^29 Fo - CO (Fs + 1), with 2^29 Fo - CO from the top level as the
  // addend. A bin with the saturated quotient or with Fo <= 0 always has
  // WN < 0 in the supported ranges, so the sign of WN alone marks the
  // propagating bins.
  logic signed [SLOPE_W-1:0] slope;
  logic        [   FS_W-1:0] fs_slope;
  logic        [  MSB_W-1:0] msb_slope;
  logic signed [    J_W-1:0] js;
  logic signed [    J_W-1:0] js_m1_r;
  logic                      prop_m1_r;
  logic        [   FS_W-1:0] fs_m1_r;
  logic        [   WS_W-1:0] ws_m1_r;
  logic        [RECIP_W-1:0] y_m1;

  rdg_mac #(
      .A_W  (FS_W + 1),
      .B_W  (CO_W + 1),
      .OUT_W(SLOPE_W),
      .SLICE(9),
      .CHUNK(17)
  ) u_slope (
      .i_clk(i_clk),
      .i_en (i_en_up),
      .i_a  ($signed({1'b0, fs_r})),
      .i_b  (i_neg_co),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  (i_slope_base),
      .o_sum(slope)
  );

  rdg_en_delay #(
      .WIDTH(FS_W),
      .DEPTH(SLOPE_LAT)
  ) u_fs_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en_up),
      .i_data (fs_r),
      .o_data (fs_slope)
  );

  rdg_en_delay #(
      .WIDTH(MSB_W),
      .DEPTH(ST_SLOPE - ST_QUOT - 1)
  ) u_msb_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en_up),
      .i_data (msb_r),
      .o_data (msb_slope)
  );

  rdg_en_delay #(
      .WIDTH(RECIP_W),
      .DEPTH(ST_SLOPE + 1 - ST_Y)
  ) u_y_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en_up),
      .i_data (recip),
      .o_data (y_m1)
  );

  // The source frequency is taken half a quotient unit above the truncated
  // quotient here and in the centring phase, which removes the bias of the
  // truncation.
  assign js = $signed(
      {2'b0, fs_slope, 1'b1}
  ) - (J_W'(i_f_base) <<< 5) - J_W'({i_band_start, MU_W'(0)});

  // WN is shifted like the divisor, so that it meets the reciprocal as a
  // mantissa. Only a propagating bin uses the result, and its WS is below 2^30.
  always_ff @(posedge i_clk) begin
    if (i_en_up) begin
      js_m1_r   <= js;
      prop_m1_r <= !slope[SLOPE_W-1];
      fs_m1_r   <= fs_slope;
      if (msb_slope > MSB_W'(NORM_POS)) begin
        ws_m1_r <= WS_W'(slope >>> (msb_slope - MSB_W'(NORM_POS)));
      end else begin
        ws_m1_r <= WS_W'(slope <<< (MSB_W'(NORM_POS) - msb_slope));
      end
    end
  end

  logic signed [  R0_W-1:0] r0_pre;
  logic                     valid_pre;
  logic        [BAND_W-1:0] top_pre;

  assign r0_pre    = R0_W'(js_m1_r >>> MU_W);
  assign o_valid_pre = valid_pre;
  assign valid_pre = prop_m1_r && (r0_pre >= 0) && (r0_pre <= $signed(R0_W'(i_band_last)));
  assign top_pre   = BAND_W'(r0_pre) + (i_sinc ? BAND_W'(3) : BAND_W'(1));

  logic [   MU_W-1:0] mu_rd_r;
  logic [   FS_W-1:0] fs_rd_r;
  logic [   WS_W-1:0] ws_rd_r;
  logic [RECIP_W-1:0] y_rd_r;

  always_ff @(posedge i_clk) begin
    if (i_en_up) begin
      mu_rd_r <= js_m1_r[MU_W-1:0];
      fs_rd_r <= fs_m1_r;
      ws_rd_r <= ws_m1_r;
      y_rd_r  <= y_m1;
    end
  end

  // ---------------------------------------------------------------------------
  // Column buffer and window
  // ---------------------------------------------------------------------------
  cplx16_t [WIN-1:0] taps;

  rdg_stolt_window #(
      .NUM_LANES   (NUM_LANES),
      .FFT_MAX_LOG2(FFT_MAX_LOG2),
      .WIN         (WIN)
  ) u_window (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_en_up       (i_en_up),
      .i_en_down     (i_en_down),
      .i_sinc        (i_sinc),
      .i_band_last   (i_band_last),
      .i_slot_pre    (i_slot_pre),
      .i_first_pre   (i_first_pre),
      .i_valid_pre   (valid_pre),
      .i_top_pre     (top_pre),
      .i_v_rd        (i_v_rd),
      .i_prefetch    (i_prefetch),
      .o_need_pos_pre(o_need_pos_pre),
      .o_valid_rd    (o_valid_rd),
      .o_reload_rd   (o_reload_rd),
      .o_need_pos    (o_need_pos),
      .i_wr_en       (i_wr_en),
      .i_wr_pos      (i_wr_pos),
      .i_wr_slot     (i_wr_slot),
      .i_wr_data     (i_wr_data),
      .i_wr_tag      (i_wr_tag),
      .o_wr_front    (o_wr_front),
      .o_wr_full     (o_wr_full),
      .o_wr_idle     (o_wr_idle),
      .o_taps        (taps)
  );

  // ---------------------------------------------------------------------------
  // Interpolation weights
  // ---------------------------------------------------------------------------
  logic [SINC_INDEX_W-1:0]               sinc_index_r;
  logic [SINC_INDEX_W-1:0]               sinc_index2_r;
  logic                                  sinc_reverse_r;
  logic                                  sinc_reverse2_r;
  logic [        MU_W-1:0]               mu_w1_r;
  logic [        MU_W-1:0]               mu_w2_r;
  logic [    WEIGHT_W-1:0]               lin_low;
  logic [    WEIGHT_W-1:0]               lin_high;
  logic [             5:0][WEIGHT_W-1:0] sinc_row;
  logic [         WIN-1:0][WEIGHT_W-1:0] weight_r;

  // The index and mu wait a stage ahead of the table, so the table output
  // and the linear weights go straight into weight_r without a register of
  // six weights before it. The upper half of the table is the lower half
  // reversed.
  always_ff @(posedge i_clk) begin
    if (i_en_down) begin
      sinc_index_r    <= mu_rd_r[MU_W-1] ? ~mu_rd_r[MU_W-2-:SINC_INDEX_W]
                                         : mu_rd_r[MU_W-2-:SINC_INDEX_W];
      sinc_reverse_r <= mu_rd_r[MU_W-1];
      mu_w1_r <= mu_rd_r;

      sinc_index2_r <= sinc_index_r;
      sinc_reverse2_r <= sinc_reverse_r;
      mu_w2_r <= mu_w1_r;
    end
  end

  rdg_sinc_rom u_sinc_rom (
      .i_index (sinc_index2_r),
      .o_weight(sinc_row)
  );

  assign lin_low  = UNIT_WEIGHT - {2'b00, mu_w2_r, 2'b00};
  assign lin_high = {2'b00, mu_w2_r, 2'b00};

  always_ff @(posedge i_clk) begin
    if (i_en_down) begin
      for (int p = 0; p < WIN; p++) begin
        if (SINC_EN && i_sinc) begin
          weight_r[p] <= sinc_reverse2_r ? sinc_row[WIN-1-p] : sinc_row[p];
        end else if (p == WIN - 2) begin
          weight_r[p] <= lin_low;
        end else if (p == WIN - 1) begin
          weight_r[p] <= lin_high;
        end else begin
          weight_r[p] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Obliquity weight
  // ---------------------------------------------------------------------------
  // W = (WS Y) >> 36. Only the bits of W are kept, because a propagating bin
  // has W below 2^18 and any other bin is output as zero.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WPROD_W-1:0] wprod;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  WGT_W-1:0] weight_w;

  rdg_mac #(
      .A_W  (WS_W + 1),
      .B_W  (RECIP_W + 1),
      .OUT_W(WPROD_W),
      .SLICE(9),
      .CHUNK(19)
  ) u_wprod (
      .i_clk(i_clk),
      .i_en (i_en_down),
      .i_a  ($signed({1'b0, ws_rd_r})),
      .i_b  ($signed({1'b0, y_rd_r})),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  ('0),
      .o_sum(wprod)
  );

  rdg_en_delay #(
      .WIDTH(WGT_W),
      .DEPTH(ST_W - ST_WPROD)
  ) u_weight_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en_down),
      .i_data (wprod[WGT_FRAC+:WGT_W]),
      .o_data (weight_w)
  );

  // ---------------------------------------------------------------------------
  // Weighted sum of the taps and weighted sample, per component
  // ---------------------------------------------------------------------------
  cplx16_t u_data;

  for (genvar c = 0; c < 2; c++) begin : g_part
    logic signed [ PAIR_W-1:0] pair  [PAIRS];
    logic signed [    S_W-1:0] sum_r;
    logic signed [UPROD_W-1:0] uprod;

    for (genvar pp = 0; pp < PAIRS; pp++) begin : g_pair
      rdg_mac #(
          .A_W     (SAMPLE_W),
          .B_W     (WEIGHT_W),
          .OUT_W   (PAIR_W),
          .SLICE   (7),
          .CHUNK   (16),
          .PRODUCTS(2)
      ) u_pair (
          .i_clk(i_clk),
          .i_en (i_en_down),
          .i_a  ($signed(taps[2*pp][c*SAMPLE_W+:SAMPLE_W])),
          .i_b  ($signed(weight_r[2*pp])),
          .i_a1 ($signed(taps[2*pp+1][c*SAMPLE_W+:SAMPLE_W])),
          .i_b1 ($signed(weight_r[2*pp+1])),
          .i_c  ('0),
          .o_sum(pair[pp])
      );
    end

    // The pair sums are added two at a time, each over two stages
    if (PAIRS > 1) begin : g_add
      logic signed [S_W-1:0] low;
      logic signed [S_W-1:0] high;

      rdg_stolt_add #(
          .WIDTH(S_W)
      ) u_low_add (
          .i_clk(i_clk),
          .i_en (i_en_down),
          .i_a  (pair[0]),
          .i_b  (pair[1]),
          .o_sum(low)
      );

      rdg_en_delay #(
          .WIDTH(S_W),
          .DEPTH(ADD_LAT)
      ) u_high_delay (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (i_en_down),
          .i_data (pair[PAIRS-1]),
          .o_data (high)
      );

      rdg_stolt_add #(
          .WIDTH(S_W)
      ) u_sum_add (
          .i_clk(i_clk),
          .i_en (i_en_down),
          .i_a  (low),
          .i_b  (high),
          .o_sum(sum_r)
      );
    end else begin : g_single
      rdg_en_delay #(
          .WIDTH(S_W),
          .DEPTH(2 * ADD_LAT)
      ) u_pair_delay (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (i_en_down),
          .i_data (pair[0]),
          .o_data (sum_r)
      );
    end

    // The rounding constant of the halved output enters as the addend
    rdg_mac #(
        .A_W  (WGT_W + 1),
        .B_W  (S_W),
        .OUT_W(UPROD_W),
        .SLICE(8),
        .CHUNK(18)
    ) u_uprod (
        .i_clk(i_clk),
        .i_en (i_en_down),
        .i_a  ($signed({1'b0, weight_w})),
        .i_b  (sum_r),
        .i_a1 ('0),
        .i_b1 ('0),
        .i_c  (UPROD_W'(1) <<< 31),
        .o_sum(uprod)
    );

    assign u_data[c*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'(uprod >>> 32);
  end

  // ---------------------------------------------------------------------------
  // Centring phase and rotation
  // ---------------------------------------------------------------------------
  // Only the fraction of a turn is kept from the centring product. The phase
  // is registered ahead of the sine table index, which would otherwise follow
  // the negation in the same cycle.
  logic        [   FS_W-1:0] fs_rot;
  logic signed [PPROD_W-1:0] pprod;
  phase_t                    restore_phase_r;
  trig_t                     sc_cos;
  trig_t                     sc_sin;
  trig_t                     rot_cos_r;
  trig_t                     rot_sin_r;
  cplx16_t                   rot_data;
  logic        [        1:0] rot_sat;
  logic                      bin_valid_out;

  rdg_en_delay #(
      .WIDTH(FS_W),
      .DEPTH(ST_FS_ROT - ST_RD)
  ) u_fs_rot_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en_down),
      .i_data (fs_rd_r),
      .o_data (fs_rot)
  );

  rdg_mac #(
      .A_W  (RSTEP_W + 1),
      .B_W  (FS_W + 2),
      .OUT_W(PPROD_W),
      .SLICE(9),
      .CHUNK(PPROD_W)
  ) u_pprod (
      .i_clk(i_clk),
      .i_en (i_en_down),
      .i_a  ($signed({1'b0, i_rstep})),
      .i_b  ($signed({1'b0, fs_rot, 1'b1})),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  ('0),
      .o_sum(pprod)
  );

  always_ff @(posedge i_clk) begin
    if (i_en_down) begin
      restore_phase_r <= PHASE_W'(-(PHASE_W'(pprod) << (PHASE_W - PPROD_W)));
    end
  end

  rdg_sincos u_sincos (
      .i_clk  (i_clk),
      .i_en   (i_en_down),
      .i_phase(restore_phase_r),
      .o_cos  (sc_cos),
      .o_sin  (sc_sin)
  );

  // Registered again, so the rotator's products start at a local register
  always_ff @(posedge i_clk) begin
    if (i_en_down) begin
      rot_cos_r <= sc_cos;
      rot_sin_r <= sc_sin;
    end
  end

  rdg_rotator u_rotator (
      .i_clk      (i_clk),
      .i_en       (i_en_down),
      .i_data     (u_data),
      .i_cos      (rot_cos_r),
      .i_sin      (rot_sin_r),
      .i_half     (1'b0),
      .o_data     (rot_data),
      .o_sat_count(rot_sat)
  );

  // ---------------------------------------------------------------------------
  // Invalid bins
  // ---------------------------------------------------------------------------
  rdg_en_delay #(
      .WIDTH(1),
      .DEPTH(ST_OUT - ST_RD)
  ) u_valid_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en_down),
      .i_data (o_valid_rd),
      .o_data (bin_valid_out)
  );

  assign o_data      = bin_valid_out ? rot_data : '0;
  assign o_sat_count = bin_valid_out ? rot_sat : 2'd0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic signed [       R0_W-1:0] r0_rd_r;
  logic                          prop_rd_r;
  logic signed [       R0_W-1:0] last_r0_r [LINE_SLOTS];
  logic        [ LINE_SLOTS-1:0] seen_r;
  logic        [LINE_SLOT_W-1:0] slot_rd_r;

  always_ff @(posedge i_clk) begin
    if (i_en_up) begin
      r0_rd_r   <= r0_pre;
      prop_rd_r <= prop_m1_r;
      slot_rd_r <= i_slot_pre;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
    end else if (i_en_up && i_v_rd) begin
      if (i_pos_rd == '0) begin
        seen_r[slot_rd_r] <= prop_rd_r;
      end else if (prop_rd_r) begin
        seen_r[slot_rd_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en_up && i_v_rd && prop_rd_r) begin
      last_r0_r[slot_rd_r] <= r0_rd_r;
    end
  end

  a_source_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_en_up && i_v_rd && prop_rd_r && (i_pos_rd != '0) && seen_r[slot_rd_r])
      |-> (r0_rd_r >= last_r0_r[slot_rd_r]));

  a_source_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_en_up && i_v_rd && o_valid_rd)
      |-> (int'(r0_rd_r) >= 2 * int'(i_pos_rd) - int'(i_band_start) - 1));
`endif

endmodule
