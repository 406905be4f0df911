// =============================================================================
// rdg_detect.sv : magnitude, logarithm and display mapping of one pixel
// =============================================================================

module rdg_detect
  import rdg_pkg::*;
  import rdg_comp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Display mapping, stable for the pass
    input logic [DET_W-1:0] i_gain,
    input logic [DET_W-1:0] i_range,

    input logic    i_valid,
    input cplx32_t i_data,

    output logic   o_valid,
    output pixel_t o_pixel,
    output logic   o_sat
);

  localparam int STAGES = 7;
  localparam int OCTAVE_W = 7;
  localparam int SEL_W = 2;
  localparam int RANGE_DIGIT_W = 4;
  localparam int RANGE_DIGITS = DET_W / RANGE_DIGIT_W;

  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [OCTAVE_W-1:0] octave_t;
  typedef logic signed [LEVEL_W+RANGE_DIGIT_W:0] digit_part_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PROD_W-RANGE_SHIFT-1:0] scaled_t;

  logic      [STAGES-1:0] valid_r;
  logic                   mag_valid;
  logic      [ MAG_W-1:0] mag;
  norm_exp_t              mag_exp;

  // ---------------------------------------------------------------------------
  // Display mapping registers
  // ---------------------------------------------------------------------------
  // Each detector keeps its own copy, which synthesis would otherwise join
  // with those of the other detectors, so the range multiply starts nearby
  (* keep *)
  logic      [ DET_W-1:0] gain_r;
  (* keep *)
  logic      [ DET_W-1:0] range_r;

  always_ff @(posedge i_clk) begin
    gain_r  <= i_gain;
    range_r <= i_range;
  end

  // ---------------------------------------------------------------------------
  // Magnitude
  // ---------------------------------------------------------------------------
  rdg_cordic u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_valid),
      .i_data (i_data),
      .o_valid(mag_valid),
      .o_mag  (mag),
      .o_exp  (mag_exp)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], mag_valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Table index
  // ---------------------------------------------------------------------------
  logic    [LOG_INDEX_W-1:0] index;
  logic    [      SEL_W-1:0] msb_sel;
  logic    [LOG_INDEX_W-1:0] index_r;
  octave_t                   octave_r;

  always_comb begin
    if (mag[MAG_MSB_MIN+2]) begin
      msb_sel = SEL_W'(2);
      index   = mag[MAG_MSB_MIN+1-:LOG_INDEX_W];
    end else if (mag[MAG_MSB_MIN+1]) begin
      msb_sel = SEL_W'(1);
      index   = mag[MAG_MSB_MIN-:LOG_INDEX_W];
    end else begin
      msb_sel = SEL_W'(0);
      index   = mag[MAG_MSB_MIN-1-:LOG_INDEX_W];
    end
  end

  always_ff @(posedge i_clk) begin
    index_r  <= index;
    octave_r <= octave_t'(MAG_MSB_MIN - GUARD_W) + octave_t'(msb_sel) + octave_t'(mag_exp);
  end

  // ---------------------------------------------------------------------------
  // Logarithm and gain
  // ---------------------------------------------------------------------------
  logic   [LOG_VALUE_W-1:0] fraction;
  logic   [LOG_VALUE_W-1:0] fraction_r;
  level_t                   base_r;
  level_t                   level_r;

  rdg_log_rom u_log (
      .i_index(index_r),
      .o_value(fraction)
  );

  always_ff @(posedge i_clk) begin
    fraction_r <= fraction;
    base_r <= (level_t'(octave_r) <<< LOG_FRAC_W) - level_t'(LOG_CORDIC_GAIN) + level_t'($signed(
        gain_r
    ));
  end

  always_ff @(posedge i_clk) begin
    level_r <= base_r + level_t'({1'b0, fraction_r});
  end

  // ---------------------------------------------------------------------------
  // Range scaling
  // ---------------------------------------------------------------------------
  // The 17 x 16 product is formed from four 17 x 4 partial products, which
  // are summed into the two halves in the next stage and into the product in
  // the one after
  digit_part_t digit_part_r[RANGE_DIGITS];
  part_t       part_hi_r;
  part_t       part_lo_r;
  prod_t       prod_r;

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < RANGE_DIGITS; d++) begin
      digit_part_r[d] <=
          digit_part_t'(level_r * $signed({1'b0, range_r[d*RANGE_DIGIT_W+:RANGE_DIGIT_W]}));
    end
  end

  always_ff @(posedge i_clk) begin
    part_lo_r <= (part_t'(digit_part_r[1]) <<< RANGE_DIGIT_W) + part_t'(digit_part_r[0]);
    part_hi_r <= (part_t'(digit_part_r[3]) <<< RANGE_DIGIT_W) + part_t'(digit_part_r[2]);
  end

  always_ff @(posedge i_clk) begin
    prod_r <= (prod_t'(part_hi_r) <<< RANGE_HALF_W) + prod_t'(part_lo_r) +
              prod_t'(1 << (RANGE_SHIFT - 1));
  end

  // ---------------------------------------------------------------------------
  // Pixel
  // ---------------------------------------------------------------------------
  scaled_t scaled;
  logic    below;
  logic    above;

  assign scaled = scaled_t'(prod_r >>> RANGE_SHIFT);
  assign below  = (scaled < 0);
  assign above  = (scaled > scaled_t'(PIXEL_MAX));

  always_ff @(posedge i_clk) begin
    if (below) begin
      o_pixel <= '0;
    end else if (above) begin
      o_pixel <= pixel_t'(PIXEL_MAX);
    end else begin
      o_pixel <= pixel_t'(scaled);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_sat <= 1'b0;
    end else begin
      o_sat <= valid_r[STAGES-2] && (below || above);
    end
  end

  assign o_valid = valid_r[STAGES-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if (RANGE_DIGITS != 4 || 2 * RANGE_DIGIT_W != RANGE_HALF_W) begin : g_bad_digits
    $error("rdg_detect: the range must split into four digits, two a half");
  end

`ifndef SYNTHESIS
  a_sat_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sat |-> o_valid)
  else $error("%m: saturation reported without a pixel");

  a_octave_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[0] |-> (octave_r >= 0) && (octave_r <= octave_t'(ACC_W + 1)))
  else $error("%m: octave %0d out of range", octave_r);
`endif

endmodule
