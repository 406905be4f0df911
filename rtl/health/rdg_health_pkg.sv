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
  localparam int IMP_REACH = 3;
  localparam int IMP_STEP = 2 * AFE_PHASES;
  localparam int IMP_CENTER = IMP_REACH * IMP_STEP;
  localparam int IMP_STAGES = 4;
  localparam int IMP_OUT = IMP_CENTER + IMP_STAGES;
  localparam int IMP_VALUE_W = ADC_W + 1;
  localparam int IMP_PRED_W = ADC_W + 7;
  localparam int IMP_DIFF_W = IMP_PRED_W + 1;

  // The output of the sample two before the center in its branch is read
  // from the DDC delay line and registered once, so it left the detector
  // IMP_STEP - IMP_STAGES cycles before the center is tested.
  localparam int IMP_OLDER_TAP = IMP_STEP - IMP_STAGES - 3;
  localparam int IMP_HISTORY = 2 * IMP_STEP;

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
