// =============================================================================
// rdg_ddc_lane.sv : polyphase FIR and accumulator of one AFE lane
// =============================================================================

module rdg_ddc_lane
  import rdg_pkg::*;
  import rdg_afe_pkg::*;
  import rdg_ddc_pkg::*;
(
    input logic i_clk,

    // Sample and history
    input logic                   i_sample_en,
    input logic [      ADC_W-1:0] i_sample,
    input logic                   i_hist_rd_en,
    input logic [HIST_ADDR_W-1:0] i_hist_rd_addr,
    input logic                   i_hist_wr_en,
    input logic [HIST_ADDR_W-1:0] i_hist_wr_addr,

    // Branch coefficients, one cycle after the sample
    input logic [BRANCH_TAPS-1:0][COEF_W-1:0] i_coef,
    input logic [BRANCH_TAPS-1:0]             i_tap_en,

    // Accumulator control one cycle ahead, output control
    input  logic                 i_acc_en,
    input  logic    [STEP_W-1:0] i_acc_step,
    input  logic                 i_out_en,
    output cplx16_t              o_data,
    output logic                 o_sat_re,
    output logic                 o_sat_im
);

  // ---------------------------------------------------------------------------
  // Sample history
  // ---------------------------------------------------------------------------
  logic        [ ADC_W-1:0] sample_r;
  logic        [HIST_W-1:0] hist_rdata;
  logic        [HIST_W-1:0] hist_wdata;
  logic signed [ ADC_W-1:0] tap        [BRANCH_TAPS];

  always_ff @(posedge i_clk) begin
    if (i_sample_en) begin
      sample_r <= i_sample;
    end
  end

  // Word segment i holds e[n - 4 (i + 1)] on read and e[n - 4 i] on write
  rdg_ram_2p #(
      .WIDTH(HIST_W),
      .DEPTH(HIST_DEPTH)
  ) u_hist (
      .i_clk    (i_clk),
      .i_wr_en  (i_hist_wr_en),
      .i_wr_addr(i_hist_wr_addr),
      .i_wdata  (hist_wdata),
      .i_rd_en  (i_hist_rd_en),
      .i_rd_addr(i_hist_rd_addr),
      .o_rdata  (hist_rdata)
  );

  assign hist_wdata = {hist_rdata[0+:HIST_W-ADC_W], sample_r};

  // Taps older than the acquisition are forced to zero, which also keeps
  // unwritten history words out of the products after reset
  always_comb begin
    tap[0] = $signed(sample_r);
    for (int i = 1; i < BRANCH_TAPS; i++) begin
      tap[i] = i_tap_en[i] ? $signed(hist_rdata[(i-1)*ADC_W+:ADC_W]) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Multipliers, two stages
  // ---------------------------------------------------------------------------
  // Each coefficient is split into four digits of 4 bits, the top one signed,
  // which keeps the partial products of the first stage short enough for the
  // slow corner
  logic signed [PART_W-1:0] part_r  [BRANCH_TAPS] [DIGITS];
  logic signed [PROD_W-1:0] prod_r  [BRANCH_TAPS];
  logic signed [PROD_W-1:0] prod_sum[BRANCH_TAPS];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < BRANCH_TAPS; i++) begin
      for (int d = 0; d < DIGITS - 1; d++) begin
        part_r[i][d] <= PART_W'(tap[i] * $signed({1'b0, i_coef[i][d*DIGIT_W+:DIGIT_W]}));
      end
      part_r[i][DIGITS-1] <= PART_W'(tap[i] * $signed(i_coef[i][COEF_W-1-:DIGIT_W]));
    end
  end

  always_comb begin
    for (int i = 0; i < BRANCH_TAPS; i++) begin
      prod_sum[i] = '0;
      for (int d = 0; d < DIGITS; d++) begin
        prod_sum[i] += PROD_W'(part_r[i][d]) <<< (d * DIGIT_W);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    prod_r <= prod_sum;
  end

  // ---------------------------------------------------------------------------
  // Branch sum, two stages
  // ---------------------------------------------------------------------------
  localparam int PAIRS = BRANCH_TAPS / 2;

  logic signed [PAIR_W-1:0] pair_r[PAIRS];
  logic signed [BRANCH_W-1:0] branch_r;
  logic signed [BRANCH_W-1:0] branch_sum;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PAIRS; i++) begin
      pair_r[i] <= PAIR_W'(prod_r[2*i]) + PAIR_W'(prod_r[2*i+1]);
    end
  end

  always_comb begin
    branch_sum = '0;
    for (int i = 0; i < PAIRS; i++) begin
      branch_sum += BRANCH_W'(pair_r[i]);
    end
  end

  // Steps 1 and 2 subtract, so the branch is stored inverted and the missing
  // one enters as the carry of the accumulator adder
  logic invert;

  assign invert = (i_acc_step == STEP_LOAD_IM) || (i_acc_step == STEP_SUB_RE);

  always_ff @(posedge i_clk) begin
    branch_r <= invert ? ~branch_sum : branch_sum;
  end

  // ---------------------------------------------------------------------------
  // Accumulator ring
  // ---------------------------------------------------------------------------
  // One entry per channel. Slots of an acquisition are contiguous, so the
  // entry that leaves the ring is the same channel four slots earlier.
  acc_t                        acc_ring_r [AFE_PHASES];
  acc_t                        acc_in;
  acc_t                        acc_new;
  logic signed [DDC_ACC_W-1:0] operand;
  logic signed [DDC_ACC_W-1:0] sum_re;
  logic signed [DDC_ACC_W-1:0] sum_im;
  logic                        acc_en_r;
  logic                        carry_r;
  logic                        touch_re_r;
  logic                        keep_re_r;
  logic                        keep_im_r;

  always_ff @(posedge i_clk) begin
    acc_en_r   <= i_acc_en;
    carry_r    <= invert;
    touch_re_r <= (i_acc_step == STEP_LOAD_RE) || (i_acc_step == STEP_SUB_RE);
    keep_re_r  <= (i_acc_step == STEP_SUB_RE);
    keep_im_r  <= (i_acc_step == STEP_ADD_IM);
  end

  assign acc_in  = acc_ring_r[AFE_PHASES-1];
  assign operand = DDC_ACC_W'(branch_r);
  assign sum_re  = (keep_re_r ? acc_in.re : '0) + operand + DDC_ACC_W'(carry_r);
  assign sum_im  = (keep_im_r ? acc_in.im : '0) + operand + DDC_ACC_W'(carry_r);

  always_comb begin
    acc_new = acc_in;
    if (touch_re_r) begin
      acc_new.re = sum_re;
      if (!keep_re_r) begin
        acc_new.im = '0;
      end
    end else begin
      acc_new.im = sum_im;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_en_r) begin
      acc_ring_r[0] <= acc_new;
      for (int i = 1; i < AFE_PHASES; i++) begin
        acc_ring_r[i] <= acc_ring_r[i-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Round and saturate
  // ---------------------------------------------------------------------------
  localparam logic signed [DDC_ACC_W-1:0] ROUND_HALF = DDC_ACC_W'(2 ** (OUT_SHIFT - 1));

  logic signed [SCALED_W-1:0] scaled_re;
  logic signed [SCALED_W-1:0] scaled_im;
  logic signed [SAMPLE_W-1:0] sat_re;
  logic signed [SAMPLE_W-1:0] sat_im;
  logic                       clip_re;
  logic                       clip_im;
  cplx16_t                    data_r;
  logic                       sat_re_r;
  logic                       sat_im_r;

  // The sum cannot overflow because the accumulator magnitude stays below 2^33
  assign scaled_re = SCALED_W'((acc_ring_r[0].re + ROUND_HALF) >>> OUT_SHIFT);
  assign scaled_im = SCALED_W'((acc_ring_r[0].im + ROUND_HALF) >>> OUT_SHIFT);

  always_comb begin
    clip_re = 1'b1;
    if (scaled_re > SCALED_W'(OUT_MAX)) begin
      sat_re = OUT_MAX;
    end else if (scaled_re < SCALED_W'(OUT_MIN)) begin
      sat_re = OUT_MIN;
    end else begin
      sat_re  = scaled_re[SAMPLE_W-1:0];
      clip_re = 1'b0;
    end

    clip_im = 1'b1;
    if (scaled_im > SCALED_W'(OUT_MAX)) begin
      sat_im = OUT_MAX;
    end else if (scaled_im < SCALED_W'(OUT_MIN)) begin
      sat_im = OUT_MIN;
    end else begin
      sat_im  = scaled_im[SAMPLE_W-1:0];
      clip_im = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_out_en) begin
      data_r.re <= sat_re;
      data_r.im <= sat_im;
      sat_re_r  <= clip_re;
      sat_im_r  <= clip_im;
    end
  end

  assign o_data   = data_r;
  assign o_sat_re = sat_re_r;
  assign o_sat_im = sat_im_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_tap_zero_known :
  assert property (@(posedge i_clk) i_sample_en |=> !$isunknown(sample_r))
  else $error("%m: sample unknown");

  a_acc_range :
  assert property (@(posedge i_clk) acc_en_r |->
                   (acc_new.re[DDC_ACC_W-1] == acc_new.re[DDC_ACC_W-2]) &&
                   (acc_new.im[DDC_ACC_W-1] == acc_new.im[DDC_ACC_W-2]))
  else $error("%m: accumulator left the range of +-2^32");

  a_out_known :
  assert property (@(posedge i_clk) i_out_en |-> !$isunknown(acc_ring_r[0]))
  else $error("%m: output accumulator unknown");

endmodule
