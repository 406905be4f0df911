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

  localparam int SUM_W = SAMPLE_W + TRIG_W + 2;
  localparam int MAC_LAT = 4;
  localparam int OUT_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam int OUT_MIN = -(1 << (SAMPLE_W - 1));

  // ---------------------------------------------------------------------------
  // Products and sums
  // ---------------------------------------------------------------------------
  // re cos - im sin is formed as re cos + (~im) sin + sin, because ~im is
  // free and -im would overflow at -32768. The rounding constant joins the
  // addend.
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;
  logic signed [SUM_W-1:0] round_const;
  logic                    half_d;

  assign round_const = i_half ? (SUM_W'(1) <<< TRIG_FRAC) : (SUM_W'(1) <<< (TRIG_FRAC - 1));

  rdg_mac #(
      .A_W     (SAMPLE_W),
      .B_W     (TRIG_W),
      .OUT_W   (SUM_W),
      .SLICE   (9),
      .CHUNK   (19),
      .PRODUCTS(2)
  ) u_real (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  (i_data.re),
      .i_b  (i_cos),
      .i_a1 (~i_data.im),
      .i_b1 (i_sin),
      .i_c  (SUM_W'(i_sin) + round_const),
      .o_sum(sum_re)
  );

  rdg_mac #(
      .A_W     (SAMPLE_W),
      .B_W     (TRIG_W),
      .OUT_W   (SUM_W),
      .SLICE   (9),
      .CHUNK   (19),
      .PRODUCTS(2)
  ) u_imag (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  (i_data.re),
      .i_b  (i_sin),
      .i_a1 (i_data.im),
      .i_b1 (i_cos),
      .i_c  (round_const),
      .o_sum(sum_im)
  );

  rdg_en_delay #(
      .WIDTH(1),
      .DEPTH(MAC_LAT)
  ) u_half_delay (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_en   (i_en),
      .i_data (i_half),
      .o_data (half_d)
  );

  // ---------------------------------------------------------------------------
  // Saturate
  // ---------------------------------------------------------------------------
  logic signed [SUM_W-1:0] round_re;
  logic signed [SUM_W-1:0] round_im;
  logic                    sat_re;
  logic                    sat_im;
  cplx16_t                 out_nxt;
  cplx16_t                 out_r;
  logic        [      1:0] sat_count_r;

  always_comb begin
    if (half_d) begin
      round_re = sum_re >>> (TRIG_FRAC + 1);
      round_im = sum_im >>> (TRIG_FRAC + 1);
    end else begin
      round_re = sum_re >>> TRIG_FRAC;
      round_im = sum_im >>> TRIG_FRAC;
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
