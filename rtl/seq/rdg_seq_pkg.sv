// =============================================================================
// rdg_seq_pkg.sv : job sequencer types and constants
// =============================================================================

package rdg_seq_pkg;

  import rdg_pkg::*;

  // ---------------------------------------------------------------------------
  // Descriptor ring
  // ---------------------------------------------------------------------------
  localparam int DESC_SHIFT = $clog2(DESC_BYTES);
  localparam int DESC_BEATS = DESC_BYTES / AXI_BEAT_BYTES;
  localparam int DESC_BITS = DESC_BYTES * 8;
  localparam int DESC_BEAT_W = $clog2(DESC_BEATS);
  localparam int STATUS_BEAT_OFS = DESC_BYTES - AXI_BEAT_BYTES;
  localparam int STATUS_BYTE = DESC_STATUS_OFS - STATUS_BEAT_OFS;
  localparam int STATUS_BYTES = 8;
  localparam int STAMP_W = 32;

  // Strobes of the status field inside the last beat of a descriptor entry
  localparam logic [AXI_STRB_W-1:0] STATUS_STRB =
      AXI_STRB_W'(((1 << STATUS_BYTES) - 1) << STATUS_BYTE);

  // ---------------------------------------------------------------------------
  // Buffers of a job, in descriptor order
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    BUF_SCRATCH_A = 3'd0,
    BUF_SCRATCH_B = 3'd1,
    BUF_ACCUM     = 3'd2,
    BUF_BMODE     = 3'd3,
    BUF_CPLX      = 3'd4
  } buf_e;

  localparam int NUM_BUFS = 5;
  localparam int BUF_FIELD_OFS = 32;
  localparam int BUF_FIELD_STEP = 16;
  localparam int BUF_SIZE_OFS = 8;
  localparam int ADDR_FIELD_W = 64;
  localparam int SIZE_W = 32;
  localparam int END_W = AXI_ADDR_W + 1;

  // Bytes needed per axial point N, so the need is SCALE << log2(N)
  localparam int NEED_SHIFT_SCRATCH = 9;
  localparam int NEED_SHIFT_ACCUM = 10;
  localparam int NEED_SHIFT_BMODE = 7;
  localparam int NEED_SHIFT_CPLX = 9;

  // ---------------------------------------------------------------------------
  // Field limits of the checks
  // ---------------------------------------------------------------------------
  localparam int ANGLE_MAX = 5461;
  localparam int SPEED_MIN = 1000;
  localparam int SPEED_MAX = 2000;
  localparam int LEN_ALIGN = 16;
  localparam int BUF_ALIGN = 12;

  // ---------------------------------------------------------------------------
  // Check result
  // ---------------------------------------------------------------------------
  typedef struct packed {
    status_code_e        code;
    logic [3:0]          log2_n;
    logic [LEN_W:0]      band;
    logic [NUM_BUFS-1:0] used;
  } check_t;

  // ---------------------------------------------------------------------------
  // Compounder (or image output) configuration, stable for the job
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  first_angle;
    logic                  last_angle;
    logic                  bmode_en;
    logic                  cplx_en;
    logic [AXI_ADDR_W-1:0] accum;
    logic [AXI_ADDR_W-1:0] bmode;
    logic [AXI_ADDR_W-1:0] cplx;
    logic [LEN_W-1:0]      rows;
  } comp_cfg_t;

  // ---------------------------------------------------------------------------
  // Acquisition numbers
  // ---------------------------------------------------------------------------
  // Number a is older than b when (b - a) mod 2^16 lies in 1 to 32767
  function automatic logic acq_older(input logic [ACQ_NUM_W-1:0] a, input logic [ACQ_NUM_W-1:0] b);
    logic [ACQ_NUM_W-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[ACQ_NUM_W-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Channel masks
  // ---------------------------------------------------------------------------
  // Two or more bits set, by a tree of pairs rather than a borrow chain
  function automatic logic two_or_more(input logic [NUM_CH-1:0] bits);
    logic [NUM_CH-1:0] any;
    logic [NUM_CH-1:0] many;
    any  = bits;
    many = '0;
    for (int width = NUM_CH / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        many[i] = many[2*i] || many[2*i+1] || (any[2*i] && any[2*i+1]);
        any[i]  = any[2*i] || any[2*i+1];
      end
    end
    return many[0];
  endfunction

endpackage
