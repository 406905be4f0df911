// =============================================================================
// rdg_fft_pkg.sv : FFT engine types, widths and pipeline offsets
// =============================================================================

package rdg_fft_pkg;

  import rdg_pkg::*;

  // ---------------------------------------------------------------------------
  // Datapath widths
  // ---------------------------------------------------------------------------
  localparam int SUM_W = DATA_W + 2;
  localparam int MAG_W = DATA_W - 1;
  localparam int BITS_W = $clog2(MAG_W + 1);
  localparam int LOG2_N_W = 4;
  localparam int LINES_W = GRID_W + 1;
  localparam int STRIP_W = GRID_W - LINE_W;
  localparam int SCHED_W = 10;

  // Two elements of one lane, index 0 first (pass 3 takes both)
  typedef cplx16_t [1:0] cplx16_pair_t;

  // ---------------------------------------------------------------------------
  // Twiddles
  // ---------------------------------------------------------------------------
  localparam int TW_INDEX_W = 8;
  localparam int TW_VALUE_W = 17;
  localparam int TW_W = 18;
  localparam int TW_FRAC = 16;
  localparam int TW_EXP_W = 10;
  localparam int TW_TABLE_LOG2 = 10;
  localparam int TW_LEAD = 4;
  localparam int TW_STAGES = 4;
  localparam int BFLY_STAGES = 2;
  localparam int PROD_W = DATA_W + TW_W;

  typedef struct packed {
    logic signed [TW_W-1:0] im;
    logic signed [TW_W-1:0] re;
  } twiddle_t;

  // Sum of the real and imaginary parts of a word, kept as the sums of their
  // upper 9 bits (signed) and lower 9 bits (unsigned), so no carry crosses
  // bit 9. The value is high * 2^9 + low.
  localparam int PRESUM_SPLIT = DATA_W / 2;

  typedef struct packed {
    logic signed [PRESUM_SPLIT:0]   high;
    logic signed [PRESUM_SPLIT+1:0] low;
  } presum_t;

  function automatic presum_t presum(logic signed [DATA_W-1:0] re, logic signed [DATA_W-1:0] im);
    presum_t value;
    value.high = (PRESUM_SPLIT + 1)'($signed(re[DATA_W-1:PRESUM_SPLIT])) +
        (PRESUM_SPLIT + 1)'($signed(im[DATA_W-1:PRESUM_SPLIT]));
    value.low = (PRESUM_SPLIT + 2)'(re[PRESUM_SPLIT-1:0]) + (PRESUM_SPLIT + 2)'(im[PRESUM_SPLIT-1:0]);
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------
  // Step counters are signed: a stage counts from minus its latency
  localparam int STEP_W = 21;
  localparam int STAGE_SAT_W = 3;
  localparam int SAT_COUNT_W = 8;
  localparam int ALIGN_SAT_W = 4;
  localparam int SHIFT_W = 6;
  localparam int SCALE_W = 2 * DATA_W;

  typedef logic signed [STEP_W-1:0] step_t;

  typedef struct packed {
    logic fill;
    logic rotate_neg;
    logic rotate_pos;
    logic shift;
    logic count;
  } stage_ctrl_t;

  typedef struct packed {
    logic neg;
    logic pos;
  } rotate_t;

  // ---------------------------------------------------------------------------
  // Stage geometry
  // ---------------------------------------------------------------------------
  // Delay of stage t in steps
  function automatic int stage_delay(int max_log2, int interleave, int t);
    return interleave << (max_log2 - 1 - t);
  endfunction

  // A delay line of more than DELAY_MACRO_BITS pairs its words in a one-port
  // macro RAM of twice the width, with one more register ahead of the RAM, so
  // it holds an even number of words. From 32 steps on the macros are smaller
  // than flip-flops, because the wrapper splits the 72-bit row.
  localparam int DELAY_MACRO_BITS = 1024;

  function automatic bit delay_paired(int delay);
    return delay * 2 * DATA_W > DELAY_MACRO_BITS;
  endfunction

  // A delay line of 64 steps or more is shared by the lanes, which step
  // together on one address, so their rows sit side by side in one RAM in the
  // engine. That RAM tiles the joined rows with fewer macros.
  localparam int DELAY_SHARE_STEPS = 64;

  typedef logic [2*2*DATA_W-1:0] delay_row_t;

  function automatic bit delay_shared(int delay);
    return delay_paired(delay) && (delay >= DELAY_SHARE_STEPS);
  endfunction

  function automatic int delay_words(int delay);
    return delay_paired(delay) ? delay - 4 : delay - 3;
  endfunction

  // A twiddle multiplier follows stage t when r = max_log2 - t is odd and >= 3
  function automatic bit has_twiddle(int max_log2, int t);
    int r;
    r = max_log2 - t;
    return (r % 2 == 1) && (r >= 3);
  endfunction

  // Steps from the lane input register of stage 0 to the input of stage t
  function automatic int stage_base(int max_log2, int interleave, int t);
    int total;
    total = 0;
    for (int u = 0; u < t; u++) begin
      total += stage_delay(max_log2, interleave, u) + BFLY_STAGES;
      if (has_twiddle(max_log2, u)) begin
        total += TW_STAGES;
      end
    end
    return total;
  endfunction

  // Twiddle multipliers in the pipeline, and the index of the one after stage t
  function automatic int num_twiddles(int max_log2);
    int count;
    count = 0;
    for (int t = 0; t < max_log2; t++) begin
      if (has_twiddle(max_log2, t)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int twiddle_index(int max_log2, int t);
    int count;
    count = 0;
    for (int u = 0; u < t; u++) begin
      if (has_twiddle(max_log2, u)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Number of significant magnitude bits of a one's-complement magnitude
  function automatic logic [BITS_W-1:0] bit_length(logic [MAG_W-1:0] value);
    logic [BITS_W-1:0] length;
    length = '0;
    for (int b = 0; b < MAG_W; b++) begin
      if (value[b]) begin
        length = BITS_W'(b + 1);
      end
    end
    return length;
  endfunction

  // One's-complement magnitude of an 18-bit component
  function automatic logic [MAG_W-1:0] magnitude(logic signed [DATA_W-1:0] value);
    return value[DATA_W-1] ? ~value[MAG_W-1:0] : value[MAG_W-1:0];
  endfunction

  // Reverse the low log2_n bits of a position
  function automatic logic [POS_W-1:0] reverse_bits(logic [POS_W-1:0] value,
                                                    logic [LOG2_N_W-1:0] log2_n);
    logic [POS_W-1:0] reversed;
    for (int b = 0; b < POS_W; b++) begin
      reversed[b] = value[POS_W-1-b];
    end
    return reversed >> (POS_W - int'(log2_n));
  endfunction

  // Scaling by a signed shift amount (left when positive) takes two steps. The
  // shift keeps one guard bit below the result and ORs the bits under it into
  // a sticky bit. The rounding then goes half to even and saturates to 16
  // bits, with the saturation flag on top.
  typedef logic signed [SCALE_W-1:0] scaled_t;

  typedef struct packed {
    scaled_t value;
    logic    sticky;
  } shifted_t;

  function automatic shifted_t scale_shift(logic signed [DATA_W-1:0] value,
                                           logic signed [SHIFT_W-1:0] amount);
    shifted_t result;
    scaled_t  doubled;
    scaled_t  below;
    doubled = scaled_t'(value) <<< 1;
    if (amount >= 0) begin
      result.value  = doubled <<< amount;
      result.sticky = 1'b0;
    end else begin
      below         = ~('1 << (-amount));
      result.value  = doubled >>> (-amount);
      result.sticky = |(doubled & below);
    end
    return result;
  endfunction

  // The range check looks at the value before the rounding increment, so the
  // wide compare does not wait for the carry chain
  function automatic logic [SAMPLE_W:0] scale_round(shifted_t shifted);
    scaled_t                    truncated;
    logic                       round_up;
    logic signed [SAMPLE_W-1:0] result;
    logic                       saturated;
    truncated = shifted.value >>> 1;
    round_up  = shifted.value[0] && (shifted.sticky || shifted.value[1]);
    saturated = 1'b1;
    if ((truncated > scaled_t'(2 ** (SAMPLE_W - 1) - 1)) ||
        ((truncated == scaled_t'(2 ** (SAMPLE_W - 1) - 1)) && round_up)) begin
      result = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    end else if (truncated < -scaled_t'(2 ** (SAMPLE_W - 1))) begin
      result = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
    end else begin
      result    = SAMPLE_W'(truncated) + SAMPLE_W'(round_up);
      saturated = 1'b0;
    end
    return {saturated, result};
  endfunction

endpackage
