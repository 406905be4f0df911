// =============================================================================
// rdg_acq_pkg.sv : acquisition writer types and constants
// =============================================================================

// Each module picks the constants it needs
// verilator lint_off UNUSEDPARAM
package rdg_acq_pkg;

  import rdg_pkg::*;

  // ---------------------------------------------------------------------------
  // Tile geometry
  // ---------------------------------------------------------------------------
  localparam int COL_W = $clog2(TILE_DIM);
  localparam int ROW_W = $clog2(TILE_DIM);
  localparam int NUM_CGROUPS = NUM_CH / TILE_DIM;
  localparam int CGROUP_W = $clog2(NUM_CGROUPS);
  localparam int GROUP_W = LEN_W - COL_W;
  localparam int KIB_SHIFT = 10;
  localparam int KIB_ADDR_W = AXI_ADDR_W - KIB_SHIFT;
  localparam int HALF_TILE = TILE_BYTES / 2;

  // ---------------------------------------------------------------------------
  // Collection banks
  // ---------------------------------------------------------------------------
  localparam int ELEMS_PER_BEAT = AXI_DATA_W / $bits(cplx16_t);
  localparam int NUM_BANKS = ELEMS_PER_BEAT;
  localparam int BANK_SEL_W = $clog2(NUM_BANKS);
  localparam int NUM_HALVES = 2;
  localparam int BANK_DEPTH = NUM_HALVES * NUM_CGROUPS * TILE_DIM * TILE_DIM / NUM_BANKS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);

  // ---------------------------------------------------------------------------
  // Bursts
  // ---------------------------------------------------------------------------
  localparam int GROUP_BURSTS = 2 * NUM_CGROUPS;
  localparam int HEADER_BURSTS = SLOT_HDR_BYTES / BURST_BYTES;
  localparam int BURST_IDX_W = $clog2(GROUP_BURSTS);
  localparam int BEAT_IDX_W = $clog2(BURST_BEATS);
  localparam int HDR_BEAT_W = $clog2(SLOT_HDR_BYTES / AXI_BEAT_BYTES);
  localparam int TILE_STRIDE_W = LEN_W + 6;
  localparam int OUT_MAX = MAX_OUTSTANDING;
  localparam int OUT_W = $clog2(OUT_MAX + 1);
  localparam int JOBQ_DEPTH = 4;
  localparam int WCMD_DEPTH = 4;
  localparam int WQ_DEPTH = 4;

  // ---------------------------------------------------------------------------
  // Header
  // ---------------------------------------------------------------------------
  localparam int OVR_W = 16;
  localparam int HDR_OVR_BEAT = 9;
  localparam int CH_PER_BEAT = AXI_DATA_W / OVR_W;
  localparam int HDR_OVR_BEATS = NUM_CH / CH_PER_BEAT;
  localparam int WORDS_PER_BEAT = AXI_DATA_W / 32;
  localparam int HDR_ENERGY_BEAT = 1;
  localparam int HDR_ENERGY_BEATS = NUM_CH / WORDS_PER_BEAT;
  localparam int HDR_MEDIAN_BEAT = 13;

  typedef enum logic {
    JOB_GROUP  = 1'b0,
    JOB_HEADER = 1'b1
  } job_kind_e;

  // Burst job: one group of eight bursts or the two header bursts
  typedef struct packed {
    job_kind_e                kind;
    logic [SLOT_W-1:0]        slot;
    logic                     half;
    logic [AXI_ADDR_W-1:0]    addr;
    logic [TILE_STRIDE_W-1:0] tile_stride;
  } burst_job_t;

  // W command: one burst whose AW was accepted
  typedef struct packed {
    job_kind_e              kind;
    logic                   half;
    logic [BURST_IDX_W-1:0] burst;
  } wcmd_t;

endpackage
// verilator lint_on UNUSEDPARAM
