// =============================================================================
// rdg_sincos.sv : table sine and cosine with slope correction
// =============================================================================

module rdg_sincos
  import rdg_stolt_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_en,
    // The table and slope correction use the top 24 bits only
    /* verilator lint_off UNUSEDSIGNAL */
    input  phase_t i_phase,
    /* verilator lint_on UNUSEDSIGNAL */
    output trig_t  o_cos,
    output trig_t  o_sin
);

  localparam int INDEX_W = 12;
  localparam int RESID_W = 13;
  localparam int ANGLE_W = 16;
  localparam int SUM_W = TRIG_W + 25;
  localparam logic [23:0] ROUND_HALF = 24'h80_0000;
  localparam logic [23:0] ROUND_BELOW_HALF = 24'h7F_FFFF;
  localparam int TWO_PI_Q12 = 25736;
  localparam logic [INDEX_W-1:0] HALF_STEP = 12'd2048;

  // ---------------------------------------------------------------------------
  // Index, residual and table
  // ---------------------------------------------------------------------------
  logic        [       23:0] phase_top;
  logic        [       23:0] rounded;
  logic        [INDEX_W-1:0] index;
  logic        [        9:0] offset;
  logic        [       10:0] addr_up;
  logic        [       10:0] addr_down;
  logic        [       18:0] value_up;
  logic        [       18:0] value_down;
  logic signed [RESID_W-1:0] residual;
  logic        [INDEX_W-1:0] index_r;
  logic signed [RESID_W-1:0] residual_r;
  logic        [       18:0] value_up_r;
  logic        [       18:0] value_down_r;
  logic        [        1:0] quadrant_r;
  trig_t                     cos_coarse;
  trig_t                     sin_coarse;

  assign phase_top = i_phase[PHASE_W-1-:24];
  assign rounded   = phase_top + {12'd0, HALF_STEP};
  assign index     = rounded[23:12];
  assign residual  = $signed({1'b0, rounded[11:0]}) - $signed({1'b0, HALF_STEP});
  assign offset    = index_r[9:0];
  assign addr_up   = {1'b0, offset};
  assign addr_down = 11'd1024 - {1'b0, offset};

  rdg_sincos_rom u_rom_up (
      .i_index(addr_up),
      .o_value(value_up)
  );

  rdg_sincos_rom u_rom_down (
      .i_index(addr_down),
      .o_value(value_down)
  );

  always_comb begin
    unique case (quadrant_r)
      2'd0: begin
        cos_coarse = trig_t'(value_down_r);
        sin_coarse = trig_t'(value_up_r);
      end
      2'd1: begin
        cos_coarse = -trig_t'(value_up_r);
        sin_coarse = trig_t'(value_down_r);
      end
      2'd2: begin
        cos_coarse = -trig_t'(value_down_r);
        sin_coarse = -trig_t'(value_up_r);
      end
      default: begin
        cos_coarse = trig_t'(value_up_r);
        sin_coarse = -trig_t'(value_down_r);
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------
  trig_t                      cos_r;
  trig_t                      sin_r;
  logic signed [RESID_W+15:0] angle_prod_r;
  logic signed [ ANGLE_W-1:0] angle_r;
  logic signed [ ANGLE_W-1:0] neg_angle_r;
  logic signed [ ANGLE_W-1:0] angle;
  logic signed [   SUM_W-1:0] sin_sum;
  logic signed [   SUM_W-1:0] cos_sum;

  assign angle = ANGLE_W'((angle_prod_r + (RESID_W + 16)'(2048)) >>> 12);

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      index_r      <= index;
      residual_r   <= residual;

      angle_prod_r <= residual_r * $signed((RESID_W + 16)'(TWO_PI_Q12));
      value_up_r   <= value_up;
      value_down_r <= value_down;
      quadrant_r   <= index_r[11:10];

      angle_r      <= angle;
      neg_angle_r  <= -angle;
      cos_r        <= cos_coarse;
      sin_r        <= sin_coarse;
    end
  end

  // Slope correction with its rounding constant as the addend. The cosine
  // subtracts, so it adds the negated angle and rounds with 2^23 - 1.
  rdg_mac #(
      .A_W  (ANGLE_W),
      .B_W  (TRIG_W),
      .OUT_W(SUM_W),
      .SLICE(10),
      .CHUNK(23)
  ) u_sin_corr (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  (angle_r),
      .i_b  (cos_r),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  (SUM_W'($signed({sin_r, ROUND_HALF}))),
      .o_sum(sin_sum)
  );

  rdg_mac #(
      .A_W  (ANGLE_W),
      .B_W  (TRIG_W),
      .OUT_W(SUM_W),
      .SLICE(10),
      .CHUNK(23)
  ) u_cos_corr (
      .i_clk(i_clk),
      .i_en (i_en),
      .i_a  (neg_angle_r),
      .i_b  (sin_r),
      .i_a1 ('0),
      .i_b1 ('0),
      .i_c  (SUM_W'($signed({cos_r, ROUND_BELOW_HALF}))),
      .o_sum(cos_sum)
  );

  assign o_sin = trig_t'(sin_sum >>> 24);
  assign o_cos = trig_t'(cos_sum >>> 24);

endmodule
