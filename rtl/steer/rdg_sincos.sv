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
  localparam int PROD_W = ANGLE_W + TRIG_W;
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
  trig_t cos_r[3:5];
  trig_t sin_r[3:5];
  logic signed [RESID_W+15:0] angle_prod_r;
  logic signed [ANGLE_W-1:0] angle_r;
  logic signed [ANGLE_W-1:0] angle;
  logic signed [PROD_W-1:0] sin_prod;
  logic signed [PROD_W-1:0] cos_prod;
  trig_t cos_out_r;
  trig_t sin_out_r;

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
      cos_r[3]     <= cos_coarse;
      sin_r[3]     <= sin_coarse;

      cos_r[4]     <= cos_r[3];
      sin_r[4]     <= sin_r[3];

      cos_r[5]     <= cos_r[4];
      sin_r[5]     <= sin_r[4];

      sin_out_r    <= sin_r[5] + TRIG_W'((sin_prod + PROD_W'(1 << 23)) >>> 24);
      cos_out_r    <= cos_r[5] - TRIG_W'((cos_prod + PROD_W'(1 << 23)) >>> 24);
    end
  end

  rdg_mul #(
      .A_W(ANGLE_W),
      .B_W(TRIG_W)
  ) u_sin_corr (
      .i_clk (i_clk),
      .i_en  (i_en),
      .i_a   (angle_r),
      .i_b   (cos_r[3]),
      .o_prod(sin_prod)
  );

  rdg_mul #(
      .A_W(ANGLE_W),
      .B_W(TRIG_W)
  ) u_cos_corr (
      .i_clk (i_clk),
      .i_en  (i_en),
      .i_a   (angle_r),
      .i_b   (sin_r[3]),
      .o_prod(cos_prod)
  );

  assign o_cos = cos_out_r;
  assign o_sin = sin_out_r;

endmodule
