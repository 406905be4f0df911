// =============================================================================
// rdg_engine_pkg.sv : pass configuration of the migration engine
// =============================================================================

package rdg_engine_pkg;

  import rdg_pkg::*;

  // ---------------------------------------------------------------------------
  // Stream fields
  // ---------------------------------------------------------------------------
  localparam int STRIP_W = 6;
  localparam int LOG2_N_W = 4;
  localparam int FFT_SCHED_W = 10;

  typedef struct packed {
    logic [STRIP_W-1:0] strip;
    logic [LINE_W-1:0]  line;
    logic [POS_W-1:0]   pos;
    logic               last;
  } beat_tag_t;

  // ---------------------------------------------------------------------------
  // Per-pass configuration, stable from the start pulse to the pass end
  // ---------------------------------------------------------------------------
  typedef struct packed {
    pass_e                  pass;
    logic [LOG2_N_W-1:0]    log2_n;
    logic                   inverse;
    logic [FFT_SCHED_W-1:0] sched;
    logic [LEN_W-1:0]       lines;
    logic [AXI_ADDR_W-1:0]  rd_base;
    logic [LEN_W-1:0]       rd_rows;
    logic [LEN_W-1:0]       rd_cols;
    logic                   rd_by_col;
    logic [LEN_W-1:0]       rd_line_len;
    logic [AXI_ADDR_W-1:0]  wr_base;
    logic [LEN_W-1:0]       wr_rows;
    logic [LEN_W-1:0]       wr_cols;
    logic [NUM_CH-1:0]      ch_mask;
  } engine_cfg_t;

endpackage
