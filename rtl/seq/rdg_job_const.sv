// =============================================================================
// rdg_job_const.sv : per-job steering and Stolt constants
// =============================================================================

module rdg_job_const
  import rdg_pkg::*;
  import rdg_stolt_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic                      i_flush,
    // Descriptor fields and registers
    input  logic signed [       15:0] i_angle,
    input  logic        [       15:0] i_sound_speed,
    input  logic        [  LEN_W-1:0] i_rec_len,
    input  logic        [       15:0] i_demod,
    input  logic signed [  LEN_W-1:0] i_band_lo,
    input  logic signed [  LEN_W-1:0] i_band_hi,
    input  logic signed [       15:0] i_time_offset,
    input  logic        [       15:0] i_pitch,
    input  logic        [       15:0] i_rate,
    // Result
    output logic                      o_busy,
    output logic                      o_done,
    output job_const_t                o_const,
    // Stolt unit reciprocal
    output logic                      o_rcp_valid,
    output logic        [ MANT_W-1:0] o_rcp_mant,
    input  logic                      i_rcp_valid,
    input  logic        [RECIP_W-1:0] i_rcp_recip
);

  localparam int MUL_A_W = 48;
  localparam int MUL_B_W = 28;
  localparam int PROD_W = MUL_A_W + MUL_B_W;
  localparam int DIFF_LOW_W = MUL_A_W / 2;
  localparam int DIFF_HIGH_W = MUL_A_W - DIFF_LOW_W;
  localparam int CNT_W = 4;
  localparam logic [CNT_W-1:0] MUL_LAST = CNT_W'(10);
  localparam int MSB_W = 6;
  localparam int NORM_POS = MANT_W - 1;
  localparam int ANGLE_FRAC = 26;
  localparam int CO_SHIFT = ANGLE_FRAC - 24;

  typedef logic signed [MUL_A_W-1:0] wide_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic [MSB_W-1:0] msb_t;

  // Taylor coefficients of cos and sin in w = ANGLE^2, 2pi/65536 folded in
  localparam wide_t COS_C1 = 48'sd43406979202188;
  localparam wide_t COS_C2 = 48'sd35700809414326;
  localparam wide_t COS_C3 = 48'sd23490191047872;
  localparam wide_t COS_C4 = 48'sd33119841849787;
  localparam wide_t SIN_T0 = 48'sd27633741218861;
  localparam wide_t SIN_T1 = 48'sd22727841162686;
  localparam wide_t SIN_T2 = 48'sd22431480116651;
  localparam wide_t SIN_T3 = 48'sd21084746179262;
  localparam wide_t SIN_T4 = 48'sd23122011520744;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_ISSUE,
    ST_MUL_WAIT,
    ST_RCP_WAIT,
    ST_FINISH
  } state_e;

  typedef enum logic [4:0] {
    STEP_SQ,
    STEP_COS3,
    STEP_COS2,
    STEP_COS1,
    STEP_COS0,
    STEP_SIN3,
    STEP_SIN2,
    STEP_SIN1,
    STEP_SIN0,
    STEP_SIN,
    STEP_PR,
    STEP_RCP_C,
    STEP_RHO,
    STEP_D,
    STEP_D0,
    STEP_INC0,
    STEP_START0,
    STEP_INC_JUMP,
    STEP_START_JUMP,
    STEP_RCP_RHO,
    STEP_BQ,
    STEP_SQ_CONST
  } step_e;

  // ---------------------------------------------------------------------------
  // Job size
  // ---------------------------------------------------------------------------
  logic [LOG2N_W-1:0] log2_n;
  logic [LOG2N_W-1:0] log2_n_r;

  always_comb begin
    log2_n = LOG2N_W'(LOG2_N_MAX);
    for (int i = LOG2_N_MAX; i >= LOG2_N_MIN; i--) begin
      if ({1'b0, i_rec_len} <= (LEN_W + 1)'(1 << i)) begin
        log2_n = LOG2N_W'(i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Working registers
  // ---------------------------------------------------------------------------
  state_e                    state_r;
  step_e                     step_r;
  logic        [  CNT_W-1:0] mul_cnt_r;
  logic signed [MUL_B_W-1:0] w_r;
  wide_t                     horner_r;
  logic signed [MUL_B_W-1:0] cs_r;
  logic signed [MUL_B_W-1:0] sn_r;
  wide_t                     pr_r;
  wide_t                     rho_r;
  wide_t                     d_r;
  wide_t                     d0_r;
  logic        [RECIP_W-1:0] yc_r;
  logic        [RECIP_W-1:0] yr_r;
  msb_t                      ec_r;
  msb_t                      er_r;
  logic signed [       16:0] gd;
  logic signed [MUL_B_W-1:0] fb_r;
  logic signed [MUL_B_W-1:0] bm_r;
  // The band width is a multiple of 32, so its low bits are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    LEN_W:0] band_width;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [MUL_B_W-1:0] xref;
  logic signed [MUL_B_W-1:0] cs_next_r;

  assign gd = $signed({i_demod, 1'b0}) - 17'sd16384;
  // The descriptor fields are static for the job, so the values derived from
  // them are registered freely and settle long before the steps read them
  always_ff @(posedge i_clk) begin
    log2_n_r <= log2_n;
    fb_r     <= (MUL_B_W'($signed({1'b0, i_demod})) <<< log2_n_r) + (MUL_B_W'(i_band_lo) <<< 13);
    bm_r     <= MUL_B_W'(i_band_lo) - MUL_B_W'(i_band_hi);
  end
  assign band_width = (LEN_W + 1)'(i_band_hi) - (LEN_W + 1)'(i_band_lo) + (LEN_W + 1)'(1);
  assign xref = (i_angle < 0) ? MUL_B_W'(NUM_CH - 1) : '0;

  // ---------------------------------------------------------------------------
  // Step operands
  // ---------------------------------------------------------------------------
  logic                      step_is_rcp;
  wide_t                     mul_a;
  logic signed [MUL_B_W-1:0] mul_b;
  wide_t                     rcp_x;
  logic        [        6:0] shift;

  always_comb begin
    step_is_rcp = 1'b0;
    mul_a       = '0;
    mul_b       = '0;
    rcp_x       = '0;
    shift       = '0;
    unique case (step_r)
      STEP_SQ: begin
        mul_a = wide_t'(i_angle);
        mul_b = MUL_B_W'(i_angle);
      end
      STEP_COS3: begin
        mul_a = COS_C4;
        mul_b = w_r;
        shift = 7'd33;
      end
      STEP_COS2: begin
        mul_a = horner_r;
        mul_b = w_r;
        shift = 7'd31;
      end
      STEP_COS1: begin
        mul_a = horner_r;
        mul_b = w_r;
        shift = 7'd30;
      end
      STEP_COS0: begin
        mul_a = horner_r;
        mul_b = w_r;
        shift = 7'd47;
      end
      STEP_SIN3: begin
        mul_a = SIN_T4;
        mul_b = w_r;
        shift = 7'd33;
      end
      STEP_SIN2: begin
        mul_a = horner_r;
        mul_b = w_r;
        shift = 7'd32;
      end
      STEP_SIN1: begin
        mul_a = horner_r;
        mul_b = w_r;
        shift = 7'd31;
      end
      STEP_SIN0: begin
        mul_a = horner_r;
        mul_b = w_r;
        shift = 7'd29;
      end
      STEP_SIN: begin
        mul_a = horner_r;
        mul_b = MUL_B_W'(i_angle);
        shift = 7'd32;
      end
      STEP_PR: begin
        mul_a = wide_t'(i_pitch);
        mul_b = MUL_B_W'(i_rate);
      end
      STEP_RCP_C: begin
        step_is_rcp = 1'b1;
        rcp_x       = wide_t'(i_sound_speed);
      end
      STEP_RHO: begin
        mul_a = pr_r;
        mul_b = MUL_B_W'(yc_r);
        shift = 7'(ec_r) + 7'd9;
      end
      STEP_D: begin
        mul_a = rho_r;
        mul_b = sn_r;
        shift = 7'(ANGLE_FRAC - 2);
      end
      STEP_D0: begin
        mul_a = d_r;
        mul_b = xref;
      end
      STEP_INC0: begin
        mul_a = d_r;
        mul_b = fb_r;
        shift = 7'(log2_n_r) + 7'(48 - PHASE_W);
      end
      STEP_START0: begin
        mul_a = d0_r;
        mul_b = fb_r;
        shift = 7'(log2_n_r) + 7'(48 - PHASE_W);
      end
      STEP_INC_JUMP: begin
        mul_a = d_r;
        mul_b = bm_r;
        shift = 7'(log2_n_r) + 7'(35 - PHASE_W);
      end
      STEP_START_JUMP: begin
        mul_a = d0_r;
        mul_b = bm_r;
        shift = 7'(log2_n_r) + 7'(35 - PHASE_W);
      end
      STEP_RCP_RHO: begin
        step_is_rcp = 1'b1;
        rcp_x       = rho_r;
      end
      STEP_BQ: begin
        mul_a = wide_t'(yr_r);
        mul_b = MUL_B_W'(yr_r);
        shift = 7'(2 * er_r) - 7'(2 * log2_n_r) - 7'd22;
      end
      default: begin
        mul_a = wide_t'(yr_r);
        mul_b = sn_r;
        shift = 7'(er_r) - 7'(log2_n_r) - 7'd5;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Digit-serial multiplier
  // ---------------------------------------------------------------------------
  logic  mul_issue;
  logic  mul_first;
  logic  mul_digit_valid;
  // Every step result fits 48 bits after its shift in the supported ranges
  /* verilator lint_off UNUSEDSIGNAL */
  prod_t product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mul_issue       = (state_r == ST_ISSUE);
  assign mul_first       = (state_r == ST_MUL_WAIT) && (mul_cnt_r == '0);
  assign mul_digit_valid = (state_r == ST_MUL_WAIT) && (mul_cnt_r < CNT_W'(4));

  rdg_job_mul #(
      .MUL_A_W(MUL_A_W),
      .MUL_B_W(MUL_B_W)
  ) u_mul (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_issue      (mul_issue),
      .i_first      (mul_first),
      .i_digit_valid(mul_digit_valid),
      .i_digit_index(mul_cnt_r[1:0]),
      .i_mul_a      (mul_a),
      .i_mul_b      (mul_b),
      .i_shift      (shift),
      .o_result     (product)
  );

  // ---------------------------------------------------------------------------
  // Reciprocal normalization
  // ---------------------------------------------------------------------------
  msb_t  rcp_msb;
  msb_t  rcp_msb_r;
  wide_t rcp_x_r;
  logic  rcp_load_r;

  always_comb begin
    rcp_msb = '0;
    for (int b = 0; b < MUL_A_W - 1; b++) begin
      if (rcp_x[b]) begin
        rcp_msb = MSB_W'(b);
      end
    end
  end

  // The leading one is found in the issue cycle and the shift made in the
  // next, so the step select, the search and the shifter share no cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rcp_load_r  <= 1'b0;
      o_rcp_valid <= 1'b0;
      o_rcp_mant  <= '0;
      rcp_msb_r   <= '0;
    end else begin
      rcp_load_r  <= (state_r == ST_ISSUE) && step_is_rcp;
      o_rcp_valid <= rcp_load_r;
      if ((state_r == ST_ISSUE) && step_is_rcp) begin
        rcp_msb_r <= rcp_msb;
      end
      if (rcp_load_r) begin
        if (rcp_msb_r > MSB_W'(NORM_POS)) begin
          o_rcp_mant <= MANT_W'(rcp_x_r >> (rcp_msb_r - MSB_W'(NORM_POS)));
        end else begin
          o_rcp_mant <= MANT_W'(rcp_x_r << (MSB_W'(NORM_POS) - rcp_msb_r));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == ST_ISSUE) && step_is_rcp) begin
      rcp_x_r <= rcp_x;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  logic last_step;

  assign last_step = (step_r == STEP_SQ_CONST);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r   <= ST_IDLE;
      step_r    <= STEP_SQ;
      mul_cnt_r <= '0;
      o_done    <= 1'b0;
    end else begin
      o_done <= 1'b0;
      unique case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_SETUP;
            step_r  <= STEP_SQ;
          end
        end
        ST_SETUP: begin
          mul_cnt_r <= '0;
          state_r   <= ST_ISSUE;
        end
        ST_ISSUE: begin
          mul_cnt_r <= '0;
          state_r   <= step_is_rcp ? ST_RCP_WAIT : ST_MUL_WAIT;
        end
        ST_MUL_WAIT: begin
          if (mul_cnt_r == MUL_LAST) begin
            state_r <= last_step ? ST_FINISH : ST_ISSUE;
            step_r  <= step_e'(step_r + 1'b1);
          end else begin
            mul_cnt_r <= mul_cnt_r + CNT_W'(1);
          end
        end
        ST_RCP_WAIT: begin
          if (i_rcp_valid) begin
            state_r <= ST_ISSUE;
            step_r  <= step_e'(step_r + 1'b1);
          end
        end
        default: begin
          o_done  <= 1'b1;
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  assign o_busy = (state_r != ST_IDLE);

  // ---------------------------------------------------------------------------
  // Results of the steps
  // ---------------------------------------------------------------------------
  logic mul_done;
  logic rcp_done;

  assign mul_done = (state_r == ST_MUL_WAIT) && (mul_cnt_r == MUL_LAST);

  // Cosine
  // The difference is formed every cycle on its own adder, so no step select
  // lies before it, and is held in cs_r one cycle after its step.
  logic cs_pend_r;

  always_ff @(posedge i_clk) begin
    cs_next_r <= MUL_B_W'((wide_t'(1) <<< ANGLE_FRAC) - wide_t'(product));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cs_pend_r <= 1'b0;
    end else begin
      cs_pend_r <= mul_done && (step_r == STEP_COS0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (cs_pend_r) begin
      cs_r <= cs_next_r;
    end
  end

  // Horner and D0 differences in halves
  // A 48-bit subtraction does not fit the cycle in which the product is
  // written, so the halves are registered with the low borrow and joined in
  // the next cycle. The multiplier loads the joined Horner value one cycle
  // after the join, and d0_r is first read two steps later.
  logic                   horner_step;
  logic [    MUL_A_W-1:0] horner_coef;
  logic [    MUL_A_W-1:0] diff_minuend_r;
  logic [    MUL_A_W-1:0] diff_subtrahend;
  logic [    MUL_A_W-1:0] diff_joined;
  logic [    MUL_A_W-1:0] d0_base_r;
  logic [   DIFF_LOW_W:0] diff_low_r;
  logic [DIFF_HIGH_W-1:0] diff_high_r;
  logic                   horner_pend_r;
  logic                   d0_pend_r;

  always_comb begin
    horner_step = 1'b1;
    horner_coef = COS_C3;
    unique case (step_r)
      STEP_COS3: horner_coef = COS_C3;
      STEP_COS2: horner_coef = COS_C2;
      STEP_COS1: horner_coef = COS_C1;
      STEP_SIN3: horner_coef = SIN_T3;
      STEP_SIN2: horner_coef = SIN_T2;
      STEP_SIN1: horner_coef = SIN_T1;
      STEP_SIN0: horner_coef = SIN_T0;
      default:   horner_step = 1'b0;
    endcase
  end

  // The minuend is chosen at the issue, so no step select lies before the
  // subtraction
  always_ff @(posedge i_clk) begin
    if (state_r == ST_SETUP) begin
      d0_base_r <= MUL_A_W'((wide_t'(i_rec_len) <<< 33) + (wide_t'(i_time_offset) <<< 28));
    end
    if (state_r == ST_ISSUE) begin
      diff_minuend_r <= (step_r == STEP_D0) ? d0_base_r : horner_coef;
    end
  end

  assign diff_subtrahend = MUL_A_W'(wide_t'(product));
  assign diff_joined = {
    diff_high_r - DIFF_HIGH_W'(diff_low_r[DIFF_LOW_W]), diff_low_r[DIFF_LOW_W-1:0]
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      horner_pend_r <= 1'b0;
      d0_pend_r     <= 1'b0;
    end else begin
      horner_pend_r <= mul_done && horner_step;
      d0_pend_r     <= mul_done && (step_r == STEP_D0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (mul_done && (horner_step || (step_r == STEP_D0))) begin
      diff_low_r  <= (DIFF_LOW_W + 1)'(diff_minuend_r[DIFF_LOW_W-1:0]) -
                     (DIFF_LOW_W + 1)'(diff_subtrahend[DIFF_LOW_W-1:0]);
      diff_high_r <= diff_minuend_r[MUL_A_W-1:DIFF_LOW_W] - diff_subtrahend[MUL_A_W-1:DIFF_LOW_W];
    end
    if (horner_pend_r) begin
      horner_r <= wide_t'(diff_joined);
    end
    if (d0_pend_r) begin
      d0_r <= wide_t'(diff_joined);
    end
  end

  assign rcp_done = (state_r == ST_RCP_WAIT) && i_rcp_valid;

  always_ff @(posedge i_clk) begin
    if (mul_done) begin
      unique case (step_r)
        STEP_SQ:         w_r <= MUL_B_W'(product);
        STEP_SIN:        sn_r <= MUL_B_W'(product);
        STEP_PR:         pr_r <= wide_t'(product);
        STEP_RHO:        rho_r <= wide_t'(product);
        STEP_D:          d_r <= wide_t'(product);
        STEP_INC0:       o_const.p2_inc0 <= PHASE_W'(product);
        STEP_START0:     o_const.p2_start0 <= PHASE_W'(product);
        STEP_INC_JUMP:   o_const.p2_inc_jump <= PHASE_W'(product);
        STEP_START_JUMP: o_const.p2_start_jump <= PHASE_W'(product);
        STEP_BQ:         o_const.bq <= BQ_W'(product);
        STEP_SQ_CONST:   o_const.sq <= SQ_W'(product);
        default:         ;
      endcase
    end

    if (rcp_done) begin
      if (step_r == STEP_RCP_C) begin
        yc_r <= i_rcp_recip;
        ec_r <= rcp_msb_r;
      end else begin
        yr_r <= i_rcp_recip;
        er_r <= rcp_msb_r;
      end
    end

    if (state_r == ST_FINISH) begin
      o_const.p2_inc_step    <= PHASE_W'(d_r >>> (log2_n_r + LOG2N_W'(34 - PHASE_W)));
      o_const.p2_start_step  <= PHASE_W'(d0_r >>> (log2_n_r + LOG2N_W'(34 - PHASE_W)));
      o_const.p1_inc         <= -(PHASE_W'(1) << (6'(PHASE_W - 1) - 6'(log2_n_r)));
      o_const.p2_half_strips <= band_width[LEN_W:5];
      o_const.f_base         <= FBASE_W'((wide_t'(gd) <<< log2_n_r) >>> 7);
      o_const.row_lo         <= ROW_W'(i_band_lo) + ROW_W'(1 << (log2_n_r - 1'b1));
      o_const.row_hi         <= ROW_W'(i_band_hi) + ROW_W'(1 << (log2_n_r - 1'b1));
      o_const.rstep          <= RSTEP_W'(i_rec_len) << (LOG2N_W'(LOG2_N_MAX) - log2_n_r);
      o_const.log2_n         <= log2_n_r;
      o_const.co             <= CO_W'(cs_r >>> CO_SHIFT);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE));

  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_ISSUE && !step_is_rcp) |-> (shift < 7'd64));

  a_difference_joined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mul_first |-> !horner_pend_r && !d0_pend_r);

  a_no_stray_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rcp_valid |-> o_busy);

  // Length of the step sequence
  // A multiply step is its issue cycle and MUL_LAST + 1 digit cycles. A
  // reciprocal step is its issue cycle, the normalization and request
  // registers and the shared reciprocal, which the idle Stolt unit answers
  // after its request register and one stage per result bit. Two cycles of
  // start and setup come before the steps and one finish cycle after them,
  // 303 cycles in all at the top level.
  localparam int NUM_STEPS = int'(STEP_SQ_CONST) + 1;
  localparam int NUM_RCP_STEPS = 2;  // RCP_C, RCP_RHO
  localparam int MUL_STEP_CYCLES = 1 + int'(MUL_LAST) + 1;
  localparam int RCP_LATENCY = 1 + RECIP_W;
  localparam int RCP_STEP_CYCLES = 3 + RCP_LATENCY;
  localparam int CONST_CYCLES = 2 + (NUM_STEPS - NUM_RCP_STEPS) * MUL_STEP_CYCLES +
                                NUM_RCP_STEPS * RCP_STEP_CYCLES + 1;

  a_rcp_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_rcp_valid |-> ##[1:RCP_LATENCY] i_rcp_valid);

  a_const_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_start |-> ##[1:CONST_CYCLES] o_done);
`endif

endmodule
