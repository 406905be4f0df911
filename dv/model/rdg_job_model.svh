// =============================================================================
// rdg_job_model.svh : descriptor format, checks and status word
// =============================================================================

class rdg_job_model;

  typedef bit [AXI_ADDR_W-1:0] addr_t;

  typedef struct {
    bit [15:0]        acq_num;
    bit               first;
    bit               last;
    bit               bmode_en;
    bit               cplx_en;
    bit               sinc;
    bit signed [15:0] angle;
    bit [15:0]        sound_speed;
    bit [10:0]        rec_len;
    bit [15:0]        demod;
    bit signed [10:0] band_lo;
    bit signed [10:0] band_hi;
    bit [63:0]        ch_mask;
    bit signed [15:0] time_offset;
    bit [63:0]        buf_addr[5];
    bit [31:0]        buf_size[5];
  } desc_t;

  localparam int BUF_SCRATCH_A = 0;
  localparam int BUF_SCRATCH_B = 1;
  localparam int BUF_ACCUM     = 2;
  localparam int BUF_BMODE     = 3;
  localparam int BUF_CPLX      = 4;

  int    fft_max_log2 = 10;
  bit    compound_en  = 1'b1;
  int    pitch        = 5033;
  int    rate         = 19531;

  // Set by the tests through the class handle, which the usage check does not follow
  /* verilator lint_off UNDRIVEN */
  addr_t desc_base;
  int    desc_count;
  addr_t ring_base;
  addr_t ring_bytes;
  /* verilator lint_on UNDRIVEN */

  // ---------------------------------------------------------------------------
  // Format
  // ---------------------------------------------------------------------------
  function void write_desc(rdg_axi_mem mem, addr_t addr, desc_t desc);
    mem.poke32(addr + 'h00, {11'd0, desc.sinc, desc.cplx_en, desc.bmode_en, desc.last, desc.first, desc.acq_num});
    mem.poke32(addr + 'h04, {desc.sound_speed, desc.angle});
    mem.poke32(addr + 'h08, {desc.demod, 5'd0, desc.rec_len});
    mem.poke32(addr + 'h0C, {5'd0, desc.band_hi, 5'd0, desc.band_lo});
    mem.poke64(addr + 'h10, desc.ch_mask);
    mem.poke64(addr + 'h18, {48'd0, desc.time_offset});
    for (int b = 0; b < 5; b++) begin
      int offset = 'h20 + 16 * b;
      mem.poke64(addr + addr_t'(offset), desc.buf_addr[b]);
      mem.poke64(addr + addr_t'(offset) + 8, {32'd0, desc.buf_size[b]});
    end
    mem.poke64(addr + 'h70, 64'd0);
  endfunction

  static function int axial_size(int len);
    int size = REC_LEN_MIN;
    while (size < len) size *= 2;
    return size;
  endfunction

  // ---------------------------------------------------------------------------
  // Buffers of a job
  // ---------------------------------------------------------------------------
  function bit buffer_used(desc_t desc, int b);
    case (b)
      BUF_SCRATCH_A, BUF_SCRATCH_B: return 1'b1;
      BUF_ACCUM: return compound_en && !(desc.first && desc.last);
      BUF_BMODE: return compound_en && desc.bmode_en && desc.last;
      BUF_CPLX:  return desc.cplx_en && (desc.last || !compound_en);
      default:   return 1'b0;
    endcase
  endfunction

  function longint buffer_need(int n, int band_bins, int b);
    case (b)
      BUF_SCRATCH_A: return 512 * longint'(n);
      BUF_SCRATCH_B: return 512 * longint'(band_bins);
      BUF_ACCUM: return 1024 * longint'(n);
      BUF_BMODE: return 128 * longint'(n);
      default:   return 512 * longint'(n);
    endcase
  endfunction

  static function bit overlap(bit [63:0] base_a, bit [63:0] size_a, bit [63:0] base_b, bit [63:0] size_b);
    return base_a < base_b + size_b && base_b < base_a + size_a;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks in their specified order
  // ---------------------------------------------------------------------------
  function status_code_e check(desc_t desc);
    int     len = int'(desc.rec_len);
    int     n;
    int     channels = $countones(desc.ch_mask);
    longint limit = longint'(1) << AXI_ADDR_W;

    if (len < REC_LEN_MIN || len > (1 << fft_max_log2) || len % 16 != 0) return ST_ERR_LEN;
    n = axial_size(len);
    if (desc.angle > 5461 || desc.angle < -5461) return ST_ERR_ANGLE;
    if (desc.sound_speed < 1000 || desc.sound_speed > 2000) return ST_ERR_SPEED;
    if (longint'(pitch) * longint'(rate) < (longint'(desc.sound_speed) <<< 14) ||
        longint'(pitch) * longint'(rate) >= (longint'(desc.sound_speed) <<< 18))
      return ST_ERR_GEOMETRY;
    if (desc.demod == 0 || desc.demod >= 32768) return ST_ERR_DEMOD;
    if (int'(desc.band_lo) < -n || int'(desc.band_hi) > n - 1 || desc.band_lo > desc.band_hi ||
        desc.band_lo[4:0] != 5'd0 || desc.band_hi[4:0] != 5'h1F)
      return ST_ERR_BAND;
    if (channels < 2) return ST_ERR_MASK;
    for (int b = 0; b < 5; b++)
      if (buffer_used(desc, b) && (desc.buf_addr[b][11:0] != 0 || desc.buf_addr[b][63:40] != 0))
        return ST_ERR_ALIGN;
    for (int b = 0; b < 5; b++)
      if (buffer_used(desc, b) && (longint'(desc.buf_size[b]) < buffer_need(n, int'(desc.band_hi - desc.band_lo) + 1, b) ||
                                   longint'(desc.buf_addr[b]) + longint'(desc.buf_size[b]) > limit))
        return ST_ERR_SMALL;
    for (int b = 0; b < 5; b++) begin
      if (!buffer_used(desc, b)) continue;
      for (int o = b + 1; o < 5; o++)
        if (buffer_used(desc, o) && overlap(desc.buf_addr[b], 64'(desc.buf_size[b]), desc.buf_addr[o], 64'(desc.buf_size[o])))
          return ST_ERR_OVERLAP;
      if (overlap(desc.buf_addr[b], 64'(desc.buf_size[b]), 64'(desc_base), 64'(DESC_BYTES * desc_count)) ||
          overlap(desc.buf_addr[b], 64'(desc.buf_size[b]), 64'(ring_base), 64'(ring_bytes)) ||
          (ring_bytes == 0 && overlap(desc.buf_addr[b], 64'(desc.buf_size[b]), 64'(ring_base), 64'd1)))
        return ST_ERR_OVERLAP;
    end
    return ST_DONE;
  endfunction

  // ---------------------------------------------------------------------------
  // Pairing with a record and frames
  // ---------------------------------------------------------------------------
  // Pairing outcome that makes the job wait for its record
  localparam int PAIR_WAIT = 'hFF;

  /* verilator lint_off UNUSEDSIGNAL */
  int cnt_stale;
  bit frame_open;
  bit frame_failed;
  /* verilator lint_on UNUSEDSIGNAL */

  // Number x is older than y
  static function bit older(bit [15:0] x, bit [15:0] y);
    bit [15:0] gap = y - x;
    return gap >= 1 && gap <= 32767;
  endfunction

  static function void release_slot(rdg_acq_model acq, int slot);
    if (acq.state[slot] == SLOT_FILLING) acq.discard[slot] = 1'b1;
    else acq.state[slot] = SLOT_FREE;
    acq.used--;
    acq.oldest = (slot + 1) % acq.ring_slots;
  endfunction

  // Applies the pairing rules to the slot table of the acquisition model.
  // Every slot carries the record length in force for the model, which the
  // tests keep constant. A taken slot is released at once, because the
  // tests model the next job only after this one has ended.
  function int pair(rdg_acq_model acq, bit [15:0] num, int rec_len, output int slot);
    slot = -1;
    forever begin
      int oldest = acq.oldest;
      if (acq.used == 0) return older(num, 16'(acq.next_num)) ? int'(ST_ERR_NO_RECORD) : PAIR_WAIT;
      if (older(16'(acq.number[oldest]), num)) begin
        release_slot(acq, oldest);
        cnt_stale++;
        continue;
      end
      if (16'(acq.number[oldest]) != num) return int'(ST_ERR_NO_RECORD);
      if (acq.state[oldest] == SLOT_FILLING) return PAIR_WAIT;
      if (acq.state[oldest] == SLOT_DAMAGED) begin
        release_slot(acq, oldest);
        return int'(ST_ERR_DAMAGED);
      end
      release_slot(acq, oldest);
      if (rdg_acq_model::len_in_force(acq.acq_len) != rec_len) return int'(ST_ERR_REC_LEN);
      slot = oldest;
      return int'(ST_DONE);
    end
  endfunction

  // Outcome of one job before migration: the checks, then pairing, then the
  // frame rules. The order of the frame rules against the other two is not
  // stated, and the tests never combine them.
  function int outcome(rdg_acq_model acq, desc_t desc, output int slot);
    status_code_e code = check(desc);
    int           result;
    slot = -1;
    if (code != ST_DONE) begin
      end_job(desc, code);
      return int'(code);
    end
    result = pair(acq, desc.acq_num, int'(desc.rec_len), slot);
    if (result == PAIR_WAIT) return result;
    if (result == int'(ST_DONE) && ((!desc.first && !frame_open) || (!desc.first && frame_failed))) begin
      slot   = -1;
      result = int'(ST_ERR_FRAME);
    end
    end_job(desc, status_code_e'(result));
    return result;
  endfunction

  function void end_job(desc_t desc, status_code_e code);
    if (desc.first) begin
      frame_open   = 1'b1;
      frame_failed = 1'b0;
    end
    if (code != ST_DONE && frame_open) frame_failed = 1'b1;
    if (desc.last) frame_open = 1'b0;
  endfunction

  // Status word without the cycle count
  static function bit [31:0] status_low(status_code_e code, bit [2:0] pass, bit sat, bit [15:0] acq_num);
    return {acq_num, 4'd0, sat, pass, 8'(code)};
  endfunction

endclass
