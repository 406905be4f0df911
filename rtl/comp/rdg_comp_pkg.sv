// =============================================================================
// rdg_comp_pkg.sv : compounder and detector constants and types
// =============================================================================

// The build without the compounder reads only the constants of the image output
// verilator lint_off UNUSEDPARAM
package rdg_comp_pkg;

  import rdg_pkg::*;

  // ---------------------------------------------------------------------------
  // Pass-4 geometry
  // ---------------------------------------------------------------------------
  localparam int QUAD_ROWS = 4;
  localparam int QUAD_ROWS_W = $clog2(QUAD_ROWS);
  localparam int COLS = LAT_SIZE;
  localparam int COL_W = LOG2_LAT;
  localparam int QUAD_IDX_W = LOG2_N_MAX + COL_W - QUAD_ROWS_W;
  localparam int QUAD_CNT_W = QUAD_IDX_W + 1;
  localparam int GROUP_W = LOG2_N_MAX - QUAD_ROWS_W;
  localparam int GROUPS_IN_STRIP_W = 2;

  typedef cplx16_t [QUAD_ROWS-1:0] quad_t;
  typedef cplx32_t [QUAD_ROWS-1:0] acc_beat_t;
  typedef logic [PIXEL_W-1:0] pixel_t;
  typedef pixel_t [QUAD_ROWS-1:0] pixel_quad_t;

  // ---------------------------------------------------------------------------
  // Bursts and the image buffer
  // ---------------------------------------------------------------------------
  localparam int BURST_SHIFT = $clog2(BURST_BYTES);
  localparam int BURST_IDX_W = LOG2_N_MAX + 2;
  localparam int WORD_W = $clog2(BURST_BEATS);
  localparam int SLOTS = 16;
  localparam int IBUF_SLOT_W = $clog2(SLOTS);
  localparam int IBUF_SLOT_CNT_W = IBUF_SLOT_W + 1;
  localparam int IBUF_DEPTH = SLOTS * BURST_BEATS;
  localparam int IBUF_ADDR_W = $clog2(IBUF_DEPTH);
  localparam int SKID_DEPTH = 4;
  localparam int CPLX_SLOTS = QUAD_ROWS;
  localparam int UNIT_SLOTS_W = 3;

  // Accumulator read buffer, eight bursts
  localparam int RBUF_DEPTH = 128;
  localparam int RBUF_CNT_W = $clog2(RBUF_DEPTH + 1);

  // Pixels per beat of each image
  localparam int CPLX_PER_WORD = AXI_DATA_W / (2 * SAMPLE_W);
  localparam int CPLX_PER_W = $clog2(CPLX_PER_WORD);
  localparam int BMODE_PER_WORD = AXI_DATA_W / PIXEL_W;
  localparam int BMODE_PER_W = $clog2(BMODE_PER_WORD);
  localparam int BMODE_ROW_WORDS = COLS / BMODE_PER_WORD;
  localparam int BMODE_ROW_WORDS_W = $clog2(BMODE_ROW_WORDS);

  typedef enum logic [1:0] {
    WR_NONE  = 2'd0,
    WR_ACCUM = 2'd1,
    WR_IMAGE = 2'd2
  } wr_mode_e;

  typedef enum logic [1:0] {
    COMP_IDLE  = 2'd0,
    COMP_RUN   = 2'd1,
    COMP_FLUSH = 2'd2
  } comp_state_e;

  // ---------------------------------------------------------------------------
  // CORDIC magnitude
  // ---------------------------------------------------------------------------
  localparam int MANT_W = 20;
  localparam int GUARD_W = 2;
  localparam int CORDIC_W = MANT_W + GUARD_W + 3;
  localparam int CORDIC_ITER = 12;
  localparam int MAG_W = CORDIC_W - 1;
  localparam int NORM_EXP_W = 6;
  localparam int LZ_W = 5;

  typedef logic signed [NORM_EXP_W-1:0] norm_exp_t;

  // ---------------------------------------------------------------------------
  // Logarithm, gain and range
  // ---------------------------------------------------------------------------
  localparam int LOG_INDEX_W = 8;
  localparam int LOG_FRAC_W = 8;
  localparam int LOG_VALUE_W = LOG_FRAC_W + 1;
  localparam int LOG_W = 16;
  localparam int LEVEL_W = LOG_W + 1;
  localparam int DET_W = 16;
  localparam int RANGE_SHIFT = 16;
  localparam int RANGE_HALF_W = DET_W / 2;
  localparam int PART_W = LEVEL_W + RANGE_HALF_W + 1;
  localparam int PROD_W = LEVEL_W + DET_W + 1;
  localparam int PIXEL_MAX = (1 << PIXEL_W) - 1;

  // Leading-one position of a CORDIC magnitude, which is always 21, 22 or 23
  localparam int MAG_MSB_MIN = MANT_W + GUARD_W - 1;

  // 256 * log2 of the CORDIC gain of 12 iterations (1.6467602), rounded
  localparam int LOG_CORDIC_GAIN = 184;

  localparam int CPLX_SHIFT_W = 5;
  localparam int SAT_COUNT_W = 4;

endpackage
// verilator lint_on UNUSEDPARAM
