// =============================================================================
// rdg_rotator.sv : complex rotation with rounding and saturation
// =============================================================================

module rdg_rotator
  import rdg_pkg::*;
  import rdg_stolt_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_en,
    input  cplx16_t       i_data,
    input  trig_t         i_cos,
    input  trig_t         i_sin,
    input  logic          i_half,
    output cplx16_t       o_data,
    output logic    [1:0] o_sat_count
);

  localparam int PROD_W = SAMPLE_W + TRIG_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int OUT_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam int OUT_MIN = -(1 << (SAMPLE_W - 1));

  // ---------------------------------------------------------------------------
  // Products and sums
  // ---------------------------------------------------------------------------
  logic signed [PROD_W-1:0] re_cos_r;
  logic signed [PROD_W-1:0] im_sin_r;
  logic signed [PROD_W-1:0] re_sin_r;
  logic signed [PROD_W-1:0] im_cos_r;
  logic signed [PROD_W-1:0] re_cos2_r;
  logic signed [PROD_W-1:0] im_sin2_r;
  logic signed [PROD_W-1:0] re_sin2_r;
  logic signed [PROD_W-1:0] im_cos2_r;
  logic signed [ SUM_W-1:0] sum_re_r;
  logic signed [ SUM_W-1:0] sum_im_r;
  logic                     half_r    [1:3];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      re_cos_r  <= i_data.re * i_cos;
      im_sin_r  <= i_data.im * i_sin;
      re_sin_r  <= i_data.re * i_sin;
      im_cos_r  <= i_data.im * i_cos;
      half_r[1] <= i_half;

      re_cos2_r <= re_cos_r;
      im_sin2_r <= im_sin_r;
      re_sin2_r <= re_sin_r;
      im_cos2_r <= im_cos_r;
      half_r[2] <= half_r[1];

      sum_re_r  <= SUM_W'(re_cos2_r) - SUM_W'(im_sin2_r);
      sum_im_r  <= SUM_W'(re_sin2_r) + SUM_W'(im_cos2_r);
      half_r[3] <= half_r[2];
    end
  end

  // ---------------------------------------------------------------------------
  // Round and saturate
  // ---------------------------------------------------------------------------
  logic signed [SUM_W-1:0] round_re;
  logic signed [SUM_W-1:0] round_im;
  logic                    sat_re;
  logic                    sat_im;
  cplx16_t                 out_nxt;
  cplx16_t                 out_r;
  logic        [      1:0] sat_count_r;

  always_comb begin
    if (half_r[3]) begin
      round_re = (sum_re_r + SUM_W'(1 << TRIG_FRAC)) >>> (TRIG_FRAC + 1);
      round_im = (sum_im_r + SUM_W'(1 << TRIG_FRAC)) >>> (TRIG_FRAC + 1);
    end else begin
      round_re = (sum_re_r + SUM_W'(1 << (TRIG_FRAC - 1))) >>> TRIG_FRAC;
      round_im = (sum_im_r + SUM_W'(1 << (TRIG_FRAC - 1))) >>> TRIG_FRAC;
    end

    sat_re = (round_re > SUM_W'(OUT_MAX)) || (round_re < SUM_W'(OUT_MIN));
    sat_im = (round_im > SUM_W'(OUT_MAX)) || (round_im < SUM_W'(OUT_MIN));

    if (round_re > SUM_W'(OUT_MAX)) begin
      out_nxt.re = SAMPLE_W'(OUT_MAX);
    end else if (round_re < SUM_W'(OUT_MIN)) begin
      out_nxt.re = SAMPLE_W'(OUT_MIN);
    end else begin
      out_nxt.re = SAMPLE_W'(round_re);
    end

    if (round_im > SUM_W'(OUT_MAX)) begin
      out_nxt.im = SAMPLE_W'(OUT_MAX);
    end else if (round_im < SUM_W'(OUT_MIN)) begin
      out_nxt.im = SAMPLE_W'(OUT_MIN);
    end else begin
      out_nxt.im = SAMPLE_W'(round_im);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      out_r       <= out_nxt;
      sat_count_r <= {1'b0, sat_re} + {1'b0, sat_im};
    end
  end

  assign o_data      = out_r;
  assign o_sat_count = sat_count_r;

endmodule
