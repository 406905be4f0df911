// =============================================================================
// rdg_health_stats.sv : channel energy, median and dead and hot marks
// =============================================================================

module rdg_health_stats
  import rdg_pkg::*;
  import rdg_afe_pkg::PHASE_W;
  import rdg_health_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Shadowed thresholds, taken at the record start
    input logic [    ENERGY_W-1:0] i_floor,
    input logic [     RATIO_W-1:0] i_dead_ratio,
    input logic [     RATIO_W-1:0] i_hot_ratio,
    input logic [ OVR_LIMIT_W-1:0] i_ovr_limit,
    input logic [IMP_THRESH_W-1:0] i_threshold,

    // Record stream at the writer input
    input logic                      i_acq_start,
    input logic                      i_smp_valid,
    input logic    [    PHASE_W-1:0] i_smp_phase,
    input logic    [      LEN_W-1:0] i_smp_index,
    input cplx16_t                   i_smp_data [AFE_LANES],
    input logic                      i_close,
    input logic    [OVR_LIMIT_W-1:0] i_ovr_count[   NUM_CH],

    // Marks of the last closed record
    output logic                    o_ready,
    output logic                    o_mark_valid,
    output logic [      NUM_CH-1:0] o_dead,
    output logic [      NUM_CH-1:0] o_hot,
    output logic [    ENERGY_W-1:0] o_energy    [NUM_CH],
    output logic [    ENERGY_W-1:0] o_median,
    output logic [  CH_COUNT_W-1:0] o_above,
    output logic [  CH_COUNT_W-1:0] o_flagged,
    output logic                    o_unusable,
    output logic [IMP_THRESH_W-1:0] o_threshold
);

  localparam int BIT_W = $clog2(ENERGY_W);
  localparam int REF_W = RATIO_PROD_W - RATIO_FRAC + 1;
  localparam int DRAIN = 4;

  typedef logic [ENERGY_ACC_W-1:0] acc_t;
  typedef logic [ENERGY_W-1:0] energy_t;

  // ---------------------------------------------------------------------------
  // Squares
  // ---------------------------------------------------------------------------
  // Beats are at least two cycles apart, so one squarer per lane takes the
  // real part in the cycle after a beat and the imaginary part in the next.
  localparam int BYTE_W = SAMPLE_W / 2;

  logic                                 beat_valid_r;
  logic                                 beat_first_r;
  logic [  PHASE_W-1:0]                 beat_phase_r;
  logic                                 imag_r;
  logic [AFE_LANES-1:0][AFE_PHASES-1:0] square_write_r;
  logic [AFE_LANES-1:0][AFE_PHASES-1:0] square_select_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      imag_r       <= 1'b0;
    end else begin
      beat_valid_r <= i_smp_valid;
      imag_r       <= beat_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_smp_valid) begin
      beat_first_r <= (i_smp_index == '0);
      beat_phase_r <= i_smp_phase;
    end
  end

  // The write enables and the operand selects are kept once per lane,
  // because a single phase register would drive every accumulator bit of the
  // unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      square_write_r  <= '0;
      square_select_r <= '0;
    end else begin
      for (int lane = 0; lane < AFE_LANES; lane++) begin
        for (int phase = 0; phase < AFE_PHASES; phase++) begin
          square_write_r[lane][phase]  <= (beat_valid_r || imag_r) &&
                                          (beat_phase_r == PHASE_W'(phase));
          square_select_r[lane][phase] <= (beat_phase_r == PHASE_W'(phase)) &&
                                          !(beat_valid_r && beat_first_r);
        end
      end
    end
  end

  // Sample registers
  // The samples are registered every cycle, without an enable, so that no
  // input reaches a multiplier and i_smp_valid drives no data register. The
  // imaginary parts are held one cycle more for the second square.
  logic [AFE_LANES-1:0][SAMPLE_W-1:0] sample_re_r;
  logic [AFE_LANES-1:0][SAMPLE_W-1:0] sample_im_r;
  logic [AFE_LANES-1:0][SAMPLE_W-1:0] imag_hold_r;
  logic [AFE_LANES-1:0]               imag_select_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < AFE_LANES; lane++) begin
      sample_re_r[lane] <= i_smp_data[lane].re;
      sample_im_r[lane] <= i_smp_data[lane].im;
      imag_hold_r[lane] <= sample_im_r[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      imag_select_r <= '0;
    end else begin
      imag_select_r <= {AFE_LANES{beat_valid_r}};
    end
  end

  // Byte products, added into the accumulators in the next stage
  logic signed [  2*BYTE_W:0] square_cross_r[AFE_LANES];
  logic        [2*BYTE_W-1:0] square_high_r [AFE_LANES];
  logic        [2*BYTE_W-1:0] square_low_r  [AFE_LANES];

  always_ff @(posedge i_clk) begin
    logic signed [SAMPLE_W-1:0] part;
    logic signed [  BYTE_W-1:0] high;
    logic        [  BYTE_W-1:0] low;
    for (int lane = 0; lane < AFE_LANES; lane++) begin
      part = imag_select_r[lane] ? imag_hold_r[lane] : sample_re_r[lane];
      high = part[SAMPLE_W-1:BYTE_W];
      low  = part[BYTE_W-1:0];
      square_high_r[lane]  <= (2 * BYTE_W)'(high * high);
      square_cross_r[lane] <= high * $signed({1'b0, low});
      square_low_r[lane]   <= low * low;
    end
  end

  // ---------------------------------------------------------------------------
  // Energy accumulators
  // ---------------------------------------------------------------------------
  // The first sample of a channel loads its accumulator, so nothing of an
  // earlier record, complete or not, is carried over. Each accumulator adds
  // its lower half in one cycle and its upper half with the carry in the
  // next, so the two squares of a beat meet in different halves. The square
  // is not summed on its own: the bits of the byte products below the split
  // join the lower half, which can then carry up to 3, and the bits above it
  // join the upper half, where the cross product adds with its sign.
  localparam int ACC_LOW_W = ENERGY_ACC_W / 2;
  localparam int ACC_HIGH_W = ENERGY_ACC_W - ACC_LOW_W;
  localparam int HIGH_SPLIT = ACC_LOW_W - 2 * BYTE_W;
  localparam int CROSS_SPLIT = ACC_LOW_W - (BYTE_W + 1);
  localparam int LOW_SUM_W = ACC_LOW_W + 2;

  typedef logic [ACC_LOW_W-1:0] acc_low_t;
  typedef logic [ACC_HIGH_W-1:0] acc_high_t;

  acc_low_t                                  acc_low_r     [AFE_LANES][AFE_PHASES];
  acc_high_t                                 acc_high_r    [AFE_LANES][AFE_PHASES];
  acc_t                                      acc_r         [AFE_LANES][AFE_PHASES];
  logic      [AFE_LANES-1:0][AFE_PHASES-1:0] high_write_r;
  logic      [AFE_LANES-1:0][AFE_PHASES-1:0] high_select_r;
  logic      [AFE_LANES-1:0][           1:0] high_carry_r;
  acc_high_t [AFE_LANES-1:0]                 high_square_r;
  logic      [AFE_LANES-1:0][ LOW_SUM_W-1:0] low_sum;
  acc_high_t [AFE_LANES-1:0]                 high_sum;

  // One adder per half and lane. Its operand is picked by the one-hot
  // selects, which are empty at the first sample of a channel, so that the
  // enables drive no multiplexer and the load needs no gate of its own.
  always_comb begin
    acc_low_t  low_previous;
    acc_high_t high_previous;
    for (int lane = 0; lane < AFE_LANES; lane++) begin
      low_previous  = '0;
      high_previous = '0;
      for (int phase = 0; phase < AFE_PHASES; phase++) begin
        low_previous |= acc_low_r[lane][phase] & {ACC_LOW_W{square_select_r[lane][phase]}};
        high_previous |= acc_high_r[lane][phase] & {ACC_HIGH_W{high_select_r[lane][phase]}};
      end
      low_sum[lane] = LOW_SUM_W'(low_previous) +
                      (LOW_SUM_W'(square_high_r[lane][HIGH_SPLIT-1:0]) << (2 * BYTE_W)) +
                      (LOW_SUM_W'(square_cross_r[lane][CROSS_SPLIT-1:0]) << (BYTE_W + 1)) +
                      LOW_SUM_W'(square_low_r[lane]);
      high_sum[lane] = high_previous + high_square_r[lane] + ACC_HIGH_W'(high_carry_r[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_write_r <= '0;
    end else begin
      high_write_r <= square_write_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < AFE_LANES; lane++) begin
      high_select_r[lane] <= square_select_r[lane];
      high_carry_r[lane] <= low_sum[lane][LOW_SUM_W-1:ACC_LOW_W];
      high_square_r[lane] <= ACC_HIGH_W'(square_high_r[lane] >> HIGH_SPLIT) +
                             ACC_HIGH_W'(square_cross_r[lane] >>> CROSS_SPLIT);
      for (int phase = 0; phase < AFE_PHASES; phase++) begin
        if (square_write_r[lane][phase]) begin
          acc_low_r[lane][phase] <= low_sum[lane][ACC_LOW_W-1:0];
        end
        if (high_write_r[lane][phase]) begin
          acc_high_r[lane][phase] <= high_sum[lane];
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < AFE_LANES; lane++) begin
      for (int phase = 0; phase < AFE_PHASES; phase++) begin
        acc_r[lane][phase] = {acc_high_r[lane][phase], acc_low_r[lane][phase]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Thresholds of the record
  // ---------------------------------------------------------------------------
  // A record takes the shadow at its start, and the marks take the record's
  // values at its close, because the next record may start before they are
  // used.
  typedef struct packed {
    logic [ENERGY_W-1:0]     floor_level;
    logic [RATIO_W-1:0]      dead_ratio;
    logic [RATIO_W-1:0]      hot_ratio;
    logic [OVR_LIMIT_W-1:0]  ovr_limit;
    logic [IMP_THRESH_W-1:0] threshold;
  } limits_t;

  limits_t rec_r;
  limits_t mark_r;

  always_ff @(posedge i_clk) begin
    if (i_acq_start) begin
      rec_r <= '{
          floor_level: i_floor,
          dead_ratio: i_dead_ratio,
          hot_ratio: i_hot_ratio,
          ovr_limit: i_ovr_limit,
          threshold: i_threshold
      };
    end
    if (i_close) begin
      mark_r <= rec_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Marking sequence
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    MARK_IDLE,
    MARK_DRAIN,
    MARK_FLOOR,
    MARK_COUNT,
    MARK_SELECT,
    MARK_PRODUCT,
    MARK_LIMIT,
    MARK_RATIO,
    MARK_DONE
  } mark_state_e;

  mark_state_e             state_r;
  mark_state_e             state_nxt;
  logic        [BIT_W-1:0] step_r;
  logic                    step_end;
  logic                    copy;
  logic                    ratio_load;

  always_comb begin
    unique case (state_r)
      MARK_DRAIN:                          step_end = (step_r == BIT_W'(DRAIN - 1));
      MARK_PRODUCT:                        step_end = (step_r == BIT_W'(RATIO_W - 1));
      MARK_LIMIT:                          step_end = (step_r == BIT_W'(1));
      MARK_FLOOR, MARK_SELECT, MARK_RATIO: step_end = (step_r == BIT_W'(ENERGY_W - 1));
      default:                             step_end = 1'b1;
    endcase
  end

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      MARK_IDLE:    if (i_close) state_nxt = MARK_DRAIN;
      MARK_DRAIN:   if (step_end) state_nxt = MARK_FLOOR;
      MARK_FLOOR:   if (step_end) state_nxt = MARK_COUNT;
      MARK_COUNT:   state_nxt = MARK_SELECT;
      MARK_SELECT:  if (step_end) state_nxt = MARK_PRODUCT;
      MARK_PRODUCT: if (step_end) state_nxt = MARK_LIMIT;
      MARK_LIMIT:   if (step_end) state_nxt = MARK_RATIO;
      MARK_RATIO:   if (step_end) state_nxt = MARK_DONE;
      MARK_DONE:    state_nxt = MARK_IDLE;
      default:      state_nxt = MARK_IDLE;
    endcase
  end

  assign copy       = (state_r == MARK_DRAIN) && step_end;
  assign ratio_load = (state_r == MARK_LIMIT) && step_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= MARK_IDLE;
      step_r  <= '0;
    end else begin
      state_r <= state_nxt;
      step_r  <= (state_nxt != state_r) ? '0 : step_r + BIT_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Energy registers
  // ---------------------------------------------------------------------------
  // Every walk reads the energies from the most significant bit by rotating
  // them, so after 32 steps each holds its own value again.
  energy_t              energy_r   [NUM_CH];
  logic    [NUM_CH-1:0] energy_msb;
  logic    [NUM_CH-1:0] ovr_over_r;
  logic                 rotate;

  assign rotate = (state_r == MARK_FLOOR) || (state_r == MARK_SELECT) || (state_r == MARK_RATIO);

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      energy_msb[c] = energy_r[c][ENERGY_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (copy) begin
        energy_r[c]   <= acc_r[c/AFE_PHASES][c%AFE_PHASES][ENERGY_SHIFT+:ENERGY_W];
        ovr_over_r[c] <= (i_ovr_count[c] > mark_r.ovr_limit);
      end else if (rotate) begin
        energy_r[c] <= {energy_r[c][ENERGY_W-2:0], energy_r[c][ENERGY_W-1]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bit-serial comparisons
  // ---------------------------------------------------------------------------
  // Two comparators per channel against references shifted out beside the
  // energies, the floor in the first walk and the two ratio limits in the
  // last.
  energy_t              ref_a_r;
  energy_t              ref_b_r;
  logic    [NUM_CH-1:0] less_a_r;
  logic    [NUM_CH-1:0] more_a_r;
  logic    [NUM_CH-1:0] less_b_r;
  logic    [NUM_CH-1:0] more_b_r;
  logic                 compare;

  assign compare = (state_r == MARK_FLOOR) || (state_r == MARK_RATIO);

  always_ff @(posedge i_clk) begin
    if (copy || ratio_load) begin
      less_a_r <= '0;
      more_a_r <= '0;
      less_b_r <= '0;
      more_b_r <= '0;
    end else if (compare) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (!less_a_r[c] && !more_a_r[c]) begin
          less_a_r[c] <= !energy_msb[c] && ref_a_r[ENERGY_W-1];
          more_a_r[c] <= energy_msb[c] && !ref_a_r[ENERGY_W-1];
        end
        if (!less_b_r[c] && !more_b_r[c]) begin
          less_b_r[c] <= !energy_msb[c] && ref_b_r[ENERGY_W-1];
          more_b_r[c] <= energy_msb[c] && !ref_b_r[ENERGY_W-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Median by radix select
  // ---------------------------------------------------------------------------
  logic    [    NUM_CH-1:0] below_r;
  logic    [    NUM_CH-1:0] candidate_r;
  logic    [CH_COUNT_W-1:0] above_r;
  logic    [CH_COUNT_W-1:0] rank_r;
  logic    [CH_COUNT_W-1:0] zeros;
  logic    [CH_COUNT_W-1:0] above;
  logic                     take_zero;
  energy_t                  median_r;

  always_comb begin
    zeros = '0;
    above = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      zeros += CH_COUNT_W'(candidate_r[c] && !energy_msb[c]);
      above += CH_COUNT_W'(!less_a_r[c]);
    end
  end

  assign take_zero = (rank_r < zeros);

  always_ff @(posedge i_clk) begin
    if (state_r == MARK_COUNT) begin
      below_r     <= less_a_r;
      above_r     <= above;
      rank_r      <= (above == '0) ? '0 : (above - CH_COUNT_W'(1)) >> 1;
      candidate_r <= ~less_a_r;
    end else if (state_r == MARK_SELECT) begin
      if (take_zero) begin
        candidate_r <= candidate_r & ~energy_msb;
      end else begin
        candidate_r <= candidate_r & energy_msb;
        rank_r      <= rank_r - zeros;
      end
    end
  end

  // No channel above the floor leaves no candidate, and the median is 0
  always_ff @(posedge i_clk) begin
    if (state_r == MARK_SELECT) begin
      median_r <= {median_r[ENERGY_W-2:0], !take_zero && (above_r != '0)};
    end
  end

  // ---------------------------------------------------------------------------
  // Ratio limits
  // ---------------------------------------------------------------------------
  // 256 E < M RD exactly when E < ceil(M RD / 256), and 256 E > M RH exactly
  // when E > floor(M RH / 256). A limit of 2^32 or more marks every channel
  // dead, or none hot.
  // The products are formed from the least significant ratio bit, shifting
  // the sum right. The upper part stays in carry-save form, so a step has no
  // carry chain, and the first cycle of MARK_LIMIT adds the lower bits of the
  // limits, the second the upper bits.
  localparam int PROD_HIGH_W = ENERGY_W + 1;
  localparam int LIMIT_LOW_W = REF_W / 2;
  localparam int LIMIT_HIGH_W = REF_W - LIMIT_LOW_W;

  typedef logic [PROD_HIGH_W-1:0] prod_high_t;

  typedef struct packed {
    prod_high_t         sum;
    prod_high_t         carry;
    logic [RATIO_W-1:0] low;
  } prod_t;

  prod_t                    prod_dead_r;
  prod_t                    prod_hot_r;
  logic  [     RATIO_W-1:0] dead_ratio_r;
  logic  [     RATIO_W-1:0] hot_ratio_r;
  logic  [       REF_W-1:0] dead_sum;
  logic  [       REF_W-1:0] dead_carry;
  logic  [       REF_W-1:0] hot_sum;
  logic  [       REF_W-1:0] hot_carry;
  logic                     dead_round;
  logic  [   LIMIT_LOW_W:0] dead_low;
  logic  [   LIMIT_LOW_W:0] hot_low;
  logic  [   LIMIT_LOW_W:0] dead_low_r;
  logic  [   LIMIT_LOW_W:0] hot_low_r;
  logic  [LIMIT_HIGH_W-1:0] dead_high;
  logic  [LIMIT_HIGH_W-1:0] hot_high;
  logic  [       REF_W-1:0] limit_dead;
  logic  [       REF_W-1:0] limit_hot;
  logic                     all_dead_r;
  logic                     none_hot_r;

  // One carry-save step of a product, adding the median when the ratio bit is set
  function automatic prod_t prod_step(input prod_t prod, input logic take, input energy_t median);
    prod_high_t addend;
    prod_high_t sum;
    prod_t      next;
    addend     = take ? PROD_HIGH_W'(median) : '0;
    sum        = prod.sum ^ prod.carry ^ addend;
    next.carry = (prod.sum & prod.carry) | (prod.sum & addend) | (prod.carry & addend);
    next.sum   = sum >> 1;
    next.low   = {sum[0], prod.low[RATIO_W-1:1]};
    return next;
  endfunction

  always_ff @(posedge i_clk) begin
    if (state_r == MARK_COUNT) begin
      prod_dead_r  <= '0;
      prod_hot_r   <= '0;
      dead_ratio_r <= mark_r.dead_ratio;
      hot_ratio_r  <= mark_r.hot_ratio;
    end else if (state_r == MARK_PRODUCT) begin
      prod_dead_r  <= prod_step(prod_dead_r, dead_ratio_r[0], median_r);
      prod_hot_r   <= prod_step(prod_hot_r, hot_ratio_r[0], median_r);
      dead_ratio_r <= dead_ratio_r >> 1;
      hot_ratio_r  <= hot_ratio_r >> 1;
    end
  end

  // Limits as the product shifted right by RATIO_FRAC, the dead one rounded
  // up by a carry in when any of the dropped bits is set
  assign dead_sum = REF_W'({prod_dead_r.sum, prod_dead_r.low} >> RATIO_FRAC);
  assign dead_carry = REF_W'({prod_dead_r.carry, RATIO_W'(0)} >> RATIO_FRAC);
  assign hot_sum = REF_W'({prod_hot_r.sum, prod_hot_r.low} >> RATIO_FRAC);
  assign hot_carry = REF_W'({prod_hot_r.carry, RATIO_W'(0)} >> RATIO_FRAC);
  assign dead_round = (prod_dead_r.low[RATIO_FRAC-1:0] != '0);

  assign dead_low = (LIMIT_LOW_W + 1)'(dead_sum[LIMIT_LOW_W-1:0]) +
                    (LIMIT_LOW_W + 1)'(dead_carry[LIMIT_LOW_W-1:0]) +
                    (LIMIT_LOW_W + 1)'(dead_round);
  assign hot_low  = (LIMIT_LOW_W + 1)'(hot_sum[LIMIT_LOW_W-1:0]) +
                    (LIMIT_LOW_W + 1)'(hot_carry[LIMIT_LOW_W-1:0]);

  always_ff @(posedge i_clk) begin
    if ((state_r == MARK_LIMIT) && !step_end) begin
      dead_low_r <= dead_low;
      hot_low_r  <= hot_low;
    end
  end

  assign dead_high  = dead_sum[REF_W-1:LIMIT_LOW_W] + dead_carry[REF_W-1:LIMIT_LOW_W] +
                      LIMIT_HIGH_W'(dead_low_r[LIMIT_LOW_W]);
  assign hot_high   = hot_sum[REF_W-1:LIMIT_LOW_W] + hot_carry[REF_W-1:LIMIT_LOW_W] +
                      LIMIT_HIGH_W'(hot_low_r[LIMIT_LOW_W]);
  assign limit_dead = {dead_high, dead_low_r[LIMIT_LOW_W-1:0]};
  assign limit_hot = {hot_high, hot_low_r[LIMIT_LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (copy) begin
      ref_a_r <= mark_r.floor_level;
    end else if (ratio_load) begin
      ref_a_r    <= limit_dead[ENERGY_W-1:0];
      ref_b_r    <= limit_hot[ENERGY_W-1:0];
      all_dead_r <= (limit_dead[REF_W-1:ENERGY_W] != '0);
      none_hot_r <= (limit_hot[REF_W-1:ENERGY_W] != '0) || (mark_r.hot_ratio == '0);
    end else if (compare) begin
      ref_a_r <= {ref_a_r[ENERGY_W-2:0], 1'b0};
      ref_b_r <= {ref_b_r[ENERGY_W-2:0], 1'b0};
    end
  end

  // ---------------------------------------------------------------------------
  // Marks
  // ---------------------------------------------------------------------------
  logic [      NUM_CH-1:0] dead;
  logic [      NUM_CH-1:0] hot;
  logic [  CH_COUNT_W-1:0] flagged;
  logic                    mark_valid_r;
  logic [      NUM_CH-1:0] dead_r;
  logic [      NUM_CH-1:0] hot_r;
  logic [  CH_COUNT_W-1:0] flagged_r;
  logic                    unusable_r;
  logic [IMP_THRESH_W-1:0] threshold_r;

  always_comb begin
    flagged = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      dead[c] = below_r[c] || all_dead_r || less_a_r[c];
      hot[c]  = !dead[c] && ((!none_hot_r && more_b_r[c]) || ovr_over_r[c]);
      flagged += CH_COUNT_W'(dead[c] || hot[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r <= 1'b0;
    end else begin
      mark_valid_r <= (state_r == MARK_DONE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == MARK_DONE) begin
      dead_r      <= dead;
      hot_r       <= hot;
      flagged_r   <= flagged;
      unusable_r  <= (flagged > CH_COUNT_W'(UNUSABLE_ABOVE));
      threshold_r <= mark_r.threshold;
    end
  end

  assign o_ready      = (state_r == MARK_IDLE);
  assign o_mark_valid = mark_valid_r;
  assign o_dead       = dead_r;
  assign o_hot        = hot_r;
  assign o_energy     = energy_r;
  assign o_median     = median_r;
  assign o_above      = above_r;
  assign o_flagged    = flagged_r;
  assign o_unusable   = unusable_r;
  assign o_threshold  = threshold_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if ((HIGH_SPLIT < 1) || (CROSS_SPLIT < 1)) begin : g_bad_split
    $error("rdg_health_stats: the accumulator halves must split above the byte products");
  end

  a_close_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close |-> (state_r == MARK_IDLE))
  else $error("%m: record closed while the marks of the last one are being made");

  a_beats_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_smp_valid |-> !beat_valid_r)
  else $error("%m: beats in consecutive cycles");

  a_one_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == MARK_PRODUCT) && (step_r == '0) && (above_r != '0) |->
                   (candidate_r != '0))
  else $error("%m: the median select lost every candidate");

endmodule
