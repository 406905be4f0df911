// =============================================================================
// rdg_fft_twmul.sv : two-stage complex twiddle multiplier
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

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PSUM_W-1:0] acc_t;

  prod_t                     re_re_r;
  prod_t                     im_im_r;
  prod_t                     re_im_r;
  prod_t                     im_re_r;
  logic                      count_r;
  acc_t                      acc_re;
  acc_t                      acc_im;
  logic    [            1:0] sat_flags;
  cplx18_t                   result;
  cplx18_t                   data_r;
  logic    [STAGE_SAT_W-1:0] sat_count_r;

  // ---------------------------------------------------------------------------
  // Round by 16 bits and saturate one component
  // ---------------------------------------------------------------------------
  function automatic logic [DATA_W:0] round_saturate(acc_t value);
    acc_t                     rounded;
    logic signed [DATA_W-1:0] component;
    logic                     saturated;
    rounded   = (value + (acc_t'(1) <<< (TW_FRAC - 1))) >>> TW_FRAC;
    saturated = 1'b0;
    if (rounded > acc_t'(2 ** (DATA_W - 1) - 1)) begin
      component = {1'b0, {(DATA_W - 1) {1'b1}}};
      saturated = 1'b1;
    end else if (rounded < -acc_t'(2 ** (DATA_W - 1))) begin
      component = {1'b1, {(DATA_W - 1) {1'b0}}};
      saturated = 1'b1;
    end else begin
      component = DATA_W'(rounded);
    end
    return {saturated, component};
  endfunction

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_step) begin
      re_re_r <= prod_t'(i_data.re) * prod_t'(i_twiddle.re);
      im_im_r <= prod_t'(i_data.im) * prod_t'(i_twiddle.im);
      re_im_r <= prod_t'(i_data.re) * prod_t'(i_twiddle.im);
      im_re_r <= prod_t'(i_data.im) * prod_t'(i_twiddle.re);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= 1'b0;
    end else if (i_step) begin
      count_r <= i_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Sums, rounding and saturation
  // ---------------------------------------------------------------------------
  assign acc_re = acc_t'(re_re_r) - acc_t'(im_im_r);
  assign acc_im = acc_t'(re_im_r) + acc_t'(im_re_r);

  assign {sat_flags[0], result.re} = round_saturate(acc_re);
  assign {sat_flags[1], result.im} = round_saturate(acc_im);

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      data_r <= result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_count_r <= '0;
    end else if (i_step && count_r) begin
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
      i_step && i_count |-> (i_twiddle.re <= 18'sd65536) && (i_twiddle.re >= -18'sd65536) &&
      (i_twiddle.im <= 18'sd65536) && (i_twiddle.im >= -18'sd65536))
  else $error("%m: twiddle outside the unit circle bound");

endmodule
