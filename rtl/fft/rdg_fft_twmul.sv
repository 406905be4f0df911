// =============================================================================
// rdg_fft_twmul.sv : three-stage complex twiddle multiplier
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
    output cplx18_t                    o_data,
    output logic     [STAGE_SAT_W-1:0] o_sat_count
);

  localparam int PSUM_W = PROD_W + 1;
  localparam int LOW_W = TW_W / 2;
  localparam int HIGH_W = TW_W - LOW_W;
  localparam int PART_W = DATA_W + LOW_W + 1;

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [PSUM_W-1:0] psum_t;

  // Partial products of one real product, x * w = x * high * 2^LOW_W + x * low
  typedef struct packed {
    part_t high;
    part_t low;
  } partial_t;

  partial_t                   re_re_r;
  partial_t                   im_im_r;
  partial_t                   re_im_r;
  partial_t                   im_re_r;
  psum_t                      sum_re_r;
  psum_t                      sum_im_r;
  twiddle_t                   twiddle_r;
  logic                       count0_r;
  logic                       count1_r;
  logic                       count2_r;
  logic     [            1:0] sat_flags;
  cplx18_t                    result;
  cplx18_t                    data_r;
  logic     [STAGE_SAT_W-1:0] sat_count_r;

  function automatic partial_t partial(logic signed [DATA_W-1:0] x, logic signed [TW_W-1:0] w);
    partial_t                 value;
    logic signed [HIGH_W-1:0] high;
    logic signed [   LOW_W:0] low;
    high       = w[TW_W-1:LOW_W];
    low        = {1'b0, w[LOW_W-1:0]};
    value.high = part_t'(x) * part_t'(high);
    value.low  = part_t'(x) * part_t'(low);
    return value;
  endfunction

  function automatic psum_t combine(partial_t value);
    return (psum_t'(value.high) <<< LOW_W) + psum_t'(value.low);
  endfunction

  // ---------------------------------------------------------------------------
  // Round by 16 bits and saturate one component
  // ---------------------------------------------------------------------------
  function automatic logic [DATA_W:0] round_saturate(psum_t value);
    psum_t                    rounded;
    logic signed [DATA_W-1:0] component;
    logic                     saturated;
    rounded   = (value + (psum_t'(1) <<< (TW_FRAC - 1))) >>> TW_FRAC;
    saturated = 1'b0;
    if (rounded > psum_t'(2 ** (DATA_W - 1) - 1)) begin
      component = {1'b0, {(DATA_W - 1) {1'b1}}};
      saturated = 1'b1;
    end else if (rounded < -psum_t'(2 ** (DATA_W - 1))) begin
      component = {1'b1, {(DATA_W - 1) {1'b0}}};
      saturated = 1'b1;
    end else begin
      component = DATA_W'(rounded);
    end
    return {saturated, component};
  endfunction

  // ---------------------------------------------------------------------------
  // Twiddle register
  // ---------------------------------------------------------------------------
  // The shared twiddle generator runs one step ahead, so every lane takes the
  // factor into a register of its own next to its multiplier
  always_ff @(posedge i_clk) begin
    if (i_step) begin
      twiddle_r <= i_twiddle;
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
  // Each 18 x 18 product is split into two 18 x 9 products to keep the
  // multiplier within one clock at the slow corner
  always_ff @(posedge i_clk) begin
    if (i_step) begin
      re_re_r <= partial(i_data.re, twiddle_r.re);
      im_im_r <= partial(i_data.im, twiddle_r.im);
      re_im_r <= partial(i_data.re, twiddle_r.im);
      im_re_r <= partial(i_data.im, twiddle_r.re);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: products and complex sums
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_step) begin
      sum_re_r <= combine(re_re_r) - combine(im_im_r);
      sum_im_r <= combine(re_im_r) + combine(im_re_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count1_r <= 1'b0;
      count2_r <= 1'b0;
    end else if (i_step) begin
      count1_r <= count0_r;
      count2_r <= count1_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: rounding and saturation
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
    end else if (i_step && count2_r) begin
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
  a_twiddle_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step && count0_r |-> (twiddle_r.re <= 18'sd65536) && (twiddle_r.re >= -18'sd65536) &&
      (twiddle_r.im <= 18'sd65536) && (twiddle_r.im >= -18'sd65536))
  else $error("%m: twiddle outside the unit circle bound");

endmodule
