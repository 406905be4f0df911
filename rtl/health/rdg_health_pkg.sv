// =============================================================================
// rdg_health_pkg.sv : channel health widths and constants
// =============================================================================

// Each module picks the constants it needs
// verilator lint_off UNUSEDPARAM
package rdg_health_pkg;

  import rdg_pkg::*;

  // ---------------------------------------------------------------------------
  // Impulse detector
  // ---------------------------------------------------------------------------
  localparam int IMP_THRESH_W = 16;
  localparam int IMP_NEIGHBOUR = 2;
  localparam int IMP_SPAN = IMP_NEIGHBOUR * AFE_PHASES;
  localparam int IMP_WINDOW = 2 * IMP_SPAN + 1;
  localparam int IMP_RUN_W = $clog2(IMP_WINDOW + 1);
  localparam int IMP_DEV_W = ADC_W + 3;
  localparam int IMP_OUT = IMP_SPAN + 1;

  // The earlier neighbour of the center left the detector seven cycles ago.
  // The DDC keeps it in its delay line, behind its input register, at this
  // position.
  localparam int IMP_OLDER_TAP = IMP_WINDOW - IMP_OUT - 3;

  // ---------------------------------------------------------------------------
  // Energy and marks
  // ---------------------------------------------------------------------------
  localparam int POWER_W = 2 * SAMPLE_W;
  localparam int ENERGY_ACC_W = POWER_W + LOG2_N_MAX;
  localparam int ENERGY_SHIFT = 10;
  localparam int ENERGY_W = 32;
  localparam int RATIO_W = 16;
  localparam int RATIO_FRAC = 8;
  localparam int RATIO_PROD_W = ENERGY_W + RATIO_W;
  localparam int OVR_LIMIT_W = 16;
  localparam int CH_COUNT_W = $clog2(NUM_CH + 1);
  localparam int UNUSABLE_ABOVE = NUM_CH / 2;

  // ---------------------------------------------------------------------------
  // Channel repair
  // ---------------------------------------------------------------------------
  localparam int WEIGHT_W = 16;
  localparam int RECIP_TABLE_W = 17;

endpackage
// verilator lint_on UNUSEDPARAM
