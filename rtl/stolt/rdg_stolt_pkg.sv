// =============================================================================
// rdg_stolt_pkg.sv : steering and Stolt constants and types
// =============================================================================

// Each unit uses its own subset of the formats
// verilator lint_off UNUSEDPARAM
package rdg_stolt_pkg;

  // ---------------------------------------------------------------------------
  // Number formats
  // ---------------------------------------------------------------------------
  localparam int STRIP_W = rdg_pkg::GRID_W - rdg_pkg::LINE_W;
  localparam int PHASE_W = 32;
  localparam int TRIG_W = 20;
  localparam int TRIG_FRAC = 18;
  localparam int CO_W = 25;
  localparam int SQ_W = 37;
  localparam int BQ_W = 33;
  localparam int FBASE_W = 22;
  localparam int ROW_W = 11;
  localparam int RSTEP_W = 12;
  localparam int LOG2N_W = 4;
  localparam int NUM_W = 47;
  localparam int DEN_W = 47;
  localparam int FS_W = 25;
  localparam int MANT_W = 25;
  localparam int RECIP_W = 26;
  localparam int NCO_SETUP_CYCLES = 8;
  localparam int HALF_STRIPS_W = 7;
  localparam int LOAD_STRIP_W = $clog2(rdg_pkg::LAT_SIZE / rdg_pkg::LINES_IN_FLIGHT + 1);
  localparam int LOAD_BANKS = 4;

  // ---------------------------------------------------------------------------
  // Stolt pipeline stages, counted from the issue of an output position
  // ---------------------------------------------------------------------------
  localparam int STOLT_QUOTIENT_STAGE = 9;
  localparam int STOLT_SLOPE_TAIL = 7;
  localparam int STOLT_OUT_TAIL = 21;

  function automatic int stolt_fs_stage(input int iter_per_stage);
    return STOLT_QUOTIENT_STAGE + (FS_W + iter_per_stage - 1) / iter_per_stage + 1;
  endfunction

  function automatic int stolt_read_stage(input int iter_per_stage);
    return stolt_fs_stage(iter_per_stage) + STOLT_SLOPE_TAIL;
  endfunction

  function automatic int stolt_out_stage(input int iter_per_stage);
    return stolt_read_stage(iter_per_stage) + STOLT_OUT_TAIL;
  endfunction

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic signed [TRIG_W-1:0] trig_t;

  // ---------------------------------------------------------------------------
  // Per-job constants
  // ---------------------------------------------------------------------------
  typedef struct packed {
    phase_t                    p1_inc;
    phase_t                    p2_start0;
    phase_t                    p2_start_step;
    phase_t                    p2_start_jump;
    phase_t                    p2_inc0;
    phase_t                    p2_inc_step;
    phase_t                    p2_inc_jump;
    logic [HALF_STRIPS_W-1:0]  p2_half_strips;
    logic [CO_W-1:0]           co;
    logic signed [SQ_W-1:0]    sq;
    logic [BQ_W-1:0]           bq;
    logic signed [FBASE_W-1:0] f_base;
    logic signed [ROW_W-1:0]   row_lo;
    logic signed [ROW_W-1:0]   row_hi;
    logic [RSTEP_W-1:0]        rstep;
    logic [LOG2N_W-1:0]        log2_n;
  } job_const_t;

endpackage
// verilator lint_on UNUSEDPARAM
