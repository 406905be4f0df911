// =============================================================================
// rdg_stolt_lane.sv : Stolt mapping, column buffer and interpolation of a lane
// =============================================================================

module rdg_stolt_lane
  import rdg_pkg::*;
  import rdg_stolt_pkg::*;
#(
    parameter  int NUM_LANES      = 4,
    parameter  int FFT_MAX_LOG2   = 10,
    parameter  int LANE           = 0,
    parameter  int ITER_PER_STAGE = 1,
    localparam int LINE_SLOTS     = LINES_IN_FLIGHT / NUM_LANES,
    localparam int LINE_SLOT_W    = $clog2(LINE_SLOTS),
    localparam int Q_W            = RADICAND_W - 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_en,
    // Constants
    input  logic        [        B_W-1:0] i_b_factor,
    input  logic signed [    FBASE_W-1:0] i_f_base,
    input  logic signed [      ROW_W-1:0] i_row_lo,
    input  logic signed [      ROW_W-1:0] i_row_hi,
    input  logic        [    RSTEP_W-1:0] i_rstep,
    // Issued position, stage 1
    input  logic        [            2:0] i_strip1,
    input  logic        [LINE_SLOT_W-1:0] i_slot1,
    input  logic signed [    FBASE_W-1:0] i_fo1,
    // Shared term a Fo^2, stage 10
    input  logic        [        Q_W-1:0] i_q,
    // Read stage
    input  logic                          i_v16,
    input  logic        [      POS_W-1:0] i_pos16,
    input  logic        [LINE_SLOT_W-1:0] i_slot16,
    output logic                          o_bin_valid16,
    output logic        [      POS_W-1:0] o_need_row16,
    // Column load
    input  logic                          i_wr_en,
    input  logic        [      POS_W-1:0] i_wr_row,
    input  logic        [LINE_SLOT_W-1:0] i_wr_slot,
    input  cplx16_t                       i_wr_data,
    // Shared reciprocal
    input  logic                          i_share_sel,
    input  logic        [     MANT_W-1:0] i_share_mant,
    output logic        [    RECIP_W-1:0] o_recip,
    // Result, stage 35
    output cplx16_t                       o_data,
    output logic        [            1:0] o_sat_count
);

  localparam int SQRT_STAGES = (ROOT_W + ITER_PER_STAGE - 1) / ITER_PER_STAGE;
  localparam int RECIP_STAGES = (RECIP_W + ITER_PER_STAGE - 1) / ITER_PER_STAGE;
  localparam int SINCOS_LAT = 7;
  localparam int ST_Q = 10;
  localparam int ST_FS = ST_Q + 5 + SQRT_STAGES;
  localparam int ST_RD = ST_FS + 1;
  localparam int ST_T = ST_RD + 6;
  localparam int ST_Y = ST_RD + RECIP_STAGES;
  localparam int ST_W = ST_Y + 5;
  localparam int ST_U = ST_W + 5;
  localparam int ST_SC = ST_RD + 3 + SINCOS_LAT;
  localparam int ST_OUT = ST_U + 5;
  localparam int HALF_W = FFT_MAX_LOG2 - 1;
  localparam int ADDR_W = LINE_SLOT_W + HALF_W;
  localparam int BANK_DEPTH = LINE_SLOTS << HALF_W;
  localparam int FO_W = 20;
  localparam int MU_W = 12;
  localparam int T_W = 30;
  localparam int WGT_W = 19;
  localparam int UPROD_W = T_W + WGT_W;
  localparam int WPROD_W = FO_W + RECIP_W + 2;
  localparam int WPROD_LAT = 4;
  localparam int PPROD_W = PHASE_W - 9;
  localparam int J_W = ROOT_W + 1;

  // ---------------------------------------------------------------------------
  // Column term m^2 B
  // ---------------------------------------------------------------------------
  logic        [           6:0] line1;
  logic signed [           7:0] kx1;
  logic        [          12:0] kx_sq;
  logic        [          12:0] kx_sq_r;
  logic        [          12:0] kx_sq_q;
  logic signed [RADICAND_W-1:0] radicand;

  assign line1 = {i_strip1, 4'((32'(i_slot1) * NUM_LANES) + LANE)};
  assign kx1   = line1[6] ? ($signed({1'b0, line1}) - 8'sd128) : $signed({1'b0, line1});
  assign kx_sq = 13'(kx1 * kx1);

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      kx_sq_r <= kx_sq;
    end
  end

  rdg_en_delay #(
      .WIDTH(13),
      .DEPTH(ST_Q - 2)
  ) u_kx_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en),
      .i_data (kx_sq_r),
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
      .i_en (i_en),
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
  logic [ROOT_W-1:0] fs15;
  logic signed [FBASE_W-1:0] fo15;

  rdg_sqrt #(
      .IN_W          (RADICAND_W),
      .ITER_PER_STAGE(ITER_PER_STAGE)
  ) u_sqrt (
      .i_clk     (i_clk),
      .i_en      (i_en),
      .i_radicand(RADICAND_W'(radicand)),
      .o_root    (fs15)
  );

  rdg_en_delay #(
      .WIDTH(FBASE_W),
      .DEPTH(ST_FS - 1)
  ) u_fo_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en),
      .i_data (i_fo1),
      .o_data (fo15)
  );

  // ---------------------------------------------------------------------------
  // Source row, validity and normalization
  // ---------------------------------------------------------------------------
  logic signed [J_W-1:0] js;
  logic signed [J_W-13:0] j0;
  logic [4:0] msb;
  logic bin_valid;
  logic has_next;

  assign js = $signed({1'b0, fs15}) - (J_W'(i_f_base) <<< 4);
  assign j0 = js[J_W-1:12];
  assign bin_valid = (fo15 > 0) && (j0 >= $signed(
      (J_W - 12)'(i_row_lo)
  )) && (j0 <= $signed(
      (J_W - 12)'(i_row_hi)
  ));
  assign has_next = (j0 < $signed((J_W - 12)'(i_row_hi)));

  always_comb begin
    msb = '0;
    for (int b = 0; b < ROOT_W; b++) begin
      if (fs15[b]) begin
        msb = 5'(b);
      end
    end
  end

  logic [POS_W-1:0] j0_r;
  logic [POS_W-1:0] need_row_r;
  logic [MU_W-1:0] mu_r;
  logic bin_valid_r;
  logic has_next_r;
  logic [4:0] msb_r;
  logic [MANT_W-1:0] mant_r;
  logic [ROOT_W-1:0] fs_r;
  logic [FO_W-1:0] fo_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      j0_r        <= POS_W'(j0);
      need_row_r  <= has_next ? (POS_W'(j0) + POS_W'(1)) : POS_W'(j0);
      mu_r        <= js[MU_W-1:0];
      bin_valid_r <= bin_valid;
      has_next_r  <= has_next;
      msb_r       <= msb;
      mant_r      <= MANT_W'(fs15) << (5'(MANT_W - 1) - msb);
      fs_r        <= fs15;
      fo_r        <= FO_W'(fo15);
    end
  end

  assign o_bin_valid16 = bin_valid_r;
  // The needed row is registered because it feeds the load wait of every lane,
  // which enables the whole pipeline.
  assign o_need_row16  = need_row_r;

  // ---------------------------------------------------------------------------
  // Column buffer, even and odd rows
  // ---------------------------------------------------------------------------
  logic                 rd_en;
  logic    [ADDR_W-1:0] even_rd_addr;
  logic    [ADDR_W-1:0] odd_rd_addr;
  logic    [ADDR_W-1:0] wr_addr;
  logic    [HALF_W-1:0] even_row;
  cplx16_t              even_rdata;
  cplx16_t              odd_rdata;
  cplx16_t              even_hold_r;
  cplx16_t              odd_hold_r;
  logic                 rd_d1_r;

  assign rd_en        = i_en && i_v16 && bin_valid_r;
  assign even_row     = HALF_W'((j0_r + POS_W'(1)) >> 1);
  assign even_rd_addr = {i_slot16, even_row};
  assign odd_rd_addr  = {i_slot16, HALF_W'(j0_r >> 1)};
  assign wr_addr      = {i_wr_slot, HALF_W'(i_wr_row >> 1)};

  rdg_ram_2p #(
      .WIDTH(2 * SAMPLE_W),
      .DEPTH(BANK_DEPTH)
  ) u_even_bank (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_en && !i_wr_row[0]),
      .i_wr_addr(wr_addr),
      .i_wdata  (i_wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(even_rd_addr),
      .o_rdata  (even_rdata)
  );

  rdg_ram_2p #(
      .WIDTH(2 * SAMPLE_W),
      .DEPTH(BANK_DEPTH)
  ) u_odd_bank (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_en && i_wr_row[0]),
      .i_wr_addr(wr_addr),
      .i_wdata  (i_wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(odd_rd_addr),
      .o_rdata  (odd_rdata)
  );

  // The RAM output is valid one cycle after the read only, so it is held
  // for a stall that follows the read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_d1_r <= 1'b0;
    end else begin
      rd_d1_r <= rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_d1_r) begin
      even_hold_r <= even_rdata;
      odd_hold_r  <= odd_rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Interpolation
  // ---------------------------------------------------------------------------
  logic                     odd17_r;
  logic                     next17_r;
  logic                     odd18_r;
  logic                     next18_r;
  logic        [  MU_W-1:0] mu17_r;
  logic        [  MU_W-1:0] mu18_r;
  logic        [  MU_W-1:0] mu19_r;
  cplx16_t                  even_word_r;
  cplx16_t                  odd_word_r;
  cplx16_t                  x0_word;
  cplx16_t                  x1_word;
  cplx16_t                  x0_r;
  logic signed [SAMPLE_W:0] diff_re_r;
  logic signed [SAMPLE_W:0] diff_im_r;
  logic signed [   T_W-1:0] t_re;
  logic signed [   T_W-1:0] t_im;

  // The macro output arrives late in the cycle, so it is registered before
  // any arithmetic.
  assign x0_word = odd18_r ? odd_word_r : even_word_r;
  assign x1_word = !next18_r ? '0 : (odd18_r ? even_word_r : odd_word_r);

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      odd17_r     <= j0_r[0];
      next17_r    <= has_next_r;
      mu17_r      <= mu_r;

      even_word_r <= rd_d1_r ? even_rdata : even_hold_r;
      odd_word_r  <= rd_d1_r ? odd_rdata : odd_hold_r;
      odd18_r     <= odd17_r;
      next18_r    <= next17_r;
      mu18_r      <= mu17_r;

      x0_r        <= x0_word;
      diff_re_r   <= (SAMPLE_W + 1)'(x1_word.re) - (SAMPLE_W + 1)'(x0_word.re);
      diff_im_r   <= (SAMPLE_W + 1)'(x1_word.im) - (SAMPLE_W + 1)'(x0_word.im);
      mu19_r      <= mu18_r;
    end
  end

  rdg_mac #(
      .A_W  (SAMPLE_W + 1),
      .B_W  (MU_W + 1),
      .OUT_W(T_W),
      .SLICE(9),
      .CHUNK(T_W)
  ) u_interp_re (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  (diff_re_r),
      .i_b  ($signed({1'b0, mu19_r})),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  (T_W'(x0_r.re) <<< MU_W),
      .o_sum(t_re)
  );

  rdg_mac #(
      .A_W  (SAMPLE_W + 1),
      .B_W  (MU_W + 1),
      .OUT_W(T_W),
      .SLICE(9),
      .CHUNK(T_W)
  ) u_interp_im (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  (diff_im_r),
      .i_b  ($signed({1'b0, mu19_r})),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  (T_W'(x0_r.im) <<< MU_W),
      .o_sum(t_im)
  );

  // ---------------------------------------------------------------------------
  // Obliquity weight
  // ---------------------------------------------------------------------------
  logic [MANT_W-1:0] recip_mant;
  logic [RECIP_W-1:0] recip;
  logic [FO_W-1:0] fo_y;
  logic [4:0] msb_y;
  logic signed [WPROD_W-1:0] wprod;
  logic [4:0] msb_w;
  logic [WGT_W-1:0] weight_r;

  assign recip_mant = i_share_sel ? i_share_mant : mant_r;

  rdg_recip #(
      .MANT_W        (MANT_W),
      .ITER_PER_STAGE(ITER_PER_STAGE)
  ) u_recip (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_mant (recip_mant),
      .o_recip(recip)
  );

  assign o_recip = recip;

  rdg_en_delay #(
      .WIDTH(FO_W + 5),
      .DEPTH(ST_Y - ST_RD)
  ) u_fo_y_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en),
      .i_data ({fo_r, msb_r}),
      .o_data ({fo_y, msb_y})
  );

  rdg_mac #(
      .A_W  (FO_W + 1),
      .B_W  (RECIP_W + 1),
      .OUT_W(WPROD_W),
      .SLICE(9),
      .CHUNK(24)
  ) u_wprod (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  ($signed({1'b0, fo_y})),
      .i_b  ($signed({1'b0, recip})),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  ('0),
      .o_sum(wprod)
  );

  rdg_en_delay #(
      .WIDTH(5),
      .DEPTH(WPROD_LAT)
  ) u_msb_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en),
      .i_data (msb_y),
      .o_data (msb_w)
  );

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      weight_r <= WGT_W'(wprod >>> (msb_w + 5'd4));
    end
  end

  // ---------------------------------------------------------------------------
  // Weighted sample
  // ---------------------------------------------------------------------------
  logic signed [T_W-1:0] t_re_w;
  logic signed [T_W-1:0] t_im_w;
  logic signed [UPROD_W-1:0] uprod_re;
  logic signed [UPROD_W-1:0] uprod_im;
  cplx16_t u_data;

  rdg_en_delay #(
      .WIDTH(2 * T_W),
      .DEPTH(ST_W - ST_T)
  ) u_t_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en),
      .i_data ({t_re, t_im}),
      .o_data ({t_re_w, t_im_w})
  );

  // The rounding constant of the halved output enters as the addend
  rdg_mac #(
      .A_W  (WGT_W + 1),
      .B_W  (T_W),
      .OUT_W(UPROD_W),
      .SLICE(10),
      .CHUNK(17)
  ) u_uprod_re (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  ($signed({1'b0, weight_r})),
      .i_b  (t_re_w),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  (UPROD_W'(1) <<< 29),
      .o_sum(uprod_re)
  );

  rdg_mac #(
      .A_W  (WGT_W + 1),
      .B_W  (T_W),
      .OUT_W(UPROD_W),
      .SLICE(10),
      .CHUNK(17)
  ) u_uprod_im (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  ($signed({1'b0, weight_r})),
      .i_b  (t_im_w),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  (UPROD_W'(1) <<< 29),
      .o_sum(uprod_im)
  );

  assign u_data.re = SAMPLE_W'(uprod_re >>> 30);
  assign u_data.im = SAMPLE_W'(uprod_im >>> 30);

  // ---------------------------------------------------------------------------
  // Centring phase and rotation
  // ---------------------------------------------------------------------------
  // Only the fraction of a turn is kept from the centring product
  logic signed [PPROD_W-1:0] pprod;
  phase_t restore_phase;
  trig_t sc_cos;
  trig_t sc_sin;
  trig_t rot_cos;
  trig_t rot_sin;
  cplx16_t rot_data;
  logic [1:0] rot_sat;
  logic bin_valid_out;

  rdg_mac #(
      .A_W  (RSTEP_W + 1),
      .B_W  (ROOT_W + 1),
      .OUT_W(PPROD_W),
      .SLICE(9),
      .CHUNK(PPROD_W)
  ) u_pprod (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  ($signed({1'b0, i_rstep})),
      .i_b  ($signed({1'b0, fs_r})),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  ('0),
      .o_sum(pprod)
  );

  assign restore_phase = PHASE_W'(-(PHASE_W'(pprod) << (PHASE_W - 23)));

  rdg_sincos u_sincos (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_phase(restore_phase),
      .o_cos  (sc_cos),
      .o_sin  (sc_sin)
  );

  rdg_en_delay #(
      .WIDTH(2 * TRIG_W),
      .DEPTH(ST_U - ST_SC)
  ) u_trig_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en),
      .i_data ({sc_cos, sc_sin}),
      .o_data ({rot_cos, rot_sin})
  );

  rdg_rotator u_rotator (
      .i_clk      (i_clk),
      .i_en       (i_en),
      .i_data     (u_data),
      .i_cos      (rot_cos),
      .i_sin      (rot_sin),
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
      .i_en   (i_en),
      .i_data (bin_valid_r),
      .o_data (bin_valid_out)
  );

  assign o_data      = bin_valid_out ? rot_data : '0;
  assign o_sat_count = bin_valid_out ? rot_sat : 2'd0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [POS_W-1:0] last_j0_r[LINE_SLOTS];
  logic [LINE_SLOTS-1:0] seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
    end else if (i_en && i_v16) begin
      if (i_pos16 == '0) begin
        seen_r[i_slot16] <= bin_valid_r;
      end else if (bin_valid_r) begin
        seen_r[i_slot16] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en && i_v16 && bin_valid_r) begin
      last_j0_r[i_slot16] <= j0_r;
    end
  end

  a_source_not_below_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_en && i_v16 && bin_valid_r) |-> (j0_r >= i_pos16));

  a_source_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_en && i_v16 && bin_valid_r && (i_pos16 != '0) && seen_r[i_slot16])
      |-> (j0_r >= last_j0_r[i_slot16]));
`endif

endmodule
