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
    localparam int Q_W            = RADICAND_W - 1,
    localparam int BAND_W         = FFT_MAX_LOG2 + 2,
    localparam int TAG_W          = LOAD_STRIP_W + POS_W + LINE_SLOT_W
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_flush,
    input  logic                          i_en_up,
    input  logic                          i_en_down,
    // Constants
    input  logic        [        B_W-1:0] i_b_factor,
    input  logic signed [    FBASE_W-1:0] i_f_base,
    input  logic        [    RSTEP_W-1:0] i_rstep,
    input  logic        [     BAND_W-2:0] i_band_start,
    input  logic        [     BAND_W-2:0] i_band_last,
    input  logic                          i_sinc,
    // Issued position, stage 1
    input  logic        [            2:0] i_strip1,
    input  logic        [LINE_SLOT_W-1:0] i_slot1,
    // Fo of the source frequency stage and of the weight stage
    input  logic signed [    FBASE_W-1:0] i_fo_fs,
    input  logic        [ STOLT_FO_W-1:0] i_fo_y,
    // Shared term a Fo^2, stage 10
    input  logic        [        Q_W-1:0] i_q,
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
  localparam int ST_Q = 10;
  localparam int KX_SQ_LAT = 3;
  localparam int ST_RD = stolt_read_stage(ITER_PER_STAGE);
  localparam int ST_TAP = ST_RD + 3;
  localparam int TAP_LAT = 4;
  localparam int ADD_LAT = 2;
  localparam int ST_S = ST_TAP + TAP_LAT + 2 * ADD_LAT;
  localparam int ST_Y = ST_RD + RECIP_STAGES;
  localparam int WPROD_LAT = 4;
  localparam int ST_W = ST_Y + WPROD_LAT + 1;
  localparam int U_LAT = 5;
  localparam int ST_U = ST_W + U_LAT;
  localparam int PPROD_LAT = 3;
  localparam int ST_FS_ROT = ST_U - 1 - SINCOS_LAT - 1 - PPROD_LAT;
  localparam int ROT_LAT = 5;
  localparam int ST_OUT = ST_U + ROT_LAT;
  localparam int FO_W = STOLT_FO_W;
  localparam int MU_W = 12;
  localparam int WEIGHT_W = 16;
  // A row of weights sums to at most 24078 in magnitude, so every pair sum
  // and S stay below 2^30 in magnitude and fit 31 bits
  localparam int PAIR_W = 31;
  localparam int S_W = 31;
  localparam int WGT_W = 19;
  localparam int UPROD_W = S_W + WGT_W + 1;
  localparam int WPROD_W = FO_W + RECIP_W + 2;
  localparam int PPROD_W = PHASE_W - 8;
  localparam int J_W = ROOT_W + 3;
  localparam int R0_W = J_W - MU_W;
  localparam int SINC_INDEX_W = 7;
  localparam logic [WEIGHT_W-1:0] UNIT_WEIGHT = WEIGHT_W'(1 << 14);

  // The top level times its control pipeline by the package's stage count
  if (ST_OUT != stolt_out_stage(ITER_PER_STAGE)) begin : g_bad_stages
    $error("rdg_stolt_lane: output stage %0d differs from the package", ST_OUT);
  end

  // ---------------------------------------------------------------------------
  // Column term m^2 B
  // ---------------------------------------------------------------------------
  logic        [           6:0] line1;
  logic signed [           7:0] kx1;
  // The sign bit of the square is always 0
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [          13:0] kx_sq;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [          12:0] kx_sq_q;
  logic signed [RADICAND_W-1:0] radicand;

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
      .DEPTH(ST_Q - 1 - KX_SQ_LAT)
  ) u_kx_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en_up),
      .i_data (13'(kx_sq)),
      .o_data (kx_sq_q)
  );

  rdg_mac #(
      .A_W  (14),
      .B_W  (B_W + 1),
      .OUT_W(RADICAND_W),
      .SLICE(10),
      .CHUNK(17)
  ) u_radicand (
      .i_clk(i_clk),
      .i_en (i_en_up),
      .i_a  ($signed({1'b0, kx_sq_q})),
      .i_b  ($signed({1'b0, i_b_factor})),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  ($signed(RADICAND_W'(i_q))),
      .o_sum(radicand)
  );

  // ---------------------------------------------------------------------------
  // Source frequency
  // ---------------------------------------------------------------------------
  logic [ROOT_W-1:0] fs_src;

  rdg_sqrt #(
      .IN_W          (RADICAND_W),
      .ITER_PER_STAGE(ITER_PER_STAGE)
  ) u_sqrt (
      .i_clk     (i_clk),
      .i_en      (i_en_up),
      .i_radicand(RADICAND_W'(radicand)),
      .o_root    (fs_src)
  );

  // ---------------------------------------------------------------------------
  // Source position
  // ---------------------------------------------------------------------------
  logic signed [   J_W-1:0] js;
  logic        [       4:0] msb;
  logic signed [   J_W-1:0] js_m1_r;
  logic                     prop_m1_r;
  logic        [       4:0] msb_m1_r;
  logic        [MANT_W-1:0] mant_m1_r;

  // The source frequency is taken half a root unit above the truncated root
  // here and in the centring phase, which removes the bias of the truncation.
  assign js = $signed(
      {2'b0, fs_src, 1'b1}
  ) - (J_W'(i_f_base) <<< 5) - J_W'({i_band_start, MU_W'(0)});

  always_comb begin
    msb = '0;
    for (int b = 0; b < ROOT_W; b++) begin
      if (fs_src[b]) begin
        msb = 5'(b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en_up) begin
      js_m1_r   <= js;
      prop_m1_r <= (i_fo_fs > 0);
      msb_m1_r  <= msb;
      mant_m1_r <= MANT_W'(fs_src) << (5'(MANT_W - 1) - msb);
    end
  end

  logic signed [  R0_W-1:0] r0_pre;
  logic                     valid_pre;
  logic        [BAND_W-1:0] top_pre;

  assign r0_pre    = R0_W'(js_m1_r >>> MU_W);
  assign o_valid_pre = valid_pre;
  assign valid_pre = prop_m1_r && (r0_pre >= 0) && (r0_pre <= $signed(R0_W'(i_band_last)));
  assign top_pre   = BAND_W'(r0_pre) + (i_sinc ? BAND_W'(3) : BAND_W'(1));

  logic [  MU_W-1:0] mu_rd_r;
  logic [MANT_W-1:0] mant_rd_r;
  logic [       4:0] msb_rd_r;

  always_ff @(posedge i_clk) begin
    if (i_en_up) begin
      mu_rd_r   <= js_m1_r[MU_W-1:0];
      mant_rd_r <= mant_m1_r;
      msb_rd_r  <= msb_m1_r;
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
  logic        [ MANT_W-1:0] recip_mant;
  logic        [ MANT_W-1:0] mant_tap;
  logic        [RECIP_W-1:0] recip;
  logic signed [WPROD_W-1:0] wprod;
  logic        [        4:0] msb_rot;
  logic        [        4:0] msb_w;
  logic        [  WGT_W-1:0] weight_w_r;

  assign recip_mant = i_share_sel ? i_share_mant : mant_rd_r;

  rdg_recip #(
      .MANT_W        (MANT_W),
      .ITER_PER_STAGE(ITER_PER_STAGE),
      .TAP           (ST_FS_ROT - ST_RD - 2)
  ) u_recip (
      .i_clk     (i_clk),
      .i_en      (i_en_down),
      .i_mant    (recip_mant),
      .o_recip   (recip),
      .o_mant_tap(mant_tap)
  );

  assign o_recip = recip;

  rdg_mac #(
      .A_W  (FO_W + 1),
      .B_W  (RECIP_W + 1),
      .OUT_W(WPROD_W),
      .SLICE(9),
      .CHUNK(24)
  ) u_wprod (
      .i_clk(i_clk),
      .i_en (i_en_down),
      .i_a  ($signed({1'b0, i_fo_y})),
      .i_b  ($signed({1'b0, recip})),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  ('0),
      .o_sum(wprod)
  );

  rdg_en_delay #(
      .WIDTH(5),
      .DEPTH(ST_FS_ROT - 1 - ST_RD)
  ) u_msb_rot_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en_down),
      .i_data (msb_rd_r),
      .o_data (msb_rot)
  );

  rdg_en_delay #(
      .WIDTH(5),
      .DEPTH(ST_W - ST_FS_ROT)
  ) u_msb_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en_down),
      .i_data (msb_rot),
      .o_data (msb_w)
  );

  always_ff @(posedge i_clk) begin
    if (i_en_down) begin
      weight_w_r <= WGT_W'(wprod >>> (msb_w + 5'd4));
    end
  end

  // ---------------------------------------------------------------------------
  // Weighted sum of the taps and weighted sample, per component
  // ---------------------------------------------------------------------------
  cplx16_t u_data;

  for (genvar c = 0; c < 2; c++) begin : g_part
    logic signed [ PAIR_W-1:0] pair  [PAIRS];
    logic signed [    S_W-1:0] sum_r;
    logic signed [    S_W-1:0] sum_w;
    logic signed [UPROD_W-1:0] uprod;

    for (genvar pp = 0; pp < PAIRS; pp++) begin : g_pair
      rdg_mac #(
          .A_W     (SAMPLE_W),
          .B_W     (WEIGHT_W),
          .OUT_W   (PAIR_W),
          .SLICE   (8),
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

    rdg_en_delay #(
        .WIDTH(S_W),
        .DEPTH(ST_W - ST_S)
    ) u_sum_delay (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_en_down),
        .i_data (sum_r),
        .o_data (sum_w)
    );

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
        .i_a  ($signed({1'b0, weight_w_r})),
        .i_b  (sum_w),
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
  // the negation in the same cycle. The source frequency waits for the weight
  // instead of the wider sine and cosine. It is taken back from the
  // mantissa that the reciprocal carries, shifted down by the leading-one
  // index, which restores it exactly, rather than carried in a delay line of
  // its own.
  logic        [ ROOT_W-1:0] fs_rot_r;
  logic signed [PPROD_W-1:0] pprod;
  phase_t                    restore_phase_r;
  trig_t                     sc_cos;
  trig_t                     sc_sin;
  trig_t                     rot_cos_r;
  trig_t                     rot_sin_r;
  cplx16_t                   rot_data;
  logic        [        1:0] rot_sat;
  logic                      bin_valid_out;

  always_ff @(posedge i_clk) begin
    if (i_en_down) begin
      fs_rot_r <= ROOT_W'(mant_tap >> (5'(MANT_W - 1) - msb_rot));
    end
  end

  rdg_mac #(
      .A_W  (RSTEP_W + 1),
      .B_W  (ROOT_W + 2),
      .OUT_W(PPROD_W),
      .SLICE(9),
      .CHUNK(PPROD_W)
  ) u_pprod (
      .i_clk(i_clk),
      .i_en (i_en_down),
      .i_a  ($signed({1'b0, i_rstep})),
      .i_b  ($signed({1'b0, fs_rot_r, 1'b1})),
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
