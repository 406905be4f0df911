// =============================================================================
// rdg_pkg.sv : shared constants, types and codes
// =============================================================================

// Not every build or unit uses every shared constant, and some are read only by
// the testbenches
// verilator lint_off UNUSEDPARAM
package rdg_pkg;

  // ---------------------------------------------------------------------------
  // Array and sample formats
  // ---------------------------------------------------------------------------
  localparam int NUM_CH = 64;
  localparam int AFE_LANES = 16;
  localparam int AFE_PHASES = NUM_CH / AFE_LANES;
  localparam int ADC_W = 14;
  localparam int SAMPLE_W = 16;
  localparam int DATA_W = 18;
  localparam int ACC_W = 32;
  localparam int PIXEL_W = 8;
  localparam int CH_W = $clog2(NUM_CH);

  // ---------------------------------------------------------------------------
  // Record and transform sizes
  // ---------------------------------------------------------------------------
  localparam int LOG2_N_MIN = 6;
  localparam int LOG2_N_MAX = 10;
  localparam int LEN_W = LOG2_N_MAX + 1;
  localparam int POS_W = LOG2_N_MAX;
  localparam int LAT_SIZE = 128;
  localparam int LOG2_LAT = 7;
  localparam int GRID_MAX = 2 << LOG2_N_MAX;
  localparam int GRID_W = LOG2_N_MAX + 1;
  localparam int REC_LEN_MIN = 64;
  localparam int REC_LEN_MAX = 1024;
  localparam int TILE_DIM = 16;
  localparam int TILE_BYTES = TILE_DIM * TILE_DIM * 4;
  localparam int LINES_IN_FLIGHT = 16;
  localparam int LINE_W = $clog2(LINES_IN_FLIGHT);
  localparam int EXP_W = 8;
  localparam int FIR_TAPS = 32;
  localparam int COEF_W = 16;
  localparam int MAX_ANGLES = 32;

  // ---------------------------------------------------------------------------
  // Bus formats
  // ---------------------------------------------------------------------------
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 3;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BURST_BEATS = 16;
  localparam int BURST_BYTES = BURST_BEATS * AXI_BEAT_BYTES;
  localparam int MAX_OUTSTANDING = 16;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Fixed AXI IDs per client
  localparam logic [AXI_ID_W-1:0] RD_ID_DESC = 3'd0;
  localparam logic [AXI_ID_W-1:0] RD_ID_COMP = 3'd1;
  localparam logic [AXI_ID_W-1:0] RD_ID_DMA_BASE = 3'd2;
  localparam int RD_DMA_IDS = 6;
  localparam logic [AXI_ID_W-1:0] WR_ID_ACQ = 3'd0;
  localparam logic [AXI_ID_W-1:0] WR_ID_STATUS = 3'd1;
  localparam logic [AXI_ID_W-1:0] WR_ID_COMP = 3'd2;
  localparam logic [AXI_ID_W-1:0] WR_ID_DMA = 3'd3;

  // ---------------------------------------------------------------------------
  // Element types
  // ---------------------------------------------------------------------------
  // Real part in the low half, so memory holds the real part at the lower address
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } cplx16_t;

  typedef struct packed {
    logic signed [DATA_W-1:0] im;
    logic signed [DATA_W-1:0] re;
  } cplx18_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] im;
    logic signed [ACC_W-1:0] re;
  } cplx32_t;

  typedef logic signed [EXP_W-1:0] exp_t;

  // ---------------------------------------------------------------------------
  // AXI client channels (ARSIZE 32 bytes and INCR are fixed by the manager)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } axi_r_t;

  // Write clients in priority order
  typedef enum logic [1:0] {
    WCLIENT_ACQ    = 2'd0,
    WCLIENT_STATUS = 2'd1,
    WCLIENT_COMP   = 2'd2,
    WCLIENT_DMA    = 2'd3
  } wclient_e;

  // Read clients in priority order
  typedef enum logic [1:0] {
    RCLIENT_DESC = 2'd0,
    RCLIENT_COMP = 2'd1,
    RCLIENT_DMA  = 2'd2
  } rclient_e;

  localparam int NUM_WCLIENTS = 4;
  localparam int NUM_RCLIENTS = 3;

  // Write-guard window, [base, limit) in bytes; the limit reaches 2^40
  typedef struct packed {
    logic                  en;
    logic [AXI_ADDR_W-1:0] base;
    logic [AXI_ADDR_W:0]   limit;
  } guard_win_t;

  // ---------------------------------------------------------------------------
  // Descriptor (128 bytes in memory, decoded form)
  // ---------------------------------------------------------------------------
  localparam int DESC_BYTES = 128;
  localparam int DESC_STATUS_OFS = 112;
  localparam int ACQ_NUM_W = 16;

  typedef struct packed {
    logic [ACQ_NUM_W-1:0]    acq_num;
    logic                    first_angle;
    logic                    last_angle;
    logic                    bmode_en;
    logic                    cplx_en;
    logic                    sinc_sel;
    logic signed [15:0]      angle;
    logic [15:0]             sound_speed;
    logic [LEN_W-1:0]        rec_len;
    logic [15:0]             demod;
    logic signed [LEN_W-1:0] band_lo;
    logic signed [LEN_W-1:0] band_hi;
    logic signed [15:0]      time_offset;
    logic [NUM_CH-1:0]       ch_mask;
    logic [AXI_ADDR_W-1:0]   scratch_a;
    logic [31:0]             scratch_a_size;
    logic [AXI_ADDR_W-1:0]   scratch_b;
    logic [31:0]             scratch_b_size;
    logic [AXI_ADDR_W-1:0]   accum;
    logic [31:0]             accum_size;
    logic [AXI_ADDR_W-1:0]   bmode;
    logic [31:0]             bmode_size;
    logic [AXI_ADDR_W-1:0]   cplx;
    logic [31:0]             cplx_size;
  } desc_t;

  // ---------------------------------------------------------------------------
  // Job status word (64 bits, written at descriptor offset 112)
  // ---------------------------------------------------------------------------
  typedef enum logic [7:0] {
    ST_DONE          = 8'h00,
    ST_ERR_LEN       = 8'h01,
    ST_ERR_ANGLE     = 8'h02,
    ST_ERR_SPEED     = 8'h03,
    ST_ERR_DEMOD     = 8'h04,
    ST_ERR_BAND      = 8'h05,
    ST_ERR_MASK      = 8'h06,
    ST_ERR_ALIGN     = 8'h07,
    ST_ERR_SMALL     = 8'h08,
    ST_ERR_OVERLAP   = 8'h09,
    ST_ERR_GEOMETRY  = 8'h0A,
    ST_ERR_NO_RECORD = 8'h10,
    ST_ERR_REC_LEN   = 8'h11,
    ST_ERR_DAMAGED   = 8'h12,
    ST_ERR_UNUSABLE  = 8'h13,
    ST_ERR_FRAME     = 8'h18,
    ST_ERR_SLVERR    = 8'h20,
    ST_ERR_DECERR    = 8'h21,
    ST_ERR_GUARD     = 8'h22,
    ST_ERR_ABORT     = 8'h30,
    ST_FATAL_FETCH   = 8'h40,
    ST_FATAL_STATUS  = 8'h41
  } status_code_e;

  typedef struct packed {
    logic [31:0]          cycles;
    logic [ACQ_NUM_W-1:0] acq_num;
    logic [3:0]           reserved;
    logic                 saturated;
    logic [2:0]           pass;
    status_code_e         code;
  } status_t;

  // A job ends within this many cycles of its last memory response
  localparam int JOB_END_BOUND = 512;

  // ---------------------------------------------------------------------------
  // Raw-record ring
  // ---------------------------------------------------------------------------
  localparam int MAX_SLOTS = 16;
  localparam int SLOT_W = $clog2(MAX_SLOTS);
  localparam int SLOT_HDR_BYTES = 1024;

  typedef enum logic [1:0] {
    SLOT_FREE    = 2'd0,
    SLOT_FILLING = 2'd1,
    SLOT_FILLED  = 2'd2,
    SLOT_DAMAGED = 2'd3
  } slot_state_e;

  // AFE damage flags of one acquisition
  typedef struct packed {
    logic restarted;
    logic overflow;
    logic bus_error;
    logic lost_sync;
    logic short_frame;
  } acq_flags_t;

  typedef struct packed {
    slot_state_e          state;
    logic                 discard;
    logic [ACQ_NUM_W-1:0] acq_num;
    logic [LEN_W-1:0]     rec_len;
    acq_flags_t           flags;
    logic                 unusable;
    logic [NUM_CH-1:0]    flagged;
  } slot_entry_t;

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PASS_AXIAL   = 2'd0,
    PASS_LATERAL = 2'd1,
    PASS_STOLT   = 2'd2,
    PASS_INV_LAT = 2'd3
  } pass_e;

  // ---------------------------------------------------------------------------
  // Interrupt sources (bit positions in IRQ_STATUS)
  // ---------------------------------------------------------------------------
  localparam int IRQ_JOB_DONE = 0;
  localparam int IRQ_JOB_ERR = 1;
  localparam int IRQ_ACQ_DONE = 2;
  localparam int IRQ_ACQ_DROP = 3;
  localparam int IRQ_ACQ_DAMAGED = 4;
  localparam int IRQ_SEQ_STOP = 5;
  localparam int IRQ_AFE_SYNC = 6;
  localparam int IRQ_SAT = 7;
  localparam int IRQ_DESC_EMPTY = 8;
  localparam int NUM_IRQ = 9;

endpackage
// verilator lint_on UNUSEDPARAM
