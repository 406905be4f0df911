// =============================================================================
// rdg_cordic.sv : pipelined CORDIC magnitude of one pixel
// =============================================================================

module rdg_cordic
  import rdg_pkg::*;
  import rdg_comp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic    i_valid,
    input cplx32_t i_data,

    output logic                  o_valid,
    output logic      [MAG_W-1:0] o_mag,
    output norm_exp_t             o_exp
);

  localparam int STAGES = 4 + CORDIC_ITER;
  localparam int LOW_W = (CORDIC_W + 1) / 2;
  localparam int HIGH_W = CORDIC_W - LOW_W;

  typedef logic [ACC_W-1:0] mag32_t;
  typedef logic signed [CORDIC_W-1:0] cordic_t;

  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[STAGES-1];

  // ---------------------------------------------------------------------------
  // Absolute values
  // ---------------------------------------------------------------------------
  // The magnitude of -2^31 is 2^31, which still fits 32 unsigned bits
  mag32_t abs_re_r;
  mag32_t abs_im_r;

  always_ff @(posedge i_clk) begin
    abs_re_r <= i_data.re[ACC_W-1] ? mag32_t'(-i_data.re) : mag32_t'(i_data.re);
    abs_im_r <= i_data.im[ACC_W-1] ? mag32_t'(-i_data.im) : mag32_t'(i_data.im);
  end

  // ---------------------------------------------------------------------------
  // First octant
  // ---------------------------------------------------------------------------
  // A zero pixel is taken as a magnitude of 1, the smallest the log can show
  mag32_t big_r;
  mag32_t small_r;

  always_ff @(posedge i_clk) begin
    if (abs_re_r >= abs_im_r) begin
      big_r   <= (abs_re_r == '0) ? mag32_t'(1) : abs_re_r;
      small_r <= abs_im_r;
    end else begin
      big_r   <= abs_im_r;
      small_r <= abs_re_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Leading zeros
  // ---------------------------------------------------------------------------
  logic   [LZ_W-1:0] lz;
  logic   [LZ_W-1:0] lz_r;
  mag32_t            big_q_r;
  mag32_t            small_q_r;

  always_comb begin
    lz = '0;
    for (int bit_pos = 0; bit_pos < ACC_W; bit_pos++) begin
      if (big_r[bit_pos]) begin
        lz = LZ_W'(ACC_W - 1 - bit_pos);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lz_r      <= lz;
    big_q_r   <= big_r;
    small_q_r <= small_r;
  end

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------
  // Both parts shift by the same amount, so the larger one keeps MANT_W
  // significant bits and the exponent records the shift
  // Bits below the mantissa are dropped, which is the rounding the
  // arithmetic specifies
  /* verilator lint_off UNUSEDSIGNAL */
  mag32_t                    big_shift;
  mag32_t                    small_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  cordic_t                   x_r         [CORDIC_ITER+1];
  cordic_t                   y_r         [CORDIC_ITER+1];
  norm_exp_t                 exp_r       [CORDIC_ITER+1];
  // A copy of the sign of each y drives the add or subtract selects of the
  // next iteration, so the sign bit itself only feeds its own adder
  (* keep *)
  logic      [CORDIC_ITER:0] y_neg_r;

  assign big_shift   = big_q_r << lz_r;
  assign small_shift = small_q_r << lz_r;

  always_ff @(posedge i_clk) begin
    x_r[0]     <= cordic_t'({big_shift[ACC_W-1-:MANT_W], {GUARD_W{1'b0}}});
    y_r[0]     <= cordic_t'({small_shift[ACC_W-1-:MANT_W], {GUARD_W{1'b0}}});
    y_neg_r[0] <= 1'b0;
    exp_r[0]   <= norm_exp_t'(ACC_W - MANT_W) - norm_exp_t'(lz_r);
  end

  // ---------------------------------------------------------------------------
  // Vectoring iterations
  // ---------------------------------------------------------------------------
  // Each add or subtract is split in halves, and the upper half is summed
  // for both carries of the lower one, so no carry runs the whole width. The
  // upper sums are kept apart, or synthesis would join them into one chain.
  for (genvar iter = 0; iter < CORDIC_ITER; iter++) begin : g_iter
    cordic_t              x_term;
    cordic_t              y_term;
    logic    [   LOW_W:0] x_low;
    logic    [   LOW_W:0] y_low;
    (* keep *)
    logic    [HIGH_W-1:0] x_high [2];
    (* keep *)
    logic    [HIGH_W-1:0] y_high [2];
    cordic_t              x_next;
    cordic_t              y_next;

    // x subtracts while y is negative and y subtracts while it is not, as
    // the inverted term plus a carry into the lower half
    assign x_term = y_neg_r[iter] ? ~(y_r[iter] >>> iter) : (y_r[iter] >>> iter);
    assign y_term = y_neg_r[iter] ? (x_r[iter] >>> iter) : ~(x_r[iter] >>> iter);

    assign x_low = (LOW_W + 1)'(x_r[iter][LOW_W-1:0]) + (LOW_W + 1)'(x_term[LOW_W-1:0]) +
                   (LOW_W + 1)'(y_neg_r[iter]);
    assign y_low = (LOW_W + 1)'(y_r[iter][LOW_W-1:0]) + (LOW_W + 1)'(y_term[LOW_W-1:0]) +
                   (LOW_W + 1)'(!y_neg_r[iter]);

    assign x_high[0] = x_r[iter][CORDIC_W-1:LOW_W] + x_term[CORDIC_W-1:LOW_W];
    assign x_high[1] = x_r[iter][CORDIC_W-1:LOW_W] + x_term[CORDIC_W-1:LOW_W] + HIGH_W'(1);
    assign y_high[0] = y_r[iter][CORDIC_W-1:LOW_W] + y_term[CORDIC_W-1:LOW_W];
    assign y_high[1] = y_r[iter][CORDIC_W-1:LOW_W] + y_term[CORDIC_W-1:LOW_W] + HIGH_W'(1);

    assign x_next = {x_low[LOW_W] ? x_high[1] : x_high[0], x_low[LOW_W-1:0]};
    assign y_next = {y_low[LOW_W] ? y_high[1] : y_high[0], y_low[LOW_W-1:0]};

    always_ff @(posedge i_clk) begin
      x_r[iter+1]     <= x_next;
      y_r[iter+1]     <= y_next;
      y_neg_r[iter+1] <= y_next[CORDIC_W-1];
      exp_r[iter+1]   <= exp_r[iter];
    end
  end

  assign o_mag = x_r[CORDIC_ITER][MAG_W-1:0];
  assign o_exp = exp_r[CORDIC_ITER];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_sign_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[STAGES-1] |-> (y_neg_r[CORDIC_ITER] == y_r[CORDIC_ITER][CORDIC_W-1]))
  else $error("%m: sign copy differs from the sign of y");

  // The magnitude of a normalized pixel has its leading one at bit 21 to 23
  a_mag_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> !x_r[CORDIC_ITER][CORDIC_W-1] && (o_mag[MAG_W-1:MAG_MSB_MIN] != '0))
  else $error("%m: magnitude %h outside its normalized range", o_mag);

  a_exp_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (o_exp >= norm_exp_t'(1 - MANT_W)) && (o_exp <= norm_exp_t'(ACC_W - MANT_W)))
  else $error("%m: normalization exponent %0d out of range", o_exp);
`endif

endmodule
