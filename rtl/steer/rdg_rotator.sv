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
  logic signed [PROD_W-1:0] re_cos;
  logic signed [PROD_W-1:0] im_sin;
  logic signed [PROD_W-1:0] re_sin;
  logic signed [PROD_W-1:0] im_cos;
  logic signed [ SUM_W-1:0] sum_re_r;
  logic signed [ SUM_W-1:0] sum_im_r;
  logic                     half_r   [1:3];

  rdg_mul #(
      .A_W(SAMPLE_W),
      .B_W(TRIG_W)
  ) u_re_cos (
      .i_clk (i_clk),
      .i_en  (i_en),
      .i_a   (i_data.re),
      .i_b   (i_cos),
      .o_prod(re_cos)
  );

  rdg_mul #(
      .A_W(SAMPLE_W),
      .B_W(TRIG_W)
  ) u_im_sin (
      .i_clk (i_clk),
      .i_en  (i_en),
      .i_a   (i_data.im),
      .i_b   (i_sin),
      .o_prod(im_sin)
  );

  rdg_mul #(
      .A_W(SAMPLE_W),
      .B_W(TRIG_W)
  ) u_re_sin (
      .i_clk (i_clk),
      .i_en  (i_en),
      .i_a   (i_data.re),
      .i_b   (i_sin),
      .o_prod(re_sin)
  );

  rdg_mul #(
      .A_W(SAMPLE_W),
      .B_W(TRIG_W)
  ) u_im_cos (
      .i_clk (i_clk),
      .i_en  (i_en),
      .i_a   (i_data.im),
      .i_b   (i_cos),
      .o_prod(im_cos)
  );

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      half_r[1] <= i_half;
      half_r[2] <= half_r[1];
      sum_re_r  <= SUM_W'(re_cos) - SUM_W'(im_sin);
      sum_im_r  <= SUM_W'(re_sin) + SUM_W'(im_cos);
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
