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
  // The edge median reads one later input beyond the predictions
  localparam int IMP_AHEAD = IMP_REACH + 1;
  localparam int IMP_CENTER = IMP_AHEAD * IMP_STEP;
  localparam int IMP_STAGES = 5;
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

  // Phase-step estimate
  localparam int REP_PHASE_W = 12;
  localparam int REP_ANGLE_W = 16;
  localparam int REP_STEPS = 14;
  localparam int REP_STEPS_PER_STAGE = 1;
  localparam int REP_STAGES = REP_STEPS / REP_STEPS_PER_STAGE;
  localparam int REP_GUARD = 4;
  localparam int REP_COORD_W = 22;
  localparam int REP_GAIN_W = 16;
  localparam int REP_PROD_W = REP_COORD_W + REP_GAIN_W;
  localparam int REP_GAIN_PARTS = 4;
  localparam int REP_GAIN_SPLIT = REP_GAIN_W / REP_GAIN_PARTS;
  localparam int REP_PAIR_W = REP_COORD_W + 1;
  localparam int REP_PART_W = REP_PAIR_W + REP_GAIN_SPLIT + 1;

  // round(2^16 / 1.6467602), the inverse gain of the 14 steps
  localparam logic [REP_GAIN_W-1:0] REP_GAIN_INV = 16'd39797;

  // Bits of the remaining rotation angle, and of y in vectoring, before each
  // step and after the last, the fewest that hold them for all 4096 phases and
  // all 16-bit elements (scripts/cordic_widths.py)
  localparam int REP_TURN_W[REP_STEPS+1] = '{15, 14, 14, 13, 12, 11, 10, 9, 8, 7, 6, 5, 4, 3, 2};
  localparam int REP_SLOPE_W[REP_STEPS+1] = '{
      21,
      20,
      20,
      19,
      18,
      18,
      17,
      16,
      15,
      14,
      13,
      12,
      11,
      10,
      9
  };

  // round(2^16 atan(2^-i) / (2 pi))
  localparam logic [REP_ANGLE_W-1:0] REP_ATAN[REP_STEPS] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1
  };

  typedef logic [REP_PHASE_W-1:0] rep_phase_t;
  typedef logic signed [REP_PART_W-1:0] rep_part_t;
  typedef logic signed [REP_COORD_W-1:0] rep_coord_t;
  typedef logic [REP_ANGLE_W-1:0] rep_angle_t;

  // One CORDIC step i, anticlockwise when ccw is set; the angle wraps
  function automatic void rep_cordic_step(
      input rep_coord_t x, input rep_coord_t y, input rep_angle_t z, input int i, input logic ccw,
      output rep_coord_t x_next, output rep_coord_t y_next, output rep_angle_t z_next);
    if (ccw) begin
      x_next = x - (y >>> i);
      y_next = y + (x >>> i);
      z_next = z - REP_ATAN[i];
    end else begin
      x_next = x + (y >>> i);
      y_next = y - (x >>> i);
      z_next = z + REP_ATAN[i];
    end
  endfunction

endpackage
// verilator lint_on UNUSEDPARAM
