// =============================================================================
// rdg_job_item.svh : constrained-random job descriptor
// =============================================================================

class rdg_job_item;

  typedef bit [AXI_ADDR_W-1:0] addr_t;

  typedef enum int {
    FAULT_NONE,
    FAULT_LEN,
    FAULT_ANGLE,
    FAULT_SPEED,
    FAULT_DEMOD,
    FAULT_BAND,
    FAULT_MASK,
    FAULT_ALIGN,
    FAULT_SMALL,
    FAULT_OVERLAP,
    FAULT_REC_LEN
  } fault_e;

  typedef enum int {
    MASK_ALL,
    MASK_RANDOM,
    MASK_TWO,
    MASK_NONE,
    MASK_ONE
  } mask_e;

  typedef enum int {
    PLACE_APART,
    PLACE_ADJACENT,
    PLACE_TOP
  } place_e;

  localparam int NUM_BUFS = 5;
  localparam int BUF_ACCUM = 2;

  // ---------------------------------------------------------------------------
  // Context, set by the test before each randomize()
  // ---------------------------------------------------------------------------
  int      fft_max_log2 = 10;
  bit      compound_en  = 1'b1;
  int      record_len   = 64;
  int      fault_pct    = 15;
  bit      grid_2n;
  bit      new_fields;
  bit      allow_top;
  bit      junk_unused;
  bit      allow_no_output;
  bit      first;
  bit      last;
  addr_t   region_base;
  addr_t   desc_base;
  addr_t   desc_bytes;
  addr_t   ring_base;
  addr_t   ring_bytes;

  // ---------------------------------------------------------------------------
  // Fields
  // ---------------------------------------------------------------------------
  rand fault_e           fault;
  rand bit               bmode_en;
  rand bit               cplx_en;
  rand bit               sinc;
  rand bit signed [15:0] angle;
  rand bit [15:0]        sound_speed;
  rand int               rec_len;
  rand int               desc_n;
  rand bit [15:0]        demod;
  rand int               band_lo;
  rand int               band_hi;
  rand int               lo32;
  rand int               hi32;
  rand bit signed [15:0] time_offset;
  rand mask_e            mask_kind;
  rand bit [63:0]        mask_bits;
  rand place_e           placement;
  rand int unsigned      gap  [NUM_BUFS];
  rand int unsigned      slack[NUM_BUFS];
  rand int unsigned      pick;
  rand bit [11:0]        misalign;

  // Set in post_randomize
  bit [63:0]             ch_mask;
  bit [63:0]             buf_addr[NUM_BUFS];
  bit [31:0]             buf_size[NUM_BUFS];
  bit                    used    [NUM_BUFS];

  // ---------------------------------------------------------------------------
  // Constraints
  // ---------------------------------------------------------------------------
  constraint c_fault {
    fault dist {
      FAULT_NONE := 100 - fault_pct,
      [FAULT_LEN : FAULT_REC_LEN] :/ fault_pct
    };
  }

  constraint c_len {
    rec_len inside {[0 : 2047]};
    if (fault == FAULT_LEN) {
      rec_len < REC_LEN_MIN || rec_len > (1 << fft_max_log2) || rec_len % 16 != 0;
    } else if (fault == FAULT_REC_LEN) {
      rec_len != record_len;
      rec_len % 16 == 0;
      rec_len inside {[REC_LEN_MIN : (1 << fft_max_log2)]};
    } else {
      rec_len == record_len;
    }
    desc_n inside {64, 128, 256, 512, 1024};
    if (fault != FAULT_LEN) {
      desc_n >= rec_len;
      desc_n == 64 || desc_n < 2 * rec_len;
    }
  }

  constraint c_angle {
    if (fault == FAULT_ANGLE) {
      angle dist {[-32768 : -5462] :/ 1, [5462 : 32767] :/ 1, -5462 := 1, 5462 := 1};
    } else {
      angle dist {0 := 10, -5461 := 5, 5461 := 5, [-5460 : 5460] :/ 80};
    }
  }

  constraint c_speed {
    if (fault == FAULT_SPEED) {
      sound_speed dist {[0 : 998] :/ 1, 999 := 1, 2001 := 1, [2002 : 65535] :/ 1};
    } else {
      sound_speed dist {1540 := 30, 1000 := 5, 2000 := 5, [1001 : 1999] :/ 60};
    }
  }

  constraint c_demod {
    if (fault == FAULT_DEMOD) {
      demod dist {0 := 1, 32768 := 1, [32769 : 65535] :/ 1};
    } else {
      demod dist {16384 := 40, 1 := 2, 32767 := 2, [2 : 32766] :/ 56};
    }
  }

  // A legal window is legal under the N-grid rule and the 2N-grid rule alike
  // unless grid_2n widens it to the 2N grid
  constraint c_band {
    if (fault == FAULT_BAND) {
      band_lo inside {[-1024 : 1023]};
      band_hi inside {[-1024 : 1023]};
      band_lo > band_hi || band_lo < -desc_n || band_hi > desc_n - 1 ||
        (grid_2n && ((band_lo + 2048) % 32 != 0 || (band_hi + 2049) % 32 != 0));
    } else {
      lo32 inside {[-32 : 32]};
      hi32 inside {[-32 : 32]};
      band_lo == 32 * lo32;
      band_hi == 32 * hi32 - 1;
      lo32 < hi32;
      if (grid_2n) {
        band_lo >= -desc_n;
        band_hi <= desc_n - 1;
      } else {
        band_lo >= -desc_n / 2;
        band_hi <= desc_n / 2 - 1;
      }
    }
  }

  constraint c_new_fields {
    if (!new_fields) {
      sinc == 1'b0;
      time_offset == 0;
    } else {
      time_offset dist {0 := 30, [-64 : 1024] :/ 50, [-32768 : 32767] :/ 20};
    }
  }

  constraint c_mask {
    if (fault == FAULT_MASK) {
      mask_kind inside {MASK_NONE, MASK_ONE};
    } else {
      mask_kind dist {MASK_ALL := 50, MASK_RANDOM := 35, MASK_TWO := 15};
    }
  }

  constraint c_options {
    bmode_en dist {1 := 7, 0 := 3};
    cplx_en dist {1 := 5, 0 := 5};
  }

  constraint c_place {
    placement dist {PLACE_APART := 60, PLACE_ADJACENT := 40, PLACE_TOP := (allow_top ? 100 : 0)};
    foreach (gap[b]) gap[b] inside {[0 : 64]};
    foreach (slack[b]) slack[b] dist {0 := 5, [1 : 8191] :/ 5};
  }

  // ---------------------------------------------------------------------------
  // Buffers and payload
  // ---------------------------------------------------------------------------
  function bit buffer_used(int b);
    case (b)
      0, 1:      return 1'b1;
      BUF_ACCUM: return compound_en && !(first && last);
      3:         return compound_en && bmode_en && last;
      default:   return cplx_en && (last || !compound_en);
    endcase
  endfunction

  // SCRATCH_B holds M2 of B rows, or N rows before the 2N grid
  function longint buffer_need(int b);
    longint n = longint'(desc_n);
    case (b)
      0:         return 512 * n;
      1:         return grid_2n ? 512 * longint'(band_hi - band_lo + 1) : 512 * n;
      BUF_ACCUM: return 1024 * n;
      3:         return 128 * n;
      default:   return 512 * n;
    endcase
  endfunction

  static function addr_t align_up(addr_t value);
    return (value + addr_t'(4095)) & ~addr_t'(4095);
  endfunction

  function void place_buffers();
    int    order[$];
    addr_t cursor = region_base;
    int    count;
    for (int b = 0; b < NUM_BUFS; b++) begin
      used[b] = buffer_used(b);
      if (used[b]) order.push_back(b);
    end
    order.shuffle();
    count = order.size();

    // Used buffers in a random order, apart or back to back
    foreach (order[i]) begin
      int b = order[i];
      if (placement == PLACE_APART) cursor += addr_t'(gap[b]) * addr_t'(4096);
      buf_addr[b] = 64'(cursor);
      buf_size[b] = 32'(buffer_need(b) + longint'(slack[b]));
      cursor = align_up(cursor + addr_t'(buf_size[b]));
    end

    // The top placement ends the used buffer of the highest number, an
    // image or accumulator where there is one, exactly at 2^40
    if (placement == PLACE_TOP) begin
      int b = order.max()[0];
      buf_size[b] = 32'(buffer_need(b));
      buf_addr[b] = (64'd1 << AXI_ADDR_W) - 64'(align_up(addr_t'(buf_size[b])));
      buf_size[b] = 32'(align_up(addr_t'(buf_size[b])));
    end

    // Unused buffers carry any value, or with junk_unused 0 an aligned one
    for (int b = 0; b < NUM_BUFS; b++) begin
      if (used[b]) continue;
      if (junk_unused) buf_addr[b] = {misalign[3:0] == 0 ? 24'd0 : 24'(slack[b]), 40'(gap[b]) << 12 | 40'(misalign)};
      else buf_addr[b] = 64'(region_base) + 64'h80_0000 + (64'(gap[b]) << 12);
      buf_size[b] = slack[b];
    end

    // One fault in a used buffer
    begin
      int b = order[pick % count];
      int o = order[(pick / 8 + 1 + pick % count) % count];
      case (fault)
        FAULT_ALIGN:
        if (pick % 3 == 0) buf_addr[b][63:40] = 24'(1 + slack[b] % 255);
        else buf_addr[b][11:0] = (misalign == 0) ? 12'h800 : misalign;
        FAULT_SMALL:
        if (pick % 3 == 0) buf_addr[b] = (64'd1 << AXI_ADDR_W) - 64'(align_up(addr_t'(buf_size[b]))) + 64'h1000;
        else buf_size[b] = 32'(buffer_need(b) - 1 - longint'(slack[b]) % buffer_need(b));
        FAULT_OVERLAP:
        case (pick % 3)
          0: buf_addr[b] = (count > 1) ? buf_addr[o] + 64'(align_up(addr_t'(slack[b]) % addr_t'(buf_size[o])))
                                       : 64'(desc_base);
          1: buf_addr[b] = 64'(desc_base) & ~64'hFFF;
          default: buf_addr[b] = 64'(ring_base) + 64'(align_up(addr_t'(slack[b]) % ring_bytes)) & ~64'hFFF;
        endcase
        default: ;
      endcase
    end
  endfunction

  function void make_mask();
    case (mask_kind)
      MASK_ALL:  ch_mask = '1;
      MASK_NONE: ch_mask = '0;
      MASK_ONE:  ch_mask = 64'd1 << mask_bits[5:0];
      MASK_TWO: begin
        ch_mask = 64'd1 << mask_bits[5:0];
        ch_mask |= 64'd1 << ((int'(mask_bits[5:0]) + 1 + int'(mask_bits[11:6]) % 63) % 64);
      end
      default: begin
        ch_mask = mask_bits;
        if ($countones(ch_mask) < 2) ch_mask |= 64'h8000_0000_0000_0001;
      end
    endcase
  endfunction

  // A job that writes nothing in pass 4 is left out unless allowed. This is
  // not a constraint, because Verilator fixes the bucket of every dist before
  // it solves and a dist then conflicts with it.
  function void post_randomize();
    if (!allow_no_output && compound_en && last && !bmode_en && !cplx_en) bmode_en = 1'b1;
    if (allow_no_output && pick % 2 == 0) begin
      bmode_en = 1'b0;
      cplx_en  = 1'b0;
    end
    if (!allow_no_output && !compound_en) cplx_en = 1'b1;
    make_mask();
    place_buffers();
  endfunction

  function string describe();
    return $sformatf("%s L %0d angle %0d c %0d demod %0d band %0d..%0d mask %h first %0b last %0b bmode %0b cplx %0b %s",
                     fault.name(), rec_len, angle, sound_speed, demod, band_lo, band_hi, ch_mask, first, last,
                     bmode_en, cplx_en, placement.name());
  endfunction

endclass
