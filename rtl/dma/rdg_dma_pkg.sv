// =============================================================================
// rdg_dma_pkg.sv : tiled DMA constants and types
// =============================================================================

package rdg_dma_pkg;

  import rdg_pkg::*;

  // ---------------------------------------------------------------------------
  // Tiles and beats
  // ---------------------------------------------------------------------------
  localparam int ELEM_W = 2 * SAMPLE_W;
  localparam int ELEM_SHIFT = $clog2(ELEM_W / 8);
  localparam int BEAT_ELEMS = AXI_DATA_W / ELEM_W;
  localparam int TILE_W = $clog2(TILE_DIM);
  localparam int TILE_BEATS = TILE_BYTES / AXI_BEAT_BYTES;
  localparam int TILE_BEAT_W = $clog2(TILE_BEATS);
  localparam int BURST_BEAT_W = $clog2(BURST_BEATS);
  localparam int TILE_SHIFT = $clog2(TILE_BYTES);
  localparam int BURST_SHIFT = $clog2(BURST_BYTES);
  localparam int NUM_BANKS = TILE_DIM;
  localparam int BANK_DEPTH = 2 * TILE_DIM;
  localparam int BANK_AW = $clog2(BANK_DEPTH);

  // ---------------------------------------------------------------------------
  // Walks
  // ---------------------------------------------------------------------------
  // Matrix sizes and pass lines reach 2 N_max (pass 2 and M2 rows)
  localparam int DIM_W = GRID_W + 1;
  localparam int STRIP_W = DIM_W - TILE_W - 1;
  localparam int TILE_CNT_W = POS_W - TILE_W;
  localparam int ISS_TILE_W = DIM_W - TILE_W - 1;
  localparam int PAIR = 2;

  // ---------------------------------------------------------------------------
  // Read reorder buffer
  // ---------------------------------------------------------------------------
  localparam int ROB_SLOTS = 8;
  localparam int ROB_SLOT_W = $clog2(ROB_SLOTS);
  localparam int ROB_DEPTH = ROB_SLOTS * BURST_BEATS;
  localparam int RD_IDX_W = $clog2(RD_DMA_IDS);
  // Eight consecutive bursts on six IDs in turn put at most two on one ID
  localparam int TAG_DEPTH = (ROB_SLOTS + RD_DMA_IDS - 1) / RD_DMA_IDS;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef cplx16_t [BEAT_ELEMS-1:0] beat_elems_t;

  typedef enum logic [1:0] {
    DMA_IDLE  = 2'd0,
    DMA_RUN   = 2'd1,
    DMA_FLUSH = 2'd2
  } dma_state_e;

endpackage
