// =============================================================================
// rdg_afe_pkg.sv : AFE ingest and DDC slot and arithmetic formats
// =============================================================================

// Each unit picks the constants it needs
// verilator lint_off UNUSEDPARAM
package rdg_afe_pkg;

  import rdg_pkg::*;

  // ---------------------------------------------------------------------------
  // Slot numbering
  // ---------------------------------------------------------------------------
  localparam int PHASE_W = $clog2(AFE_PHASES);
  localparam int STEP_W = 2;
  localparam int DECIM = 4;
  localparam int GROUP_W = $clog2(REC_LEN_MAX);
  localparam int INDEX_W = GROUP_W + STEP_W;
  localparam int ACQ_SLOT_W = INDEX_W + PHASE_W;
  localparam int LEN_ALIGN_W = 4;

  // ---------------------------------------------------------------------------
  // Acquisition parameters
  // ---------------------------------------------------------------------------
  localparam int BLANK_W = 12;
  localparam int DC_SHIFT_W = 4;

  // ---------------------------------------------------------------------------
  // DC tracking
  // ---------------------------------------------------------------------------
  localparam int DC_FRAC = 15;
  localparam int DC_STATE_W = ADC_W + DC_FRAC;
  localparam int DC_DIFF_W = DC_STATE_W + 1;
  localparam int DC_SAT_COUNT_W = $clog2(AFE_LANES + 1);

  localparam logic signed [ADC_W-1:0] ADC_MAX = {1'b0, {(ADC_W - 1) {1'b1}}};
  localparam logic signed [ADC_W-1:0] ADC_MIN = {1'b1, {(ADC_W - 1) {1'b0}}};

  localparam logic signed [DC_STATE_W-1:0] DC_STATE_MAX = {ADC_MAX, {DC_FRAC{1'b0}}};
  localparam logic signed [DC_STATE_W-1:0] DC_STATE_MIN = {ADC_MIN, {DC_FRAC{1'b0}}};

  // ---------------------------------------------------------------------------
  // Record length in force
  // ---------------------------------------------------------------------------
  function automatic logic [LEN_W-1:0] legal_len(input logic [LEN_W-1:0] len);
    logic [LEN_W-1:0] result;
    if (len < LEN_W'(REC_LEN_MIN)) begin
      result = LEN_W'(REC_LEN_MIN);
    end else if (len > LEN_W'(REC_LEN_MAX)) begin
      result = LEN_W'(REC_LEN_MAX);
    end else begin
      result = {len[LEN_W-1:LEN_ALIGN_W], {LEN_ALIGN_W{1'b0}}};
    end
    return result;
  endfunction

endpackage
// verilator lint_on UNUSEDPARAM
