// =============================================================================
// rdg_engine_pkg.sv : pass configuration of the migration engine
// =============================================================================

package rdg_engine_pkg;

  import rdg_pkg::*;

  // ---------------------------------------------------------------------------
  // Stream fields
  // ---------------------------------------------------------------------------
  // Sizes reach 2 N_max (pass 2 lines, M1 columns, M2 rows), and the strip
  // field counts the 2 N_max / 16 strips of pass 2
  localparam int DIM_W = GRID_W + 1;
  localparam int STRIP_W = GRID_W - LINE_W;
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
    pass_e                   pass;
    logic [LOG2_N_W-1:0]     log2_n;
    logic                    inverse;
    logic [FFT_SCHED_W-1:0]  sched;
    logic [DIM_W-1:0]        lines;
    logic [AXI_ADDR_W-1:0]   rd_base;
    logic [DIM_W-1:0]        rd_rows;
    logic [DIM_W-1:0]        rd_cols;
    logic                    rd_by_col;
    logic [DIM_W-1:0]        rd_lines;
    logic [DIM_W-1:0]        rd_line_len;
    logic                    rd_pair;
    logic [AXI_ADDR_W-1:0]   rd_pair_ofs;
    logic [AXI_ADDR_W-1:0]   wr_base;
    logic [DIM_W-1:0]        wr_rows;
    logic [DIM_W-1:0]        wr_cols;
    logic                    wr_split;
    logic [NUM_CH-1:0]       ch_mask;
    // Per-job values of every pass
    logic signed [LEN_W-1:0] band_lo;
    logic [DIM_W-1:0]        band;
    logic [LEN_W-1:0]        rec_len;
    logic                    sinc;
    logic signed [15:0]      time_offset;
  } engine_cfg_t;

endpackage
