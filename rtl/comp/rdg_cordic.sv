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
  // Input register
  // ---------------------------------------------------------------------------
  cplx32_t data_r;

  always_ff @(posedge i_clk) begin
    data_r <= i_data;
  end

  // ---------------------------------------------------------------------------
  // Absolute values and octant
  // ---------------------------------------------------------------------------
  // The magnitude of -2^31 is 2^31, which still fits 32 unsigned bits.
  // Whether |re| >= |im| is decided from the signed parts beside the absolute
  // values, so the swap needs no comparator of its own.
  typedef logic signed [ACC_W:0] wide_t;

  mag32_t abs_re_r;
  mag32_t abs_im_r;
  logic re_ge;
  logic re_ge_r;
  wide_t total;
  logic [1:0] signs;

  assign signs = {data_r.re[ACC_W-1], data_r.im[ACC_W-1]};
  assign total = wide_t'($signed(data_r.re)) + wide_t'($signed(data_r.im));

  always_comb begin
    unique case (signs)
      2'b00:   re_ge = ($signed(data_r.re) >= $signed(data_r.im));
      2'b01:   re_ge = (total >= 0);
      2'b10:   re_ge = (total <= 0);
      default: re_ge = ($signed(data_r.re) <= $signed(data_r.im));
    endcase
  end

  always_ff @(posedge i_clk) begin
    abs_re_r <= data_r.re[ACC_W-1] ? mag32_t'(-data_r.re) : mag32_t'(data_r.re);
    abs_im_r <= data_r.im[ACC_W-1] ? mag32_t'(-data_r.im) : mag32_t'(data_r.im);
    re_ge_r  <= re_ge;
  end

  // ---------------------------------------------------------------------------
  // First octant and leading zeros
  // ---------------------------------------------------------------------------
  // A zero pixel is taken as a magnitude of 1, the smallest the log can show
  mag32_t            larger;
  mag32_t            smaller;
  logic   [LZ_W-1:0] lz;
  mag32_t            big_r;
  mag32_t            small_r;
  logic   [LZ_W-1:0] lz_r;

  always_comb begin
    if (re_ge_r) begin
      larger  = (abs_re_r == '0) ? mag32_t'(1) : abs_re_r;
      smaller = abs_im_r;
    end else begin
      larger  = abs_im_r;
      smaller = abs_re_r;
    end
  end

  always_comb begin
    lz = '0;
    for (int bit_pos = 0; bit_pos < ACC_W; bit_pos++) begin
      if (larger[bit_pos]) begin
        lz = LZ_W'(ACC_W - 1 - bit_pos);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    big_r   <= larger;
    small_r <= smaller;
    lz_r    <= lz;
  end

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------
  // Both parts shift by the same amount, so the larger one keeps MANT_W
  // significant bits and the exponent records the shift
  // Bits below the mantissa are dropped, which is the rounding the
  // arithmetic specifies
  /* verilator lint_off UNUSEDSIGNAL */
  mag32_t    big_shift;
  mag32_t    small_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  cordic_t   x_r         [CORDIC_ITER+1];
  cordic_t   y_r         [CORDIC_ITER+1];
  norm_exp_t exp_r       [CORDIC_ITER+1];

  assign big_shift   = big_r << lz_r;
  assign small_shift = small_r << lz_r;

  always_ff @(posedge i_clk) begin
    x_r[0]   <= cordic_t'({big_shift[ACC_W-1-:MANT_W], {GUARD_W{1'b0}}});
    y_r[0]   <= cordic_t'({small_shift[ACC_W-1-:MANT_W], {GUARD_W{1'b0}}});
    exp_r[0] <= norm_exp_t'(ACC_W - MANT_W) - norm_exp_t'(lz_r);
  end

  // ---------------------------------------------------------------------------
  // Vectoring iterations
  // ---------------------------------------------------------------------------
  for (genvar iter = 0; iter < CORDIC_ITER; iter++) begin : g_iter
    always_ff @(posedge i_clk) begin
      if (!y_r[iter][CORDIC_W-1]) begin
        x_r[iter+1] <= x_r[iter] + (y_r[iter] >>> iter);
        y_r[iter+1] <= y_r[iter] - (x_r[iter] >>> iter);
      end else begin
        x_r[iter+1] <= x_r[iter] - (y_r[iter] >>> iter);
        y_r[iter+1] <= y_r[iter] + (x_r[iter] >>> iter);
      end
      exp_r[iter+1] <= exp_r[iter];
    end
  end

  assign o_mag = x_r[CORDIC_ITER][MAG_W-1:0];
  assign o_exp = exp_r[CORDIC_ITER];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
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
