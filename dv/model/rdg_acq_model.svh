// =============================================================================
// rdg_acq_model.svh : acquisition path, raw ring and slot table model
// =============================================================================

typedef class rdg_health_model;

class rdg_acq_model;

  typedef bit [AXI_ADDR_W-1:0] addr_t;

  // ---------------------------------------------------------------------------
  // Configuration (shadowed at the start)
  // ---------------------------------------------------------------------------
  addr_t           ring_base;
  addr_t           ring_stride;
  int              ring_slots;
  int              acq_len     = REC_LEN_MIN;
  int              acq_blank;
  int              dc_shift    = 8;
  shortint         fir_coef[FIR_TAPS];

  // Health registers in force, and those of earlier acquisitions of the
  // replay where they differ, by acquisition index
  rdg_health_model::params_t health;
  rdg_health_model::params_t health_of[int];

  // ---------------------------------------------------------------------------
  // Slot table
  // ---------------------------------------------------------------------------
  // Read by the tests through the class handle, which the usage check does not follow
  /* verilator lint_off UNUSEDSIGNAL */
  slot_state_e     state  [MAX_SLOTS];
  int              number [MAX_SLOTS];
  int              newest;
  int              oldest;
  int              used;
  int              next_num;
  bit              discard[MAX_SLOTS];

  // Counters
  int              cnt_done;
  int              cnt_drop;
  int              cnt_damaged;
  int              cnt_short_frame;
  int              cnt_lost_sync;
  bit [NUM_IRQ-1:0] irq;
  /* verilator lint_on UNUSEDSIGNAL */


  function new();
    reset();
  endfunction

  function void reset();
    foreach (state[i]) begin
      state[i]   = SLOT_FREE;
      number[i]  = 0;
      discard[i] = 1'b0;
    end
    newest          = 0;
    oldest          = 0;
    used            = 0;
    next_num        = 0;
    cnt_done        = 0;
    cnt_drop        = 0;
    cnt_damaged     = 0;
    cnt_short_frame = 0;
    cnt_lost_sync   = 0;
    irq             = '0;
    ring_base       = '0;
    ring_stride     = '0;
    ring_slots      = 0;
    acq_len         = REC_LEN_MIN;
    acq_blank       = 0;
    dc_shift        = 8;
    foreach (fir_coef[k]) fir_coef[k] = 0;
    health = rdg_health_model::reset_params();
    health_of.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Ring geometry
  // ---------------------------------------------------------------------------
  function addr_t slot_addr(int slot);
    return ring_base + addr_t'(slot) * ring_stride;
  endfunction

  // Element (channel, m) of the record in the tile format
  function addr_t element_addr(int slot, int channel, int m);
    int tile = (channel / TILE_DIM) * (acq_len / TILE_DIM) + m / TILE_DIM;
    int offset = SLOT_HDR_BYTES + tile * TILE_BYTES + 64 * (channel % TILE_DIM) + 4 * (m % TILE_DIM);
    return slot_addr(slot) + addr_t'(offset);
  endfunction

  function int slot_state_word();
    int word = 0;
    for (int s = 0; s < MAX_SLOTS; s++) word |= int'(state[s]) << (2 * s);
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Start, drop and outcome
  // ---------------------------------------------------------------------------
  // Returns the slot taken, or -1 for a dropped acquisition
  // A new slot count, which the lock allows only with every slot FREE,
  // moves both pointers to slot 0
  function void change_ring_slots(int slots);
    ring_slots = slots;
    newest     = 0;
    oldest     = 0;
  endfunction

  function int start();
    int slot;
    int taken = next_num;
    next_num = (next_num + 1) % (1 << ACQ_NUM_W);
    if (ring_slots == 0 || state[newest] != SLOT_FREE) begin
      cnt_drop++;
      irq[IRQ_ACQ_DROP] = 1'b1;
      return -1;
    end
    slot          = newest;
    state[slot]   = SLOT_FILLING;
    number[slot]  = taken;
    discard[slot] = 1'b0;
    newest        = (newest + 1) % ring_slots;
    used++;
    return slot;
  endfunction

  function void finish(int slot, bit good);
    if (slot < 0) return;

    // A slot released while FILLING is freed, and only a damaged outcome counts
    if (discard[slot]) begin
      state[slot]   = SLOT_FREE;
      discard[slot] = 1'b0;
      if (!good) begin
        cnt_damaged++;
        irq[IRQ_ACQ_DAMAGED] = 1'b1;
      end
      return;
    end

    if (good) begin
      state[slot] = SLOT_FILLED;
      cnt_done++;
      irq[IRQ_ACQ_DONE] = 1'b1;
    end else begin
      state[slot] = SLOT_DAMAGED;
      cnt_damaged++;
      irq[IRQ_ACQ_DAMAGED] = 1'b1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // AFE ingest and DDC
  // ---------------------------------------------------------------------------
  typedef struct {
    longint                  begin_cycle;
    bit                      complete;
    bit [4:0]                flags;
    int                      len;
    int                      slots;
    cplx16_t                 record[NUM_CH][$];
    int unsigned             ovr[NUM_CH];
    int unsigned             impulses[NUM_CH];
    rdg_health_model::marks_t marks;
  } acq_result_t;

  typedef struct {
    logic signed [ADC_W-1:0] data[AFE_LANES];
    bit                      ovr[AFE_LANES];
    bit                      strobe;
    bit                      start;
  } port_cycle_t;

  // Front-end counters since the last reset
  int              cnt_dc_sat;
  int              cnt_ddc_sat;
  int unsigned     ch_ovr    [NUM_CH];
  int unsigned     ch_dc_sat [NUM_CH];
  int unsigned     ch_ddc_sat[NUM_CH];
  int unsigned     ch_impulse[NUM_CH];
  longint          dc_state  [NUM_CH];

  // Marks of every acquisition of the last replay, by acquisition index
  rdg_health_model::marks_t marks_of[$];

  static function int len_in_force(int written);
    if (written < REC_LEN_MIN) return REC_LEN_MIN;
    if (written > REC_LEN_MAX) return REC_LEN_MAX;
    return written & ~15;
  endfunction

  static function void expand(afe_instant_t instants[$], ref port_cycle_t cycles[$]);
    port_cycle_t pc;
    cycles.delete();
    foreach (instants[i]) begin
      for (int phase = 0; phase < instants[i].frame_cycles; phase++) begin
        for (int lane = 0; lane < AFE_LANES; lane++) begin
          pc.data[lane] = instants[i].sample[AFE_PHASES*lane+phase];
          pc.ovr[lane]  = instants[i].ovr[AFE_PHASES*lane+phase];
        end
        pc.strobe = (phase == 0) && instants[i].strobe;
        pc.start  = (phase == instants[i].start_phase);
        cycles.push_back(pc);
      end
    end
  endfunction

  // One DC-corrected sample; returns e and updates the channel state
  function int dc_correct(bit [CH_W-1:0] channel, int x, int shift, ref bit saturated);
    longint d  = dc_state[channel];
    longint dc = (d + (64'sd1 <<< 14)) >>> 15;
    longint v  = longint'(x) - dc;
    longint e  = v > 8191 ? 8191 : (v < -8192 ? -8192 : v);
    saturated = (v != e);
    dc_state[channel] = d + (((longint'(x) <<< 15) - d) >>> shift);
    return int'(e);
  endfunction

  // Decimating FIR of one channel over its corrected samples
  function void fir(bit [CH_W-1:0] channel, int e[$], int len, int delivered_m, ref cplx16_t out[$]);
    out.delete();
    for (int m = 0; m < len; m++) begin
      longint acc_re = 0;
      longint acc_im = 0;
      longint y_re;
      longint y_im;
      cplx16_t sample;
      int saturated = 0;
      for (int k = 0; k < FIR_TAPS; k++) begin
        int n = 4 * m + 3 - k;
        longint value;
        if (n < 0 || n >= e.size()) continue;
        value = longint'(e[n]) * longint'(fir_coef[k]);
        case (n % 4)
          0: acc_re += value;
          1: acc_im -= value;
          2: acc_re -= value;
          default: acc_im += value;
        endcase
      end
      y_re = (acc_re + 4096) >>> 13;
      y_im = (acc_im + 4096) >>> 13;
      if (y_re > 32767 || y_re < -32768) saturated++;
      if (y_im > 32767 || y_im < -32768) saturated++;
      sample.re = 16'(y_re > 32767 ? 32767 : (y_re < -32768 ? -32768 : y_re));
      sample.im = 16'(y_im > 32767 ? 32767 : (y_im < -32768 ? -32768 : y_im));
      if (m < delivered_m && saturated > 0) begin
        cnt_ddc_sat += saturated;
        ch_ddc_sat[channel]++;
      end
      out.push_back(sample);
    end
  endfunction

  // Runs ingest and DDC over the port cycles since the last reset, with
  // ACQ_EN set throughout, and returns every acquisition that began.
  function void run_front(afe_instant_t instants[$], ref acq_result_t results[$]);
    port_cycle_t cycles[$];
    bit          sync = 1'b0;
    int          prev_phase = 0;
    bit          pending = 1'b0;
    longint      last_pulse = -10;
    bit          active = 1'b0;
    bit          short_seen = 1'b0;
    int          slot = 0;
    int          len = 0;
    int          e_seq[NUM_CH][$];
    acq_result_t current;

    expand(instants, cycles);
    results.delete();
    cnt_short_frame = 0;
    cnt_lost_sync   = 0;
    cnt_dc_sat      = 0;
    cnt_ddc_sat     = 0;
    foreach (dc_state[ch]) begin
      dc_state[ch]   = 0;
      ch_ovr[ch]     = 0;
      ch_dc_sat[ch]  = 0;
      ch_ddc_sat[ch] = 0;
      ch_impulse[ch] = 0;
    end
    marks_of.delete();

    foreach (cycles[i]) begin
      bit valid = 1'b0;
      bit short_frame = 1'b0;
      bit lost = 1'b0;
      bit restart = 1'b0;
      int phase = 0;

      // Frame alignment
      if (!sync) begin
        if (cycles[i].strobe) begin
          sync  = 1'b1;
          valid = 1'b1;
        end
      end else if (cycles[i].strobe) begin
        valid       = 1'b1;
        short_frame = (prev_phase != 3);
      end else if (prev_phase == 3) begin
        lost = 1'b1;
        sync = 1'b0;
      end else begin
        valid = 1'b1;
        phase = prev_phase + 1;
      end
      if (valid) prev_phase = phase;
      if (short_frame) cnt_short_frame++;

      // Start pulses
      if (cycles[i].start) begin
        if (!valid) lost = 1'b1;
        else begin
          restart    = active;
          pending    = 1'b1;
          last_pulse = longint'(i);
        end
      end
      if (lost) begin
        cnt_lost_sync++;
        pending = 1'b0;
      end

      // End of an acquisition in progress
      if (active && (lost || restart)) begin
        current.complete = 1'b0;
        current.flags    = {restart, 1'b0, 1'b0, lost, short_seen};
        current.slots    = slot;
        results.push_back(current);
        active = 1'b0;
      end else if (active && short_frame) begin
        short_seen = 1'b1;
      end

      // Begin
      if (pending && valid && phase == 0 && longint'(i) - last_pulse >= 2) begin
        pending           = 1'b0;
        active            = 1'b1;
        short_seen        = 1'b0;
        slot              = 0;
        len               = len_in_force(acq_len);
        current.begin_cycle = longint'(i);
        current.len       = len;
        current.complete  = 1'b0;
        current.flags     = '0;
        foreach (current.ovr[ch]) current.ovr[ch] = 0;
        foreach (e_seq[ch]) e_seq[ch].delete();
      end

      // Slot
      if (active) begin
        int p = slot % AFE_PHASES;
        int n = slot / AFE_PHASES;
        for (int lane = 0; lane < AFE_LANES; lane++) begin
          bit [CH_W-1:0] ch = CH_W'(AFE_PHASES * lane + p);
          if (n < acq_blank) e_seq[ch].push_back(0);
          else begin
            bit saturated;
            e_seq[ch].push_back(dc_correct(ch, int'(cycles[i].data[lane]), dc_shift, saturated));
            if (saturated) begin
              cnt_dc_sat++;
              ch_dc_sat[ch]++;
            end
            if (cycles[i].ovr[lane]) begin
              current.ovr[ch]++;
              ch_ovr[ch]++;
            end
          end
        end
        slot++;
        if (slot == 16 * len) begin
          current.complete = 1'b1;
          current.flags    = {4'd0, short_seen};
          current.slots    = slot;
          active           = 1'b0;
          results.push_back(current);
        end
      end

      // Impulses, filter and marks of every finished record
      if (!active && results.size() > 0 && results[$].record[0].size() == 0 &&
          results[$].begin_cycle == current.begin_cycle) begin
        int delivered_m = results[$].slots / 16;
        rdg_health_model::params_t params = health;
        if (health_of.exists(results.size() - 1)) params = health_of[results.size()-1];
        for (int ch = 0; ch < NUM_CH; ch++) begin
          cplx16_t out[$];
          results[$].impulses[ch] = 0;
          if (rdg_health_model::BUILT)
            results[$].impulses[ch] = rdg_health_model::replace_impulses(e_seq[ch], acq_blank,
                                                                         results[$].len, params.threshold);
          ch_impulse[ch] += results[$].impulses[ch];
          fir(CH_W'(ch), e_seq[ch], results[$].len, delivered_m, out);
          results[$].record[ch] = out;
        end
        results[$].marks.valid = 1'b0;
        if (rdg_health_model::BUILT && results[$].complete)
          results[$].marks = rdg_health_model::mark(results[$].record, results[$].len, results[$].ovr, params);
        marks_of.push_back(results[$].marks);
      end
    end
    if (cnt_short_frame + cnt_lost_sync > 0) irq[IRQ_AFE_SYNC] = 1'b1;
    if (cnt_dc_sat + cnt_ddc_sat > 0) irq[IRQ_SAT] = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected memory image
  // ---------------------------------------------------------------------------
  function void expect_header(rdg_scoreboard sb, int slot, bit [15:0] num, bit [4:0] flags,
                              int unsigned ovr_count[NUM_CH]);
    addr_t base = slot_addr(slot);
    for (int w = 0; w < SLOT_HDR_BYTES / 4; w++) begin
      int offset = 4 * w;
      sb.expect_word(base + addr_t'(offset), 32'd0);
    end
    sb.expect_word(base, {5'd0, 11'(acq_len), num});
    sb.expect_word(base + 4, {27'd0, flags});
    for (int w = 0; w < NUM_CH / 2; w++) begin
      bit [15:0] low  = 16'(ovr_count[2*w] > 65535 ? 65535 : ovr_count[2*w]);
      bit [15:0] high = 16'(ovr_count[2*w+1] > 65535 ? 65535 : ovr_count[2*w+1]);
      int offset = 4 * (72 + w);
      sb.expect_word(base + addr_t'(offset), {high, low});
    end
    if (int'(num) < marks_of.size() && marks_of[num].valid) rdg_health_model::expect_words(sb, base, marks_of[num]);
  endfunction

  function void expect_record(rdg_scoreboard sb, int slot, cplx16_t record[NUM_CH][$]);
    for (int ch = 0; ch < NUM_CH; ch++)
      for (int m = 0; m < acq_len; m++) sb.expect_word(element_addr(slot, ch, m), record[ch][m]);
  endfunction

  // Every byte of a slot, for tests that expect nothing written there
  function addr_t slot_limit(int slot);
    int bytes = SLOT_HDR_BYTES + acq_len * NUM_CH * 4;
    return slot_addr(slot) + addr_t'(bytes);
  endfunction

endclass
