// =============================================================================
// rdg_fft_bfly.sv : single-path delay-feedback radix-2 butterfly stage
// =============================================================================

module rdg_fft_bfly
  import rdg_pkg::*;
  import rdg_fft_pkg::*;
#(
    parameter  int DELAY  = 4,
    parameter  bit SHARED = 1'b0,
    localparam int DEPTH  = DELAY,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_step,
    input  stage_ctrl_t                   i_ctrl_nxt,
    input  logic                          i_ctrl_load,
    input  rotate_t                       i_rotate_next,
    input  logic        [     ADDR_W-1:0] i_addr,
    input  cplx18_t                       i_data,
    output cplx18_t                       o_data,
    output presum_t                       o_data_sum,
    output logic        [STAGE_SAT_W-1:0] o_sat_count,
    // Row of a delay line shared by the lanes
    output delay_row_t                    o_row_wdata,
    // Read only when the delay line is shared
    /* verilator lint_off UNUSEDSIGNAL */
    input  delay_row_t                    i_row_rdata
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    sum_t im;
    sum_t re;
  } csum_t;

  stage_ctrl_t                   ctrl_r;
  cplx18_t                       delayed_r;
  logic                          negate_re;
  logic                          negate_im;
  sum_t                          upper_term_re;
  sum_t                          upper_term_im;
  sum_t                          lower_term_re;
  sum_t                          lower_term_im;
  logic        [            1:0] c_low_re;
  logic        [            1:0] c_low_im;
  logic                          round_en;
  logic        [            1:0] upper_low_re;
  logic        [            1:0] upper_low_im;
  logic        [            1:0] lower_low_re;
  logic        [            1:0] lower_low_im;
  csum_t                         upper;
  csum_t                         lower;
  csum_t                         upper_r;
  csum_t                         lower_r;
  logic                          shift_r;
  logic                          count_r;
  logic        [            3:0] sat_flags;
  cplx18_t                       upper_out;
  cplx18_t                       lower_out;
  cplx18_t                       data_r;
  cplx18_t                       data_nxt;
  presum_t                       data_sum_r;
  logic        [STAGE_SAT_W-1:0] sat_count_r;

  // ---------------------------------------------------------------------------
  // Rotation of the word handed to the next stage
  // ---------------------------------------------------------------------------
  // By -j the parts swap and the new imaginary part is inverted, by +j the new
  // real part. The next stage adds the missing one.
  function automatic cplx18_t rotate_word(cplx18_t word, rotate_t rotate);
    cplx18_t result;
    result = word;
    if (rotate.neg) begin
      result.re = word.im;
      result.im = ~word.re;
    end else if (rotate.pos) begin
      result.re = ~word.im;
      result.im = word.re;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Round and saturate one component
  // ---------------------------------------------------------------------------
  // The rounding carry is already added into the sum
  function automatic logic [DATA_W:0] round_saturate(sum_t value, logic shift);
    sum_t                     rounded;
    logic signed [DATA_W-1:0] result;
    logic                     saturated;
    rounded   = shift ? (value >>> 1) : value;
    saturated = 1'b0;
    if (rounded > sum_t'(2 ** (DATA_W - 1) - 1)) begin
      result    = {1'b0, {(DATA_W - 1) {1'b1}}};
      saturated = 1'b1;
    end else if (rounded < -sum_t'(2 ** (DATA_W - 1))) begin
      result    = {1'b1, {(DATA_W - 1) {1'b0}}};
      saturated = 1'b1;
    end else begin
      result = DATA_W'(rounded);
    end
    return {saturated, result};
  endfunction

  // ---------------------------------------------------------------------------
  // Stage control
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r <= '0;
    end else if (i_ctrl_load) begin
      ctrl_r <= i_ctrl_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  if (delay_paired(DELAY)) begin : g_paired
    // A word takes DELAY steps from the butterfly back to it: one in the lower
    // output register, one in write_r, DELAY - 4 in the RAM, one on the RAM
    // output and one in delayed_r. The RAM is one-port with two words per
    // row. Even steps (address bit 0 clear) read a row, odd steps write the
    // row of the two words that entered before. The RAM output keeps the row
    // until the next read, two steps later, so both words are taken from it.
    // A shared RAM is in the engine, with the same enable and address.
    cplx18_t    write_r;
    cplx18_t    pair_r;
    delay_row_t row_rdata;
    logic       odd_step;

    assign odd_step    = i_addr[0];
    assign o_row_wdata = {write_r, pair_r};

    always_ff @(posedge i_clk) begin
      if (i_step) begin
        write_r <= lower_out;
        pair_r  <= write_r;
      end
    end

    if (SHARED) begin : g_shared
      assign row_rdata = i_row_rdata;
    end else begin : g_own
      rdg_ram_1p #(
          .WIDTH        ($bits(delay_row_t)),
          .DEPTH        (DEPTH / 2),
          .MAX_FLOP_BITS(0),
          .SPLIT        (1'b1)
      ) u_delay (
          .i_clk  (i_clk),
          .i_en   (i_step),
          .i_we   (odd_step),
          .i_addr (i_addr[ADDR_W-1:1]),
          .i_wdata(o_row_wdata),
          .o_rdata(row_rdata)
      );
    end

    always_ff @(posedge i_clk) begin
      if (i_step) begin
        delayed_r <= odd_step ? row_rdata[0+:2*DATA_W] : row_rdata[2*DATA_W+:2*DATA_W];
      end
    end

  end else begin : g_direct
    // A word takes DELAY steps from the butterfly back to it: one in the lower
    // output register, DELAY - 3 in the RAM, which reads the old word of the
    // address it writes, one in the RAM output with its hold register, and
    // one in delayed_r. Addresses wrap after DELAY - 3 words, so the top
    // words of the RAM are never used. The hold register keeps the read word
    // across a stall.
    cplx18_t delay_rdata;
    cplx18_t delay_hold_r;
    logic    read_pending_r;

    assign o_row_wdata = '0;

    rdg_ram_2p #(
        .WIDTH(2 * DATA_W),
        .DEPTH(DEPTH)
    ) u_delay (
        .i_clk    (i_clk),
        .i_wr_en  (i_step),
        .i_wr_addr(i_addr),
        .i_wdata  (lower_out),
        .i_rd_en  (i_step),
        .i_rd_addr(i_addr),
        .o_rdata  (delay_rdata)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_pending_r <= 1'b0;
      end else begin
        read_pending_r <= i_step;
      end
    end

    always_ff @(posedge i_clk) begin
      if (read_pending_r) begin
        delay_hold_r <= delay_rdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_step) begin
        delayed_r <= read_pending_r ? delay_rdata : delay_hold_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Butterfly sums
  // ---------------------------------------------------------------------------
  // Trivial rotation of the lower input by -j or +j. The stage before swaps
  // the parts and inverts one of them as it hands the word over, and the
  // carry that completes the negation enters the sums here, so the rotation
  // control only reaches the carry inputs.
  assign negate_re     = ctrl_r.rotate_pos;
  assign negate_im     = ctrl_r.rotate_neg;
  assign upper_term_re = sum_t'(i_data.re);
  assign upper_term_im = sum_t'(i_data.im);
  assign lower_term_re = ~upper_term_re;
  assign lower_term_im = ~upper_term_im;

  // Round half to even by a carry into the sum that the next register halves.
  // The carry is left out only for a tie with an even half (low bits 01). Those
  // two bits come from a small adder of their own, so the carry does not wait
  // for the wide one.
  function automatic sum_t round_carry(logic [1:0] low_bits, logic enable);
    return sum_t'(enable && (low_bits != 2'b01));
  endfunction

  assign round_en     = ctrl_r.shift && !ctrl_r.fill;
  assign c_low_re     = upper_term_re[1:0] + 2'(negate_re);
  assign c_low_im     = upper_term_im[1:0] + 2'(negate_im);
  assign upper_low_re = delayed_r.re[1:0] + c_low_re;
  assign upper_low_im = delayed_r.im[1:0] + c_low_im;
  assign lower_low_re = delayed_r.re[1:0] - c_low_re;
  assign lower_low_im = delayed_r.im[1:0] - c_low_im;

  // In the fill phase the delayed word leaves and the input enters the delay
  // line, both unchanged

  always_comb begin
    if (ctrl_r.fill) begin
      upper.re = sum_t'(delayed_r.re);
      upper.im = sum_t'(delayed_r.im);
      lower.re = sum_t'(i_data.re);
      lower.im = sum_t'(i_data.im);
    end else begin
      upper.re = sum_t'(delayed_r.re) + upper_term_re + sum_t'(negate_re) +
          round_carry(upper_low_re, round_en);
      upper.im = sum_t'(delayed_r.im) + upper_term_im + sum_t'(negate_im) +
          round_carry(upper_low_im, round_en);
      lower.re = sum_t'(delayed_r.re) + lower_term_re + sum_t'(!negate_re) +
          round_carry(lower_low_re, round_en);
      lower.im = sum_t'(delayed_r.im) + lower_term_im + sum_t'(!negate_im) +
          round_carry(lower_low_im, round_en);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      upper_r <= upper;
      lower_r <= lower;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_r <= 1'b0;
      count_r <= 1'b0;
    end else if (i_step) begin
      shift_r <= round_en;
      count_r <= ctrl_r.count && !ctrl_r.fill;
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding, saturation and outputs
  // ---------------------------------------------------------------------------
  assign {sat_flags[0], upper_out.re} = round_saturate(upper_r.re, shift_r);
  assign {sat_flags[1], upper_out.im} = round_saturate(upper_r.im, shift_r);
  assign {sat_flags[2], lower_out.re} = round_saturate(lower_r.re, shift_r);
  assign {sat_flags[3], lower_out.im} = round_saturate(lower_r.im, shift_r);

  // The sum of the parts feeds the pre-adder of a twiddle multiplier, which
  // would otherwise sit ahead of its partial products in one cycle. Stages
  // without a multiplier leave it unread.
  assign data_nxt = rotate_word(upper_out, i_rotate_next);

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      data_r     <= data_nxt;
      data_sum_r <= presum(data_nxt.re, data_nxt.im);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_count_r <= '0;
    end else if (i_step && count_r) begin
      sat_count_r <= STAGE_SAT_W'(sat_flags[0]) + STAGE_SAT_W'(sat_flags[1]) +
          STAGE_SAT_W'(sat_flags[2]) + STAGE_SAT_W'(sat_flags[3]);
    end else begin
      sat_count_r <= '0;
    end
  end

  assign o_data      = data_r;
  assign o_data_sum  = data_sum_r;
  assign o_sat_count = sat_count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The reset can come from a register, which rises at the edge where it
  // first resets this unit, so every check also waits for the sampled reset
  if (DELAY < 4) begin : g_bad_delay
    $error("rdg_fft_bfly: DELAY must be at least 4");
  end

  if (SHARED && !delay_paired(DELAY)) begin : g_bad_shared
    $error("rdg_fft_bfly: only a paired delay line can be shared");
  end

  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_step |-> (int'(i_addr) < delay_words(DELAY)))
  else $error("%m: delay address %0d past %0d", i_addr, delay_words(DELAY) - 1);

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_step |-> !$isunknown(ctrl_r))
  else $error("%m: stage control unknown");

  a_one_rotation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_step |-> !(ctrl_r.rotate_neg && ctrl_r.rotate_pos))
  else $error("%m: rotation by -j and +j at once");

endmodule
