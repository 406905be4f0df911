// =============================================================================
// rdg_health_impulse.sv : impulse detection and replacement before the FIR
// =============================================================================

module rdg_health_impulse
  import rdg_pkg::*;
  import rdg_afe_pkg::*;
  import rdg_ddc_pkg::side_t;
  import rdg_ddc_pkg::slot_side;
  import rdg_health_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Shadowed parameters
    input logic [IMP_THRESH_W-1:0] i_threshold,
    input logic [     BLANK_W-1:0] i_blank,

    // Slot stream from ingest
    input logic                                  i_slot_valid,
    input logic       [  PHASE_W-1:0]            i_slot_phase,
    input logic       [   STEP_W-1:0]            i_slot_step,
    input logic       [  GROUP_W-1:0]            i_slot_group,
    input logic       [AFE_LANES-1:0][ADC_W-1:0] i_slot_data,
    input logic       [AFE_LANES-1:0]            i_slot_ovr,
    input logic                                  i_acq_first,
    input logic       [    LEN_W-1:0]            i_acq_len,
    input logic                                  i_acq_last,
    input logic                                  i_acq_abort,
    input acq_flags_t                            i_acq_flags,

    // Own output of three cycles before, from the DDC delay line
    input logic [AFE_LANES-1:0][ADC_W-1:0] i_older,

    // Slot stream to the DDC
    output logic                                  o_slot_valid,
    output logic       [  PHASE_W-1:0]            o_slot_phase,
    output logic       [   STEP_W-1:0]            o_slot_step,
    output logic       [  GROUP_W-1:0]            o_slot_group,
    output logic       [AFE_LANES-1:0][ADC_W-1:0] o_slot_data,
    output logic       [AFE_LANES-1:0]            o_slot_ovr,
    output logic                                  o_acq_first,
    output logic       [    LEN_W-1:0]            o_acq_len,
    output logic                                  o_acq_last,
    output logic                                  o_acq_abort,
    output acq_flags_t                            o_acq_flags,

    // Replaced samples, one bit per channel
    output logic [NUM_CH-1:0] o_impulse
);

  localparam int AHEAD = IMP_AHEAD;
  localparam int STEP = IMP_STEP;
  localparam int CENTER = IMP_CENTER;
  localparam int OUT = IMP_OUT;

  typedef logic signed [ADC_W-1:0] sample_t;
  typedef logic signed [IMP_VALUE_W-1:0] value_t;
  typedef logic signed [IMP_PRED_W-1:0] pred_t;
  typedef logic signed [IMP_DIFF_W-1:0] diff_t;

  typedef struct packed {
    logic [IMP_THRESH_W-1:0] threshold;
    logic [BLANK_W-1:0]      blank;
  } param_t;

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // Position k holds the slot that entered k + 1 cycles ago. The center has
  // its later branch neighbours at CENTER - 8, - 16, - 24 and - 32. Each slot
  // carries the threshold and blanking of its own record, because a record
  // that aborts early can be followed by the next one within the window.
  side_t                   side_in;
  side_t                   side_r        [OUT+1];
  sample_t [AFE_LANES-1:0] window_r      [  OUT];
  param_t                  param_in;
  param_t                  param_entry_r;
  param_t                  param_r       [  OUT];

  assign side_in = slot_side(
      i_slot_valid,
      i_slot_phase,
      i_slot_step,
      i_slot_group,
      i_slot_ovr,
      i_acq_first,
      i_acq_len,
      i_acq_last,
      i_acq_abort,
      i_acq_flags
  );

  assign param_in = i_acq_first ? '{threshold: i_threshold, blank: i_blank} : param_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k <= OUT; k++) begin
        side_r[k] <= '0;
      end
    end else begin
      side_r[0] <= side_in;
      for (int k = 1; k <= OUT; k++) begin
        side_r[k] <= side_r[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      param_entry_r <= '0;
    end else if (i_acq_first) begin
      param_entry_r <= param_in;
    end
  end

  always_ff @(posedge i_clk) begin
    window_r[0] <= i_slot_data;
    param_r[0]  <= param_in;
    for (int k = 1; k < OUT; k++) begin
      window_r[k] <= window_r[k-1];
      param_r[k]  <= param_r[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Earlier outputs
  // ---------------------------------------------------------------------------
  sample_t [AFE_LANES-1:0] older_r;
  sample_t [AFE_LANES-1:0] history_r[IMP_HISTORY];

  always_ff @(posedge i_clk) begin
    older_r      <= i_older;
    history_r[0] <= older_r;
    for (int k = 1; k < IMP_HISTORY; k++) begin
      history_r[k] <= history_r[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Neighbours present
  // ---------------------------------------------------------------------------
  // A later neighbour belongs to the record of the center when every slot
  // between them is valid and none starts a record. Earlier ones are present
  // when their index is not blanked. The flags are formed one cycle ahead,
  // on the slots that will be in the window next, to keep the compare with
  // the blanking out of the prediction stage.
  side_t               ahead        [CENTER+1];
  logic  [INDEX_W-1:0] next_index;
  logic  [INDEX_W+1:0] next_blank;
  logic  [  AHEAD-1:0] later_next;
  logic  [        2:0] earlier_next;
  logic                tested_next;
  logic  [  AHEAD-1:0] later_ok;
  logic  [        2:0] earlier_ok;
  logic                tested;
  logic                tested_s1_r;
  logic                tested_s2_r;
  logic                tested_s3_r;
  logic                tested_s4_r;

  always_comb begin
    logic link;
    ahead[0] = side_in;
    for (int q = 1; q <= CENTER; q++) begin
      ahead[q] = side_r[q-1];
    end
    next_index = {ahead[CENTER].group, ahead[CENTER].step};
    next_blank = (INDEX_W + 2)'(param_r[CENTER-1].blank);

    link = 1'b1;
    later_next = '0;
    for (int q = CENTER - 1; q >= 0; q--) begin
      link = link && ahead[q].valid && !ahead[q].first;
      for (int k = 1; k <= AHEAD; k++) begin
        if (q == CENTER - k * STEP) begin
          later_next[k-1] = link;
        end
      end
    end
    for (int k = 1; k <= IMP_REACH; k++) begin
      earlier_next[k-1] = (INDEX_W + 2)'(next_index) >= next_blank + (INDEX_W + 2)'(2 * k);
    end
    tested_next = ahead[CENTER].valid && (param_r[CENTER-1].threshold != '0) &&
                  ((INDEX_W + 2)'(next_index) >= next_blank);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      later_ok   <= '0;
      earlier_ok <= '0;
      tested     <= 1'b0;
    end else begin
      later_ok   <= later_next;
      earlier_ok <= earlier_next;
      tested     <= tested_next;
    end
  end

  // Valid bits of the stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tested_s1_r <= 1'b0;
      tested_s2_r <= 1'b0;
      tested_s3_r <= 1'b0;
      tested_s4_r <= 1'b0;
    end else begin
      tested_s1_r <= tested;
      tested_s2_r <= tested_s1_r;
      tested_s3_r <= tested_s2_r;
      tested_s4_r <= tested_s3_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: neighbours
  // ---------------------------------------------------------------------------
  // Values are taken with the sign of the center branch, so the neighbours
  // one and three branch steps away are negated. Every decision below is
  // unchanged by a common sign, and only the final rounding depends on it.

  // Median of the sample and its four later inputs, by rank. Less bit
  // (i, j), for i < j, is set when value j is less than value i, and equal
  // values are ordered by index, so exactly one value has rank two. The ten
  // compares are made side by side, none behind a select.
  localparam int NUM_EDGE = AHEAD + 1;

  typedef value_t edge_t[NUM_EDGE];

  function automatic value_t edge_median(input edge_t values);
    logic   [NUM_EDGE-1:0] less   [NUM_EDGE];
    logic   [NUM_EDGE-1:0] middle;
    value_t                median;

    less = '{default: '0};
    for (int i = 0; i < NUM_EDGE; i++) begin
      for (int j = i + 1; j < NUM_EDGE; j++) begin
        less[i][j] = values[j] < values[i];
      end
    end

    for (int k = 0; k < NUM_EDGE; k++) begin
      int rank;
      rank = 0;
      for (int i = 0; i < k; i++) begin
        rank += int'(!less[i][k]);
      end
      for (int j = k + 1; j < NUM_EDGE; j++) begin
        rank += int'(less[k][j]);
      end
      middle[k] = rank == NUM_EDGE / 2;
    end

    median = '0;
    for (int k = 0; k < NUM_EDGE; k++) begin
      median |= middle[k] ? values[k] : '0;
    end
    return median;
  endfunction

  value_t [AFE_LANES-1:0] earlier_s1_r[3];
  value_t [AFE_LANES-1:0] later_s1_r  [3];

  value_t [AFE_LANES-1:0] earlier_in  [3];
  value_t [AFE_LANES-1:0] later_in    [3];

  always_comb begin
    for (int lane = 0; lane < AFE_LANES; lane++) begin
      value_t later[AHEAD];
      value_t earlier[3];
      edge_t edge_values;
      value_t fill;

      // Neighbours with the branch sign of the center
      later[0] = -value_t'(window_r[CENTER-STEP][lane]);
      later[1] = value_t'(window_r[CENTER-2*STEP][lane]);
      later[2] = -value_t'(window_r[CENTER-3*STEP][lane]);
      later[3] = value_t'(window_r[CENTER-4*STEP][lane]);
      earlier[0] = -value_t'(older_r[lane]);
      earlier[1] = value_t'(history_r[STEP-1][lane]);
      earlier[2] = -value_t'(history_r[2*STEP-1][lane]);

      // Edge substitution
      // The median is used only when h1 is missing, and then every missing
      // later input is zero. It is formed with zeros directly, to keep the
      // earlier output off its path.
      edge_values[0] = value_t'(window_r[CENTER][lane]);
      for (int k = 0; k < AHEAD; k++) begin
        edge_values[k+1] = later_ok[k] ? later[k] : '0;
      end
      fill = earlier_ok[0] ? earlier[0] : '0;
      for (int k = 0; k < 3; k++) begin
        if (!later_ok[k]) begin
          later[k] = fill;
        end
      end
      if (!earlier_ok[0]) begin
        earlier[0] = edge_median(edge_values);
      end
      if (!earlier_ok[1]) begin
        earlier[1] = earlier[0];
      end
      if (!earlier_ok[2]) begin
        earlier[2] = earlier[1];
      end

      for (int k = 0; k < 3; k++) begin
        earlier_in[k][lane] = earlier[k];
        later_in[k][lane]   = later[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    earlier_s1_r <= earlier_in;
    later_s1_r   <= later_in;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: predictions
  // ---------------------------------------------------------------------------
  // Weights of h1, h2, h3 and of the one later input of each prediction
  localparam int NUM_PRED = 5;

  typedef int weights_t[4];

  localparam weights_t PRED_WEIGHTS[NUM_PRED] = '{
      '{28, -23, 11, 0},
      '{24, -8, 0, 0},
      '{15, -6, 0, 7},
      '{20, -9, 0, 5},
      '{22, -9, 0, 3}
  };

  // Each prediction is a sum of shifted inputs, one for each digit of -1 or
  // +1 of its weights, with no two adjacent nonzero digits. A negative digit
  // adds the inverted input, and its missing one joins the constant word.
  // The words are reduced to two carry-save words, which are added in two
  // halves, the upper half formed for both carries of the lower, so that no
  // carry runs through the whole sum.
  localparam int MAX_WORDS = 9;
  localparam int PRED_LOW_W = (IMP_PRED_W + 1) / 2;
  localparam int PRED_HIGH_W = IMP_PRED_W - PRED_LOW_W;

  typedef pred_t words_t[MAX_WORDS];

  // The digit words of value * weight, appended from position count. Word 0
  // holds the constant.
  function automatic void push_words(inout words_t words, inout int count, input pred_t value,
                                     input int weight);
    int   magnitude;
    logic negative;
    logic minus;
    negative  = weight < 0;
    magnitude = negative ? -weight : weight;
    for (int shift = 0; shift < IMP_PRED_W; shift++) begin
      if (magnitude % 2 == 1) begin
        minus        = (magnitude % 4 == 3) != negative;
        words[count] = minus ? ~(value <<< shift) : (value <<< shift);
        words[0]     = minus ? words[0] + pred_t'(1) : words[0];
        count        = count + 1;
        magnitude    = (magnitude % 4 == 1) ? magnitude - 1 : magnitude + 1;
      end
      magnitude = magnitude / 2;
    end
  endfunction

  function automatic pred_t word_sum(input words_t words);
    pred_t                   save       [MAX_WORDS];
    pred_t                   sum_word;
    pred_t                   carry_word;
    logic  [   PRED_LOW_W:0] low;
    logic  [PRED_HIGH_W-1:0] high;
    logic  [PRED_HIGH_W-1:0] high_carry;
    save = words;
    for (int step = 0; step < MAX_WORDS - 2; step++) begin
      sum_word   = save[0] ^ save[1] ^ save[2];
      carry_word = ((save[0] & save[1]) | (save[0] & save[2]) | (save[1] & save[2])) << 1;
      for (int k = 0; k < MAX_WORDS - 3; k++) begin
        save[k] = save[k+3];
      end
      save[MAX_WORDS-3-step] = sum_word;
      save[MAX_WORDS-2-step] = carry_word;
    end
    low = (PRED_LOW_W + 1)'(save[0][PRED_LOW_W-1:0]) + (PRED_LOW_W + 1)'(save[1][PRED_LOW_W-1:0]);
    high = save[0][IMP_PRED_W-1:PRED_LOW_W] + save[1][IMP_PRED_W-1:PRED_LOW_W];
    high_carry = save[0][IMP_PRED_W-1:PRED_LOW_W] + save[1][IMP_PRED_W-1:PRED_LOW_W] +
        PRED_HIGH_W'(1);
    return {low[PRED_LOW_W] ? high_carry : high, low[PRED_LOW_W-1:0]};
  endfunction

  function automatic logic beyond(input diff_t value, input diff_t limit);
    return value[IMP_DIFF_W-1] ? (~value >= limit) : (value > limit);
  endfunction

  pred_t [   AFE_LANES-1:0] pred_s2_r     [NUM_PRED];
  pred_t [   AFE_LANES-1:0] interp_s2_r;
  logic  [   AFE_LANES-1:0] suspect1_s2_r;
  logic  [   AFE_LANES-1:0] suspect2_s2_r;

  pred_t [   AFE_LANES-1:0] pred          [NUM_PRED];
  pred_t [   AFE_LANES-1:0] interp;
  logic  [   AFE_LANES-1:0] suspect1;
  logic  [   AFE_LANES-1:0] suspect2;

  logic  [IMP_THRESH_W-1:0] threshold_s1;
  diff_t                    limit3;
  diff_t                    limit2;

  assign threshold_s1 = param_r[CENTER+1].threshold;
  assign limit2       = diff_t'({threshold_s1, 1'b0});
  assign limit3       = limit2 + diff_t'(threshold_s1);

  always_comb begin
    for (int lane = 0; lane < AFE_LANES; lane++) begin
      pred_t h1, h2, h3, f1, f2, f3;

      // Predictions of 16 z
      h1 = pred_t'(earlier_s1_r[0][lane]);
      h2 = pred_t'(earlier_s1_r[1][lane]);
      h3 = pred_t'(earlier_s1_r[2][lane]);
      f1 = pred_t'(later_s1_r[0][lane]);
      f2 = pred_t'(later_s1_r[1][lane]);
      f3 = pred_t'(later_s1_r[2][lane]);
      for (int i = 0; i < NUM_PRED; i++) begin
        words_t words;
        // The position after the last word is not needed once all are in
        /* verilator lint_off UNUSEDSIGNAL */
        int     count;
        /* verilator lint_on UNUSEDSIGNAL */
        words = '{default: '0};
        count = 1;
        push_words(words, count, h1, PRED_WEIGHTS[i][0]);
        push_words(words, count, h2, PRED_WEIGHTS[i][1]);
        push_words(words, count, h3, PRED_WEIGHTS[i][2]);
        if (i >= 2) begin
          push_words(words, count, pred_t'(later_s1_r[i-2][lane]), PRED_WEIGHTS[i][3]);
        end
        pred[i][lane] = word_sum(words);
      end
      interp[lane]   = ((h1 + f1) <<< 3) + ((h1 + f1) <<< 2) - ((h2 + f2) <<< 2);
      suspect1[lane] = beyond(diff_t'((f1 <<< 1) + f1 - h1 - (f2 <<< 1)), limit3);
      suspect2[lane] = beyond(diff_t'((f2 <<< 1) - f1 - f3), limit2);
    end
  end

  always_ff @(posedge i_clk) begin
    pred_s2_r     <= pred;
    interp_s2_r   <= interp;
    suspect1_s2_r <= suspect1;
    suspect2_s2_r <= suspect2;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: median and choice
  // ---------------------------------------------------------------------------
  // The median of five is taken by rank. Below bit (i, j), for i < j, is set
  // when prediction j is less than prediction i, and equal predictions are
  // ordered by index, so exactly one prediction has two others before it.
  // All ten compares are made side by side on the registered predictions.
  localparam int NUM_PAIRS = NUM_PRED * (NUM_PRED - 1) / 2;
  localparam int MEDIAN_RANK = (NUM_PRED - 1) / 2;

  function automatic int pair_index(input int i, input int j);
    return i * (2 * NUM_PRED - i - 1) / 2 + j - i - 1;
  endfunction

  pred_t [AFE_LANES-1:0] median_s3_r;
  pred_t [AFE_LANES-1:0] choice_s3_r;
  logic  [AFE_LANES-1:0] choice_median_s3_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < AFE_LANES; lane++) begin
      logic  [NUM_PAIRS-1:0] below;
      logic  [ NUM_PRED-1:0] middle;
      pred_t                 median;

      for (int i = 0; i < NUM_PRED; i++) begin
        for (int j = i + 1; j < NUM_PRED; j++) begin
          below[pair_index(i, j)] = pred_s2_r[j][lane] < pred_s2_r[i][lane];
        end
      end

      // Rank of each prediction
      for (int k = 0; k < NUM_PRED; k++) begin
        int rank;
        rank = 0;
        for (int i = 0; i < k; i++) begin
          rank += int'(!below[pair_index(i, k)]);
        end
        for (int j = k + 1; j < NUM_PRED; j++) begin
          rank += int'(below[pair_index(k, j)]);
        end
        middle[k] = rank == MEDIAN_RANK;
      end

      median = '0;
      for (int k = 0; k < NUM_PRED; k++) begin
        median |= middle[k] ? pred_s2_r[k][lane] : '0;
      end

      median_s3_r[lane] <= median;
      choice_s3_r[lane] <= !suspect1_s2_r[lane] && !suspect2_s2_r[lane] ? interp_s2_r[lane] :
                           !suspect1_s2_r[lane] ? pred_s2_r[2][lane] : pred_s2_r[3][lane];
      choice_median_s3_r[lane] <= suspect1_s2_r[lane] && suspect2_s2_r[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: test
  // ---------------------------------------------------------------------------
  // The branch value is the sample times s, so flooring it is a floor for
  // s = +1 and a ceiling of the sample value for s = -1.
  localparam int ROUND_BITS = 4;

  function automatic sample_t rounded(input pred_t value, input logic ceiling);
    pred_t biased;
    pred_t shifted;
    biased  = ceiling ? value + pred_t'(2 ** ROUND_BITS - 1) : value;
    shifted = biased >>> ROUND_BITS;
    if (shifted > pred_t'(ADC_MAX)) begin
      return ADC_MAX;
    end else if (shifted < pred_t'(ADC_MIN)) begin
      return ADC_MIN;
    end
    return sample_t'(shifted);
  endfunction

  sample_t [   AFE_LANES-1:0] from_median_s4_r;
  sample_t [   AFE_LANES-1:0] from_choice_s4_r;
  logic    [   AFE_LANES-1:0] use_median_s4_r;
  logic    [   AFE_LANES-1:0] hit_s4_r;

  logic    [IMP_THRESH_W-1:0] threshold_s3;
  diff_t                      limit16;
  sample_t [   AFE_LANES-1:0] data_s3;
  logic    [   AFE_LANES-1:0] hit;

  assign threshold_s3 = param_r[CENTER+3].threshold;
  assign limit16      = diff_t'({threshold_s3, 4'b0});
  assign data_s3      = window_r[CENTER+3];

  always_comb begin
    for (int lane = 0; lane < AFE_LANES; lane++) begin
      diff_t departure;
      departure = (diff_t'(data_s3[lane]) <<< ROUND_BITS) - diff_t'(median_s3_r[lane]);
      hit[lane] = tested_s3_r && beyond(departure, limit16);
    end
  end

  // The hit bits are reset with the valid bits, so no power-up value is
  // counted as an impulse after a short reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_s4_r <= '0;
    end else begin
      hit_s4_r <= hit;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < AFE_LANES; lane++) begin
      diff_t spread;
      spread = diff_t'(choice_s3_r[lane]) - diff_t'(median_s3_r[lane]);

      from_median_s4_r[lane] <= rounded(median_s3_r[lane], side_r[CENTER+3].step[1]);
      use_median_s4_r[lane]  <= choice_median_s3_r[lane] || beyond(spread, limit16);
      from_choice_s4_r[lane] <= rounded(choice_s3_r[lane], side_r[CENTER+3].step[1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: replacement
  // ---------------------------------------------------------------------------
  sample_t [AFE_LANES-1:0] data_pass;
  sample_t [AFE_LANES-1:0] data_out;
  sample_t [AFE_LANES-1:0] data_r;

  assign data_pass = window_r[CENTER+4];

  always_comb begin
    for (int lane = 0; lane < AFE_LANES; lane++) begin
      if (!hit_s4_r[lane]) begin
        data_out[lane] = data_pass[lane];
      end else if (use_median_s4_r[lane]) begin
        data_out[lane] = from_median_s4_r[lane];
      end else begin
        data_out[lane] = from_choice_s4_r[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= data_out;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_impulse <= '0;
    end else begin
      for (int lane = 0; lane < AFE_LANES; lane++) begin
        for (int phase = 0; phase < AFE_PHASES; phase++) begin
          o_impulse[AFE_PHASES*lane+phase] <= hit_s4_r[lane] &&
                                              (side_r[CENTER+4].phase == PHASE_W'(phase));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_slot_valid = side_r[OUT].valid;
  assign o_slot_phase = side_r[OUT].phase;
  assign o_slot_step  = side_r[OUT].step;
  assign o_slot_group = side_r[OUT].group;
  assign o_slot_data  = data_r;
  assign o_slot_ovr   = side_r[OUT].ovr;
  assign o_acq_first  = side_r[OUT].first;
  assign o_acq_len    = side_r[OUT].len;
  assign o_acq_last   = side_r[OUT].last;
  assign o_acq_abort  = side_r[OUT].aborted;
  assign o_acq_flags  = side_r[OUT].flags;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  a_tested_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tested |-> side_r[CENTER].valid)
  else $error("%m: sample tested outside a slot");

  a_no_hit_untested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_impulse != '0) |-> $past(tested_s4_r))
  else $error("%m: impulse counted on an untested sample");

  a_hit_tested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hit_s4_r != '0) |-> tested_s4_r)
  else $error("%m: replacement chosen for an untested sample");

  a_stage_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tested_s4_r |-> side_r[CENTER+4].valid)
  else $error("%m: test stage out of step with the side band");

  a_untested_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (side_r[OUT].valid && !$past(
      tested_s4_r
  )) |-> (o_slot_data == $past(
      data_pass
  )))
  else $error("%m: untested sample changed");

endmodule
