// =============================================================================
// rdg_sincos.sv : midpoint table sine and cosine with slope correction
// =============================================================================

module rdg_sincos
  import rdg_stolt_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_en,
    // The table and correction use P[31:6] only
    /* verilator lint_off UNUSEDSIGNAL */
    input  phase_t i_phase,
    /* verilator lint_on UNUSEDSIGNAL */
    output trig_t  o_cos,
    output trig_t  o_sin
);

  localparam int INDEX_W = 8;
  localparam int TABLE_W = 20;
  localparam int MID_W = TABLE_W + 1;
  localparam int RESID_W = 16;
  localparam int ANGLE_W = 17;
  localparam int ANGLE_PROD_W = RESID_W + 15;
  localparam int SUM_W = 46;
  localparam int BASE_SHIFT = 24;
  localparam int OUT_SHIFT = 26;
  localparam int TWO_PI_Q12 = 25736;

  // ---------------------------------------------------------------------------
  // Segment, residual and table
  // ---------------------------------------------------------------------------
  // The phase is registered before the table, because it may arrive late
  // from an adder in front of the generator.
  logic        [     INDEX_W-1:0] index_r;
  logic        [             1:0] quadrant_r;
  logic signed [     RESID_W-1:0] resid_r;
  logic        [     TABLE_W-1:0] value_up;
  logic        [     TABLE_W-1:0] value_down;
  logic        [             1:0] quadrant_d_r;
  logic        [     TABLE_W-1:0] up_r;
  logic        [     TABLE_W-1:0] down_r;
  logic signed [ANGLE_PROD_W-1:0] angle_prod_r;

  // The residual from the midpoint is P[21:6] - 2^15, its top bit inverted
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      quadrant_r <= i_phase[31:30];
      index_r    <= i_phase[29:22];
      resid_r    <= $signed({~i_phase[21], i_phase[20:6]});
    end
  end

  rdg_sincos_rom u_rom_up (
      .i_index(index_r),
      .o_value(value_up)
  );

  rdg_sincos_rom u_rom_down (
      .i_index(~index_r),
      .o_value(value_down)
  );

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      quadrant_d_r <= quadrant_r;
      up_r         <= value_up;
      down_r       <= value_down;
      angle_prod_r <= resid_r * $signed(ANGLE_PROD_W'(TWO_PI_Q12));
    end
  end

  // ---------------------------------------------------------------------------
  // Midpoint pair and residual angle
  // ---------------------------------------------------------------------------
  logic signed [  MID_W-1:0] up;
  logic signed [  MID_W-1:0] down;
  logic signed [  MID_W-1:0] cos0_r;
  logic signed [  MID_W-1:0] sin0_r;
  logic signed [  MID_W-1:0] neg_sin0_r;
  logic signed [ANGLE_W-1:0] angle_r;

  assign up   = $signed({1'b0, up_r});
  assign down = $signed({1'b0, down_r});

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      unique case (quadrant_d_r)
        2'd0: begin
          cos0_r     <= down;
          sin0_r     <= up;
          neg_sin0_r <= -up;
        end
        2'd1: begin
          cos0_r     <= -up;
          sin0_r     <= down;
          neg_sin0_r <= -down;
        end
        2'd2: begin
          cos0_r     <= -down;
          sin0_r     <= -up;
          neg_sin0_r <= up;
        end
        default: begin
          cos0_r     <= up;
          sin0_r     <= -down;
          neg_sin0_r <= down;
        end
      endcase
      angle_r <= ANGLE_W'((angle_prod_r + ANGLE_PROD_W'(1 << 13)) >>> 14);
    end
  end

  // ---------------------------------------------------------------------------
  // Correction
  // ---------------------------------------------------------------------------
  // Each output is its midpoint value plus the slope product and the rounding
  // constant in one multiply-add
  logic signed [SUM_W-1:0] sin_sum;
  logic signed [SUM_W-1:0] cos_sum;

  rdg_mac #(
      .A_W     (ANGLE_W),
      .B_W     (MID_W),
      .OUT_W   (SUM_W),
      .SLICE   (8),
      .CHUNK   (23),
      .PRODUCTS(1)
  ) u_sin_corr (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  (angle_r),
      .i_b  (cos0_r),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  ((SUM_W'(sin0_r) <<< BASE_SHIFT) + (SUM_W'(1) <<< (OUT_SHIFT - 1))),
      .o_sum(sin_sum)
  );

  rdg_mac #(
      .A_W     (ANGLE_W),
      .B_W     (MID_W),
      .OUT_W   (SUM_W),
      .SLICE   (8),
      .CHUNK   (23),
      .PRODUCTS(1)
  ) u_cos_corr (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  (angle_r),
      .i_b  (neg_sin0_r),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  ((SUM_W'(cos0_r) <<< BASE_SHIFT) + (SUM_W'(1) <<< (OUT_SHIFT - 1))),
      .o_sum(cos_sum)
  );

  assign o_sin = trig_t'(sin_sum >>> OUT_SHIFT);
  assign o_cos = trig_t'(cos_sum >>> OUT_SHIFT);

endmodule
