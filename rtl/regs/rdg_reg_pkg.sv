// =============================================================================
// rdg_reg_pkg.sv : register file addresses, resets and port types
// =============================================================================

// Consumers pick the fields and addresses they need
// verilator lint_off UNUSEDPARAM
package rdg_reg_pkg;

  import rdg_pkg::*;

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------
  localparam int APB_STRB_W = APB_DATA_W / 8;
  localparam int DESC_IDX_W = 13;
  localparam int DESC_ALIGN = 7;
  localparam int RING_ALIGN = 10;
  localparam int STRIDE_W = 24;
  localparam int RING_SLOTS_W = 5;
  localparam int ACQ_FLIGHT_W = 6;
  localparam int BLANK_W = 12;
  localparam int DC_SHIFT_W = 4;
  localparam int HEALTH_W = 16;
  localparam int FLOOR_W = 32;
  localparam int PITCH_W = 16;
  localparam int RATE_W = 16;
  localparam int DET_W = 16;
  localparam int CPLX_SHIFT_W = 5;
  localparam int SCHED_W = LOG2_N_MAX;
  localparam int NUM_PASSES = 4;
  localparam int PASS_NUM_W = 3;
  localparam int PHASE_W = $clog2(AFE_PHASES);
  localparam int FATAL_CODE_W = 8;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  localparam int GCNT_W = 32;
  localparam int CH_CNT_W = 16;
  localparam int SAT_INC_W = 8;

  typedef enum logic [3:0] {
    GCNT_JOBS_DONE   = 4'd0,
    GCNT_JOBS_ERR    = 4'd1,
    GCNT_ACQ_DONE    = 4'd2,
    GCNT_ACQ_DROP    = 4'd3,
    GCNT_ACQ_DAMAGED = 4'd4,
    GCNT_SLOT_STALE  = 4'd5,
    GCNT_SHORT_FRAME = 4'd6,
    GCNT_LOST_SYNC   = 4'd7,
    GCNT_DC_SAT      = 4'd8,
    GCNT_DDC_SAT     = 4'd9,
    GCNT_FFT_SAT     = 4'd10,
    GCNT_STEER_SAT   = 4'd11,
    GCNT_STOLT_SAT   = 4'd12,
    GCNT_ALIGN_SAT   = 4'd13,
    GCNT_COMP_SAT    = 4'd14,
    GCNT_DET_SAT     = 4'd15
  } gcnt_e;

  localparam int NUM_GCNT = 16;

  typedef enum logic [2:0] {
    CHCNT_OVR     = 3'd0,
    CHCNT_DDC_SAT = 3'd1,
    CHCNT_DC_SAT  = 3'd2,
    CHCNT_IMPULSE = 3'd3,
    CHCNT_DEAD    = 3'd4,
    CHCNT_HOT     = 3'd5
  } chcnt_e;

  localparam int NUM_CHCNT = 6;

  // ---------------------------------------------------------------------------
  // Byte addresses
  // ---------------------------------------------------------------------------
  typedef logic [APB_ADDR_W-1:0] reg_addr_t;

  localparam reg_addr_t ADDR_ID = 12'h000;
  localparam reg_addr_t ADDR_BUILD = 12'h004;
  localparam reg_addr_t ADDR_CTRL = 12'h008;
  localparam reg_addr_t ADDR_STATUS = 12'h00C;
  localparam reg_addr_t ADDR_IRQ_STATUS = 12'h010;
  localparam reg_addr_t ADDR_IRQ_ENABLE = 12'h014;
  localparam reg_addr_t ADDR_DESC_BASE_LO = 12'h020;
  localparam reg_addr_t ADDR_DESC_BASE_HI = 12'h024;
  localparam reg_addr_t ADDR_DESC_COUNT = 12'h028;
  localparam reg_addr_t ADDR_DESC_HEAD = 12'h02C;
  localparam reg_addr_t ADDR_DESC_TAIL = 12'h030;
  localparam reg_addr_t ADDR_RING_BASE_LO = 12'h040;
  localparam reg_addr_t ADDR_RING_BASE_HI = 12'h044;
  localparam reg_addr_t ADDR_RING_STRIDE = 12'h048;
  localparam reg_addr_t ADDR_RING_SLOTS = 12'h04C;
  localparam reg_addr_t ADDR_ACQ_LEN = 12'h050;
  localparam reg_addr_t ADDR_ACQ_BLANK = 12'h054;
  localparam reg_addr_t ADDR_ACQ_DC_SHIFT = 12'h058;
  localparam reg_addr_t ADDR_ACQ_NEXT_NUM = 12'h05C;
  localparam reg_addr_t ADDR_SLOT_STATE = 12'h060;
  localparam reg_addr_t ADDR_ARRAY_PITCH = 12'h064;
  localparam reg_addr_t ADDR_ADC_RATE = 12'h068;
  localparam reg_addr_t ADDR_HEALTH_OVR = 12'h06C;
  localparam reg_addr_t ADDR_HEALTH_DEAD = 12'h070;
  localparam reg_addr_t ADDR_HEALTH_HOT = 12'h074;
  localparam reg_addr_t ADDR_HEALTH_IMPULSE = 12'h078;
  localparam reg_addr_t ADDR_HEALTH_FLOOR = 12'h07C;
  localparam reg_addr_t ADDR_DET_GAIN = 12'h080;
  localparam reg_addr_t ADDR_DET_RANGE = 12'h084;
  localparam reg_addr_t ADDR_CPLX_SHIFT = 12'h088;
  localparam reg_addr_t ADDR_OUT_EXP = 12'h08C;
  localparam reg_addr_t ADDR_FFT_SCHED = 12'h090;
  localparam reg_addr_t ADDR_JOB_CYCLES = 12'h0A0;
  localparam reg_addr_t ADDR_LAST_STATUS_LO = 12'h0A8;
  localparam reg_addr_t ADDR_LAST_STATUS_HI = 12'h0AC;
  localparam reg_addr_t ADDR_FATAL_STATUS = 12'h0B0;
  localparam reg_addr_t ADDR_FIR_COEF = 12'h100;
  localparam reg_addr_t ADDR_CNT = 12'h200;
  localparam reg_addr_t ADDR_CH_SEL = 12'h300;
  localparam reg_addr_t ADDR_CH_CNT = 12'h304;

  // ---------------------------------------------------------------------------
  // Field positions
  // ---------------------------------------------------------------------------
  localparam int WORD_LSB = 2;
  localparam int BUILD_LANES_LSB = 0;
  localparam int BUILD_LOG2_LSB = 4;
  localparam int BUILD_HEALTH_BIT = 8;
  localparam int BUILD_SINC_BIT = 9;
  localparam int BUILD_COMPOUND_BIT = 10;
  localparam int CTRL_SEQ_EN_BIT = 0;
  localparam int CTRL_ACQ_EN_BIT = 1;
  localparam int CTRL_ABORT_BIT = 8;
  localparam int CTRL_RESTART_BIT = 9;
  localparam int CTRL_CNT_CLEAR_BIT = 10;
  localparam int STATUS_BUSY_BIT = 0;
  localparam int STATUS_STOPPED_BIT = 1;
  localparam int STATUS_ACQ_BIT = 2;
  localparam int STATUS_RING_LOCKED_BIT = 3;
  localparam int STATUS_PASS_LSB = 4;
  localparam int STATUS_ACQ_NUM_LSB = 16;
  localparam int FATAL_INDEX_LSB = 16;
  localparam int ADDR_HI_LSB = 32;
  localparam int ADDR_HI_W = AXI_ADDR_W - ADDR_HI_LSB;

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5244_4746;
  localparam logic [LEN_W-1:0] RST_ACQ_LEN = LEN_W'(REC_LEN_MIN);
  localparam logic [DC_SHIFT_W-1:0] RST_DC_SHIFT = 4'd8;
  localparam logic [PITCH_W-1:0] RST_ARRAY_PITCH = 16'd5033;
  localparam logic [RATE_W-1:0] RST_ADC_RATE = 16'd19531;
  localparam logic [HEALTH_W-1:0] RST_HEALTH_DEAD = '0;
  localparam logic [HEALTH_W-1:0] RST_HEALTH_HOT = '0;
  localparam logic [HEALTH_W-1:0] RST_HEALTH_IMP = '0;
  localparam logic [HEALTH_W-1:0] RST_HEALTH_OVR = '1;
  localparam logic [FLOOR_W-1:0] RST_HEALTH_FLOOR = '0;
  localparam logic [DET_W-1:0] RST_DET_GAIN = 16'hFAF7;
  localparam logic [DET_W-1:0] RST_DET_RANGE = 16'h1996;
  localparam logic [SCHED_W-1:0] RST_FFT_SCHED_P1 = 10'h3E0;
  localparam logic [SCHED_W-1:0] RST_FFT_SCHED_P2 = 10'h3F8;
  localparam logic [SCHED_W-1:0] RST_FFT_SCHED_P3 = 10'h3F8;
  localparam logic [SCHED_W-1:0] RST_FFT_SCHED_P4 = 10'h3FC;

  // ---------------------------------------------------------------------------
  // Configuration outputs
  // ---------------------------------------------------------------------------
  typedef logic signed [COEF_W-1:0] coef_t;

  // Shadowed at each acquisition start
  typedef struct packed {
    logic [LEN_W-1:0]      len;
    logic [BLANK_W-1:0]    blank;
    logic [DC_SHIFT_W-1:0] dc_shift;
    coef_t [FIR_TAPS-1:0]  fir;
    logic [HEALTH_W-1:0]   health_dead;
    logic [HEALTH_W-1:0]   health_hot;
    logic [HEALTH_W-1:0]   health_impulse;
    logic [HEALTH_W-1:0]   health_ovr;
    logic [FLOOR_W-1:0]    health_floor;
  } acq_cfg_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]   base;
    logic [STRIDE_W-1:0]     stride;
    logic [RING_SLOTS_W-1:0] slots;
    logic                    acq_en;
  } ring_cfg_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [DESC_IDX_W-1:0] count;
    logic [DESC_IDX_W-1:0] tail;
    logic                  seq_en;
  } desc_cfg_t;

  // Shadowed at each job with the FIRST flag
  typedef struct packed {
    logic [DET_W-1:0]        gain;
    logic [DET_W-1:0]        range;
    logic [CPLX_SHIFT_W-1:0] cplx_shift;
    exp_t                    out_exp;
  } det_cfg_t;

  typedef struct packed {
    logic [PITCH_W-1:0] pitch;
    logic [RATE_W-1:0]  adc_rate;
  } geom_cfg_t;

  // Pass 1 in element 0
  typedef logic [NUM_PASSES-1:0][SCHED_W-1:0] fft_sched_t;

  localparam acq_cfg_t ACQ_CFG_RESET = '{
      len: RST_ACQ_LEN,
      blank: '0,
      dc_shift: RST_DC_SHIFT,
      fir: '0,
      health_dead: RST_HEALTH_DEAD,
      health_hot: RST_HEALTH_HOT,
      health_impulse: RST_HEALTH_IMP,
      health_ovr: RST_HEALTH_OVR,
      health_floor: RST_HEALTH_FLOOR
  };

  localparam det_cfg_t DET_CFG_RESET = '{
      gain: RST_DET_GAIN,
      range: RST_DET_RANGE,
      cplx_shift: '0,
      out_exp: '0
  };

  localparam geom_cfg_t GEOM_CFG_RESET = '{pitch: RST_ARRAY_PITCH, adc_rate: RST_ADC_RATE};

  localparam fft_sched_t FFT_SCHED_RESET = {
    RST_FFT_SCHED_P4, RST_FFT_SCHED_P3, RST_FFT_SCHED_P2, RST_FFT_SCHED_P1
  };

  // ---------------------------------------------------------------------------
  // Event and status inputs
  // ---------------------------------------------------------------------------
  // One-cycle pulses from the sequencer, acquisition writer and ingest
  typedef struct packed {
    logic job_done;
    logic job_err;
    logic acq_done;
    logic acq_drop;
    logic acq_damaged;
    logic slot_stale;
    logic short_frame;
    logic lost_sync;
    logic seq_stop;
    logic desc_empty;
  } reg_events_t;

  // Saturated components per cycle for each global saturation counter
  typedef struct packed {
    logic [SAT_INC_W-1:0] dc;
    logic [SAT_INC_W-1:0] ddc;
    logic [SAT_INC_W-1:0] fft;
    logic [SAT_INC_W-1:0] steer;
    logic [SAT_INC_W-1:0] stolt;
    logic [SAT_INC_W-1:0] align;
    logic [SAT_INC_W-1:0] comp;
    logic [SAT_INC_W-1:0] det;
  } sat_counts_t;

  // Lane l in phase p stands for channel 4 * l + p
  typedef struct packed {
    logic [AFE_LANES-1:0] lanes;
    logic [PHASE_W-1:0]   phase;
  } lane_pulses_t;

  typedef struct packed {
    lane_pulses_t      ovr;
    lane_pulses_t      ddc_sat;
    lane_pulses_t      dc_sat;
    logic [NUM_CH-1:0] impulse;
    logic              mark_valid;
    logic [NUM_CH-1:0] dead;
    logic [NUM_CH-1:0] hot;
  } chan_events_t;

  typedef struct packed {
    logic                        seq_busy;
    logic                        seq_stopped;
    logic                        acq_active;
    logic                        acq_pending;
    logic [PASS_NUM_W-1:0]       pass;
    logic [ACQ_NUM_W-1:0]        job_acq_num;
    logic [DESC_IDX_W-1:0]       desc_head;
    logic [ACQ_NUM_W-1:0]        acq_next_num;
    slot_state_e [MAX_SLOTS-1:0] slot_state;
    logic [31:0]                 job_cycles;
    status_t                     last_status;
    logic [FATAL_CODE_W-1:0]     fatal_code;
    logic [DESC_IDX_W-1:0]       fatal_index;
  } reg_status_t;

endpackage
// verilator lint_on UNUSEDPARAM
