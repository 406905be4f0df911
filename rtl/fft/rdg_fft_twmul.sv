// =============================================================================
// rdg_fft_twmul.sv : four-stage complex twiddle multiplier
// =============================================================================

module rdg_fft_twmul
  import rdg_pkg::*;
  import rdg_fft_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_step,
    input  logic                       i_count,
    input  twiddle_t                   i_twiddle,
    input  cplx18_t                    i_data,
    input  presum_t                    i_data_sum,
    output cplx18_t                    o_data,
    output logic     [STAGE_SAT_W-1:0] o_sat_count
);

  localparam int HALF_W = DATA_W / 2;
  localparam int WIDE_W = DATA_W + 1;
  localparam int PART_W = 2 * HALF_W + 2;
  localparam int LOW_W = TW_FRAC + 2;
  localparam int HIGH_W = PROD_W - TW_FRAC + 1;
  localparam int ROUND_W = HIGH_W + 1;
  localparam int ROUND_SPLIT = 4;

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [HALF_W:0] half_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [LOW_W-1:0] low_t;
  typedef logic signed [HIGH_W-1:0] high_t;
  typedef logic signed [ROUND_W-1:0] round_t;
  typedef logic [DATA_W-ROUND_SPLIT-1:0] round_upper_t;
  typedef logic signed [ROUND_SPLIT+1:0] round_lower_t;

  // A complex sum is kept as high * 2^16 + low, with each part summed on its
  // own. The high part sums the product bits above the fraction and the low
  // part the fraction bits zero-extended. Only the top bits of the low part,
  // its guard bit and a sticky OR of the bits below are registered.
  typedef struct packed {
    high_t                    high;
    logic [LOW_W-TW_FRAC-1:0] overflow;
    logic                     guard;
    logic                     sticky;
  } split_t;

  // Partial products of one real product: with x = xh * 2^9 + xl and
  // w = wh * 2^9 + wl (xh, wh signed, xl, wl unsigned),
  // x * w = xh * wh * 2^18 + (xh * wl + xl * wh) * 2^9 + xl * wl.
  // xh and wh take 10 bits, and xl up to 10 bits (0 to 1022).
  typedef struct packed {
    part_t high_high;
    part_t high_low;
    part_t low_high;
    part_t low_low;
  } partial_t;

  wide_t                      tw_sum_r;
  wide_t                      tw_diff_r;
  partial_t                   common_r;
  partial_t                   re_part_r;
  partial_t                   im_part_r;
  prod_t                      common_prod_r;
  prod_t                      re_prod_r;
  prod_t                      im_prod_r;
  split_t                     sum_re_r;
  split_t                     sum_im_r;
  twiddle_t                   twiddle_r;
  logic                       count0_r;
  logic                       count1_r;
  logic                       count2_r;
  logic                       count3_r;
  logic     [            1:0] sat_flags;
  cplx18_t                    result;
  cplx18_t                    data_r;
  logic     [STAGE_SAT_W-1:0] sat_count_r;

  function automatic presum_t halves(wide_t x);
    return '{high: x[WIDE_W-1:HALF_W], low: {2'b00, x[HALF_W-1:0]}};
  endfunction

  function automatic partial_t partial(presum_t x, wide_t w);
    partial_t                       value;
    half_t                          x_high;
    logic signed [PRESUM_SPLIT+1:0] x_low;
    half_t                          w_high;
    half_t                          w_low;
    x_high          = x.high;
    x_low           = x.low;
    w_high          = w[WIDE_W-1:HALF_W];
    w_low           = {1'b0, w[HALF_W-1:0]};
    value.high_high = part_t'(x_high * w_high);
    value.high_low  = part_t'(x_high * w_low);
    value.low_high  = part_t'(x_low * w_high);
    value.low_low   = part_t'(x_low * w_low);
    return value;
  endfunction

  // The four partial products are reduced to two carry-save words, which are
  // added in two halves, the upper half formed for both carries of the lower
  localparam int COMBINE_LOW_W = PROD_W / 2;
  localparam int COMBINE_HIGH_W = PROD_W - COMBINE_LOW_W;

  function automatic prod_t combine(partial_t value);
    prod_t                      word       [4];
    prod_t                      sum_word;
    prod_t                      carry_word;
    logic  [   COMBINE_LOW_W:0] low;
    logic  [COMBINE_HIGH_W-1:0] high;
    logic  [COMBINE_HIGH_W-1:0] high_carry;
    word[0] = prod_t'(value.low_low);
    word[1] = prod_t'(value.high_low) <<< HALF_W;
    word[2] = prod_t'(value.low_high) <<< HALF_W;
    word[3] = prod_t'(value.high_high) <<< (2 * HALF_W);
    sum_word = word[0] ^ word[1] ^ word[2];
    carry_word = ((word[0] & word[1]) | (word[0] & word[2]) | (word[1] & word[2])) <<< 1;
    word[0] = sum_word ^ carry_word ^ word[3];
    word[1] = ((sum_word & carry_word) | (sum_word & word[3]) | (carry_word & word[3])) <<< 1;
    low        = (COMBINE_LOW_W + 1)'(word[0][COMBINE_LOW_W-1:0]) +
                 (COMBINE_LOW_W + 1)'(word[1][COMBINE_LOW_W-1:0]);
    high = word[0][PROD_W-1:COMBINE_LOW_W] + word[1][PROD_W-1:COMBINE_LOW_W];
    high_carry = word[0][PROD_W-1:COMBINE_LOW_W] + word[1][PROD_W-1:COMBINE_LOW_W] +
                 COMBINE_HIGH_W'(1);
    return {low[COMBINE_LOW_W] ? high_carry : high, low[COMBINE_LOW_W-1:0]};
  endfunction

  function automatic split_t split_sum(prod_t left, prod_t right, logic subtract);
    split_t value;
    low_t   low;
    low_t   left_low;
    low_t   right_low;
    high_t  left_high;
    high_t  right_high;
    left_low   = low_t'({1'b0, left[TW_FRAC-1:0]});
    right_low  = low_t'({1'b0, right[TW_FRAC-1:0]});
    left_high  = high_t'($signed(left[PROD_W-1:TW_FRAC]));
    right_high = high_t'($signed(right[PROD_W-1:TW_FRAC]));
    if (subtract) begin
      value.high = left_high - right_high;
      low        = left_low - right_low;
    end else begin
      value.high = left_high + right_high;
      low        = left_low + right_low;
    end
    value.overflow = low[LOW_W-1:TW_FRAC];
    value.guard    = low[TW_FRAC-1];
    value.sticky   = |low[TW_FRAC-2:0];
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Round by 16 bits half to even and saturate one component
  // ---------------------------------------------------------------------------
  // The low part lies in (-2^16, 2^17). The quotient by 2^16 is high plus
  // low[17:16] as a signed value, and low[15:0] is the remainder.
  // The adjustment of -2 to 2 is added to the lowest ROUND_SPLIT bits of
  // high, and their carry of -1, 0 or 1 picks the upper bits of the result,
  // decremented, as they are or incremented. The saturation compares high
  // with the limits moved by each adjustment, so it does not wait for the sum.
  function automatic logic [DATA_W:0] round_saturate(split_t value);
    logic signed  [       2:0] adjust;
    round_lower_t              lower;
    round_upper_t              upper;
    logic                      kept_lsb;
    logic                      above;
    logic                      below;
    logic signed  [DATA_W-1:0] component;
    kept_lsb = value.high[0] ^ value.overflow[0];
    adjust = 3'($signed(value.overflow)) + 3'(value.guard && (value.sticky || kept_lsb));

    above = 1'b0;
    below = 1'b0;
    for (int step = -2; step <= 2; step++) begin
      if (adjust == 3'(step)) begin
        above = round_t'(value.high) > round_t'(2 ** (DATA_W - 1) - 1 - step);
        below = round_t'(value.high) < round_t'(-(2 ** (DATA_W - 1)) - step);
      end
    end

    lower = round_lower_t'({1'b0, value.high[ROUND_SPLIT-1:0]}) + round_lower_t'(adjust);
    upper = value.high[DATA_W-1:ROUND_SPLIT];
    unique case (lower[ROUND_SPLIT+1:ROUND_SPLIT])
      2'b01:   upper = upper + round_upper_t'(1);
      2'b11:   upper = upper - round_upper_t'(1);
      default: upper = upper;
    endcase

    if (above) begin
      component = {1'b0, {(DATA_W - 1) {1'b1}}};
    end else if (below) begin
      component = {1'b1, {(DATA_W - 1) {1'b0}}};
    end else begin
      component = {upper, lower[ROUND_SPLIT-1:0]};
    end
    return {above || below, component};
  endfunction

  // ---------------------------------------------------------------------------
  // Twiddle register
  // ---------------------------------------------------------------------------
  // The shared twiddle generator runs one step ahead, so every lane takes the
  // factor into a register of its own next to its multiplier, with the sum
  // and difference of its parts for the three-product form below
  always_ff @(posedge i_clk) begin
    if (i_step) begin
      twiddle_r <= i_twiddle;
      tw_sum_r  <= wide_t'(i_twiddle.re) + wide_t'(i_twiddle.im);
      tw_diff_r <= wide_t'(i_twiddle.im) - wide_t'(i_twiddle.re);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count0_r <= 1'b0;
    end else if (i_step) begin
      count0_r <= i_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: partial products
  // ---------------------------------------------------------------------------
  // Three real products give the complex product of x = a + jb and
  // w = c + jd: with k1 = c (a + b), k2 = a (d - c) and k3 = b (c + d),
  // re = k1 - k3 and im = k1 + k2. Every product is exact, so the sums equal
  // those of the four-product form. Each product is split into four partial
  // products of at most 10 x 10 bits to keep it within one clock at the slow
  // corner. The butterfly before hands over a + b as the registered sums of
  // its halves, so no adder sits ahead of the multipliers.
  always_ff @(posedge i_clk) begin
    if (i_step) begin
      common_r  <= partial(i_data_sum, wide_t'(twiddle_r.re));
      re_part_r <= partial(halves(wide_t'(i_data.im)), tw_sum_r);
      im_part_r <= partial(halves(wide_t'(i_data.re)), tw_diff_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: products
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_step) begin
      common_prod_r <= combine(common_r);
      re_prod_r     <= combine(re_part_r);
      im_prod_r     <= combine(im_part_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: complex sums
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_step) begin
      sum_re_r <= split_sum(common_prod_r, re_prod_r, 1'b1);
      sum_im_r <= split_sum(common_prod_r, im_prod_r, 1'b0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count1_r <= 1'b0;
      count2_r <= 1'b0;
      count3_r <= 1'b0;
    end else if (i_step) begin
      count1_r <= count0_r;
      count2_r <= count1_r;
      count3_r <= count2_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: rounding and saturation
  // ---------------------------------------------------------------------------
  assign {sat_flags[0], result.re} = round_saturate(sum_re_r);
  assign {sat_flags[1], result.im} = round_saturate(sum_im_r);

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      data_r <= result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_count_r <= '0;
    end else if (i_step && count3_r) begin
      sat_count_r <= STAGE_SAT_W'(sat_flags[0]) + STAGE_SAT_W'(sat_flags[1]);
    end else begin
      sat_count_r <= '0;
    end
  end

  assign o_data      = data_r;
  assign o_sat_count = sat_count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The reset can come from a register, which rises at the edge where it
  // first resets this unit, so every check also waits for the sampled reset
  a_twiddle_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_step && count0_r |-> (twiddle_r.re <= 18'sd65536) && (twiddle_r.re >= -18'sd65536) &&
      (twiddle_r.im <= 18'sd65536) && (twiddle_r.im >= -18'sd65536))
  else $error("%m: twiddle outside the unit circle bound");

endmodule
