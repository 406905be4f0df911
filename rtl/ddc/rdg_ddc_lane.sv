// =============================================================================
// rdg_ddc_lane.sv : polyphase FIR and accumulator of one AFE lane
// =============================================================================

module rdg_ddc_lane
  import rdg_pkg::*;
  import rdg_afe_pkg::*;
  import rdg_ddc_pkg::*;
#(
    parameter int HISTORY_TAP = 0
) (
    input logic i_clk,
    // Read by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sample of the slot
    input logic [ADC_W-1:0] i_sample,

    // Booth digits of the branch coefficients, one cycle after the sample
    input booth_coef_t  [BRANCH_TAPS-1:0] i_coef,
    input digit_carry_t                   i_carry,

    // Step of the branch three cycles after the sample, output control
    input  logic    [STEP_W-1:0] i_acc_step,
    input  logic                 i_out_en,
    output cplx16_t              o_data,
    output logic                 o_sat_re,
    output logic                 o_sat_im,

    // Sample of HISTORY_TAP + 2 cycles ago
    output logic [ADC_W-1:0] o_history
);

  // ---------------------------------------------------------------------------
  // Sample history
  // ---------------------------------------------------------------------------
  // The slots of an acquisition are contiguous, so e[n - 4 i] of the same
  // channel is the sample of 16 i cycles earlier. The delay line shifts every
  // cycle without an enable. Samples from before the acquisition meet a
  // coefficient of zero, which the DDC applies once for all lanes.
  logic        [ADC_W-1:0] sample_r;
  logic        [ADC_W-1:0] delay_r  [  DELAY_LEN];
  logic signed [ADC_W-1:0] tap      [BRANCH_TAPS];

  always_ff @(posedge i_clk) begin
    sample_r   <= i_sample;
    delay_r[0] <= sample_r;
    for (int k = 1; k < DELAY_LEN; k++) begin
      delay_r[k] <= delay_r[k-1];
    end
  end

  assign o_history = delay_r[HISTORY_TAP];

  always_comb begin
    tap[0] = $signed(sample_r);
    for (int i = 1; i < BRANCH_TAPS; i++) begin
      tap[i] = $signed(delay_r[DELAY_STEP*i-1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Digit sums
  // ---------------------------------------------------------------------------
  // Each coefficient is taken as four digits of 4 bits, each digit as two
  // radix-4 Booth digits, so every product term is a selection of 0, x or 2x
  // and an inversion. Stage 1 sums the terms of one digit over four taps, once
  // for the lower and once for the upper half of the taps. The carries of the
  // inversions enter each sum as one small term, formed once for all lanes.
  logic signed [HSUM_W-1:0] hsum  [2][DIGITS];
  logic signed [HSUM_W-1:0] hsum_r[2][DIGITS];

  function automatic logic signed [HSUM_W-1:0] booth_term(input logic signed [ADC_W-1:0] x,
                                                          input booth_t digit);
    logic signed [HSUM_W-1:0] magnitude;
    magnitude = digit.two ? (HSUM_W'(x) <<< 1) : digit.one ? HSUM_W'(x) : '0;
    return digit.neg ? ~magnitude : magnitude;
  endfunction

  always_comb begin
    booth_t low;
    booth_t high;
    for (int h = 0; h < 2; h++) begin
      for (int d = 0; d < DIGITS; d++) begin
        hsum[h][d] = $signed(HSUM_W'(i_carry[h][d]));
        for (int i = h * HALF_TAPS; i < (h + 1) * HALF_TAPS; i++) begin
          low  = i_coef[i][BOOTH_PER_DIGIT*d];
          high = i_coef[i][BOOTH_PER_DIGIT*d+1];
          hsum[h][d] += booth_term(tap[i], low) + (booth_term(tap[i], high) <<< 2);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    hsum_r <= hsum;
  end

  // ---------------------------------------------------------------------------
  // Digit weights, two stages
  // ---------------------------------------------------------------------------
  logic signed [PAIR_SUM_W-1:0] pair_low_r;
  logic signed [PAIR_SUM_W-1:0] pair_high_r;
  logic signed [  BRANCH_W-1:0] branch;
  logic signed [ DDC_ACC_W-1:0] branch_r;
  logic                         invert;

  always_ff @(posedge i_clk) begin
    pair_low_r <= PAIR_SUM_W'(hsum_r[0][0]) + PAIR_SUM_W'(hsum_r[1][0]) +
                  (PAIR_SUM_W'(hsum_r[0][1]) <<< DIGIT_W) + (PAIR_SUM_W'(hsum_r[1][1]) <<< DIGIT_W);
    pair_high_r <= PAIR_SUM_W'(hsum_r[0][2]) + PAIR_SUM_W'(hsum_r[1][2]) +
                   (PAIR_SUM_W'(hsum_r[0][3]) <<< DIGIT_W) + (PAIR_SUM_W'(hsum_r[1][3]) <<< DIGIT_W);
  end

  assign branch = BRANCH_W'(pair_low_r) + (BRANCH_W'(pair_high_r) <<< (2 * DIGIT_W));

  // Steps 1 and 2 subtract, so the branch is stored inverted and the missing
  // one enters as the carry of the accumulator adder
  assign invert = (i_acc_step == STEP_LOAD_IM) || (i_acc_step == STEP_SUB_RE);

  always_ff @(posedge i_clk) begin
    branch_r <= invert ? ~DDC_ACC_W'(branch) : DDC_ACC_W'(branch);
  end

  // ---------------------------------------------------------------------------
  // Accumulator rings
  // ---------------------------------------------------------------------------
  // One entry per channel, four slots apart. The accumulator adds its lower
  // half in one cycle and its upper half with the carry in the next, so the
  // upper ring runs one cycle behind the lower one. Both shift every cycle.
  acc_half_t                  low_ring_r     [AFE_PHASES];
  acc_half_t                  high_ring_r    [AFE_PHASES];
  logic      [    STEP_W-1:0] low_step_r;
  logic      [    STEP_W-1:0] high_step_r;
  logic                       low_carry_r;
  logic      [ACC_HIGH_W-1:0] high_operand_r;

  always_ff @(posedge i_clk) begin
    low_step_r     <= i_acc_step;
    low_carry_r    <= invert;
    high_step_r    <= low_step_r;
    high_operand_r <= branch_r[DDC_ACC_W-1:ACC_LOW_W];
  end

  // Lower half
  acc_half_t                 low_in;
  acc_half_t                 low_new;
  logic                      low_touch_re;
  logic                      low_keep;
  logic      [ACC_LOW_W-1:0] low_base;
  logic      [  ACC_LOW_W:0] low_sum;
  logic                      low_carry_out_r;

  assign low_in = low_ring_r[AFE_PHASES-1];
  assign low_touch_re = (low_step_r == STEP_LOAD_RE) || (low_step_r == STEP_SUB_RE);
  assign low_keep = (low_step_r == STEP_SUB_RE) || (low_step_r == STEP_ADD_IM);
  assign low_base = !low_keep ? '0 : low_touch_re ? low_in.re : low_in.im;
  assign low_sum      = (ACC_LOW_W + 1)'(low_base) +
                        (ACC_LOW_W + 1)'(branch_r[ACC_LOW_W-1:0]) +
                        (ACC_LOW_W + 1)'(low_carry_r);

  always_comb begin
    low_new = low_in;
    if (low_touch_re) begin
      low_new.re = low_sum[ACC_LOW_W-1:0];
      if (!low_keep) begin
        low_new.im = '0;
      end
    end else begin
      low_new.im = low_sum[ACC_LOW_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    low_ring_r[0]   <= low_new;
    low_carry_out_r <= low_sum[ACC_LOW_W];
    for (int k = 1; k < AFE_PHASES; k++) begin
      low_ring_r[k] <= low_ring_r[k-1];
    end
  end

  // Upper half
  acc_half_t                  high_in;
  acc_half_t                  high_new;
  logic                       high_touch_re;
  logic                       high_keep;
  logic      [ACC_HIGH_W-1:0] high_base;
  logic      [ACC_HIGH_W-1:0] high_sum;

  assign high_in       = high_ring_r[AFE_PHASES-1];
  assign high_touch_re = (high_step_r == STEP_LOAD_RE) || (high_step_r == STEP_SUB_RE);
  assign high_keep     = (high_step_r == STEP_SUB_RE) || (high_step_r == STEP_ADD_IM);
  assign high_base     = !high_keep ? '0 : high_touch_re ? high_in.re : high_in.im;
  assign high_sum      = high_base + high_operand_r + ACC_HIGH_W'(low_carry_out_r);

  always_comb begin
    high_new = high_in;
    if (high_touch_re) begin
      high_new.re = high_sum;
      if (!high_keep) begin
        high_new.im = '0;
      end
    end else begin
      high_new.im = high_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    high_ring_r[0] <= high_new;
    for (int k = 1; k < AFE_PHASES; k++) begin
      high_ring_r[k] <= high_ring_r[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Round and saturate
  // ---------------------------------------------------------------------------
  localparam logic signed [DDC_ACC_W-1:0] ROUND_HALF = DDC_ACC_W'(2 ** (OUT_SHIFT - 1));

  acc_t                       acc_out;
  logic signed [SCALED_W-1:0] scaled_re;
  logic signed [SCALED_W-1:0] scaled_im;
  logic signed [SAMPLE_W-1:0] sat_re;
  logic signed [SAMPLE_W-1:0] sat_im;
  logic                       clip_re;
  logic                       clip_im;
  cplx16_t                    data_r;
  logic                       sat_re_r;
  logic                       sat_im_r;

  // The lower half of an entry is one ring place ahead of its upper half
  assign acc_out.re = {high_ring_r[0].re, low_ring_r[1].re};
  assign acc_out.im = {high_ring_r[0].im, low_ring_r[1].im};

  // The sum cannot overflow because the accumulator magnitude stays below 2^33
  assign scaled_re  = SCALED_W'((acc_out.re + ROUND_HALF) >>> OUT_SHIFT);
  assign scaled_im  = SCALED_W'((acc_out.im + ROUND_HALF) >>> OUT_SHIFT);

  always_comb begin
    clip_re = 1'b1;
    if (scaled_re > SCALED_W'(OUT_MAX)) begin
      sat_re = OUT_MAX;
    end else if (scaled_re < SCALED_W'(OUT_MIN)) begin
      sat_re = OUT_MIN;
    end else begin
      sat_re  = scaled_re[SAMPLE_W-1:0];
      clip_re = 1'b0;
    end

    clip_im = 1'b1;
    if (scaled_im > SCALED_W'(OUT_MAX)) begin
      sat_im = OUT_MAX;
    end else if (scaled_im < SCALED_W'(OUT_MIN)) begin
      sat_im = OUT_MIN;
    end else begin
      sat_im  = scaled_im[SAMPLE_W-1:0];
      clip_im = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_out_en) begin
      data_r.re <= sat_re;
      data_r.im <= sat_im;
      sat_re_r  <= clip_re;
      sat_im_r  <= clip_im;
    end
  end

  assign o_data   = data_r;
  assign o_sat_re = sat_re_r;
  assign o_sat_im = sat_im_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_acc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_en |->
                   (acc_out.re[DDC_ACC_W-1] == acc_out.re[DDC_ACC_W-2]) &&
                   (acc_out.im[DDC_ACC_W-1] == acc_out.im[DDC_ACC_W-2]))
  else $error("%m: accumulator left the range of +-2^32");

  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_en |-> !$isunknown(acc_out))
  else $error("%m: output accumulator unknown");

endmodule
