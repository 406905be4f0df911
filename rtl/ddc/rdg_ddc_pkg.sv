// =============================================================================
// rdg_ddc_pkg.sv : DDC widths, scaling and side-band format
// =============================================================================

// Each module picks the constants it needs
// verilator lint_off UNUSEDPARAM
package rdg_ddc_pkg;

  import rdg_pkg::*;
  import rdg_afe_pkg::*;

  // ---------------------------------------------------------------------------
  // Polyphase branch and sample history
  // ---------------------------------------------------------------------------
  localparam int BRANCH_TAPS = FIR_TAPS / DECIM;
  localparam int DELAY_STEP = AFE_PHASES * DECIM;
  localparam int DELAY_LEN = DELAY_STEP * (BRANCH_TAPS - 1);

  // ---------------------------------------------------------------------------
  // Multiplier split and sum widths
  // ---------------------------------------------------------------------------
  localparam int DIGIT_W = 4;
  localparam int DIGITS = COEF_W / DIGIT_W;
  localparam int BOOTH_DIGITS = COEF_W / 2;
  localparam int BOOTH_PER_DIGIT = DIGIT_W / 2;
  localparam int PROD_W = ADC_W + COEF_W;
  localparam int HSUM_W = ADC_W + DIGIT_W + $clog2(BRANCH_TAPS / 2);
  localparam int PAIR_SUM_W = HSUM_W + 1 + DIGIT_W;
  localparam int HALF_TAPS = BRANCH_TAPS / 2;
  localparam int CARRY_W = $clog2(5 * HALF_TAPS + 1);
  localparam int BRANCH_W = PROD_W + $clog2(BRANCH_TAPS);
  localparam int DDC_ACC_W = BRANCH_W + 1;
  localparam int ACC_LOW_W = DDC_ACC_W / 2;
  localparam int ACC_HIGH_W = DDC_ACC_W - ACC_LOW_W;

  // ---------------------------------------------------------------------------
  // Radix-4 Booth digits of a coefficient
  // ---------------------------------------------------------------------------
  // Digit k is -2 c[2k+1] + c[2k] + c[2k-1] with c[-1] = 0, so the eight
  // digits of a signed coefficient sum to it exactly with weights 4^k.
  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } booth_t;

  typedef booth_t [BOOTH_DIGITS-1:0] booth_coef_t;

  // Inversion carries of one digit sum, which depend on the coefficients only
  typedef logic [1:0][DIGITS-1:0][CARRY_W-1:0] digit_carry_t;

  function automatic booth_coef_t booth_recode(input logic [COEF_W-1:0] coef);
    booth_coef_t digits;
    logic [COEF_W:0] bits;
    bits = {coef, 1'b0};
    for (int k = 0; k < BOOTH_DIGITS; k++) begin
      digits[k].neg = bits[2*k+2] && !(bits[2*k+1] && bits[2*k]);
      digits[k].one = bits[2*k+1] ^ bits[2*k];
      digits[k].two = (bits[2*k+2] && !bits[2*k+1] && !bits[2*k]) ||
                      (!bits[2*k+2] && bits[2*k+1] && bits[2*k]);
    end
    return digits;
  endfunction

  // ---------------------------------------------------------------------------
  // Output scaling
  // ---------------------------------------------------------------------------
  localparam int OUT_SHIFT = 13;
  localparam int SCALED_W = DDC_ACC_W - OUT_SHIFT;
  localparam int DDC_SAT_COUNT_W = $clog2(2 * AFE_LANES + 1);

  localparam logic signed [SAMPLE_W-1:0] OUT_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] OUT_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Accumulator steps (input index mod 4)
  // ---------------------------------------------------------------------------
  localparam logic [STEP_W-1:0] STEP_LOAD_RE = 2'd0;
  localparam logic [STEP_W-1:0] STEP_LOAD_IM = 2'd1;
  localparam logic [STEP_W-1:0] STEP_SUB_RE = 2'd2;
  localparam logic [STEP_W-1:0] STEP_ADD_IM = 2'd3;

  typedef struct packed {
    logic signed [DDC_ACC_W-1:0] im;
    logic signed [DDC_ACC_W-1:0] re;
  } acc_t;

  // One half of an accumulator entry. The halves are equally wide, so the
  // same type serves the lower and the upper ring.
  typedef struct packed {
    logic [ACC_HIGH_W-1:0] im;
    logic [ACC_HIGH_W-1:0] re;
  } acc_half_t;

  // ---------------------------------------------------------------------------
  // Side band that travels beside the samples
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 valid;
    logic [PHASE_W-1:0]   phase;
    logic [STEP_W-1:0]    step;
    logic [GROUP_W-1:0]   group;
    logic [AFE_LANES-1:0] ovr;
    logic                 first;
    logic [LEN_W-1:0]     len;
    logic                 last;
    logic                 aborted;
    acq_flags_t           flags;
  } side_t;

  // Side band of one ingest slot, with the overrange bits of empty cycles cleared
  function automatic side_t slot_side(
      input logic valid, input logic [PHASE_W-1:0] phase, input logic [STEP_W-1:0] step,
      input logic [GROUP_W-1:0] group, input logic [AFE_LANES-1:0] ovr, input logic first,
      input logic [LEN_W-1:0] len, input logic last, input logic aborted, input acq_flags_t flags);
    side_t side;
    side.valid   = valid;
    side.phase   = phase;
    side.step    = step;
    side.group   = group;
    side.ovr     = valid ? ovr : '0;
    side.first   = first;
    side.len     = len;
    side.last    = last;
    side.aborted = aborted;
    side.flags   = flags;
    return side;
  endfunction

endpackage
// verilator lint_on UNUSEDPARAM
