// =============================================================================
// rdg_ddc_model_pkg.sv : reference model of AFE ingest and DDC
// =============================================================================

package rdg_ddc_model_pkg;

  // ---------------------------------------------------------------------------
  // Constants of the arithmetic document
  // ---------------------------------------------------------------------------
  localparam int LANES = 16;
  localparam int CHANNELS = 64;
  localparam int TAPS = 32;
  localparam int LEN_MIN = 64;
  localparam int LEN_MAX = 1024;
  localparam int DC_FRAC = 15;
  localparam int OUT_SHIFT = 13;

  // Output cycle minus pin cycle
  localparam int LAT_START = 9;
  localparam int LAT_BEAT = 10;
  localparam int LAT_ABORT = 10;
  localparam int LAT_END = 11;

  typedef logic [5:0] channel_t;

  typedef enum int {
    EV_START,
    EV_BEAT,
    EV_END,
    EV_ABORT
  } event_kind_e;

  // Flags in acq_flags_t order: restarted, overflow, bus_error, lost_sync, short_frame
  typedef struct {
    event_kind_e kind;
    longint      cycle;
    int          len;
    int          phase;
    int          index;
    int          re[LANES];
    int          im[LANES];
    bit [4:0]    flags;
  } event_t;

  // The class lives in the file of its package
  /* verilator lint_off DECLFILENAME */
  class ddc_model;

    // Port state
    bit     sync;
    int     phase;
    bit     pending;
    bit     pulse_prev;

    // Acquisition state
    bit     active;
    int     slot;
    int     len;
    int     blank;
    int     shift;
    bit     short_seen;
    int     coef          [    TAPS];
    longint dc            [CHANNELS];
    int     history       [CHANNELS] [$];

    // Expected output and counts
    event_t events        [       $];
    int     count_short;
    int     count_lost;
    int     count_dc_sat;
    int     count_ddc_sat;
    int     ovr           [CHANNELS];
    int     dc_sat        [CHANNELS];
    int     ddc_sat       [CHANNELS];
    int     records;
    int     aborts;
    int     beats;

    function new();
      reset();
      for (int c = 0; c < CHANNELS; c++) begin
        dc[c] = 0;
      end
    endfunction

    // Reset clears every state and forgets events not yet seen
    function void reset();
      sync       = 0;
      phase      = 0;
      pending    = 0;
      pulse_prev = 0;
      active     = 0;
      slot       = 0;
      short_seen = 0;
      events.delete();
      clear_counts();
      for (int c = 0; c < CHANNELS; c++) begin
        dc[c] = 0;
        history[c].delete();
      end
    endfunction

    function void clear_counts();
      count_short   = 0;
      count_lost    = 0;
      count_dc_sat  = 0;
      count_ddc_sat = 0;
      for (int c = 0; c < CHANNELS; c++) begin
        ovr[c]     = 0;
        dc_sat[c]  = 0;
        ddc_sat[c] = 0;
      end
    endfunction

    static function int legal_len(int value);
      if (value < LEN_MIN) return LEN_MIN;
      if (value > LEN_MAX) return LEN_MAX;
      return value - (value % 16);
    endfunction

    static function int saturate(longint value, int bits, output bit clipped);
      longint hi = (64'sd1 <<< (bits - 1)) - 1;
      longint lo = -(64'sd1 <<< (bits - 1));
      clipped = 1'b1;
      if (value > hi) return int'(hi);
      if (value < lo) return int'(lo);
      clipped = 1'b0;
      return int'(value);
    endfunction

    // -------------------------------------------------------------------------
    // One cycle of the port, as the pins carry it in cycle `cycle`
    // -------------------------------------------------------------------------
    function void step(longint cycle, bit frame, bit start, int data[LANES], bit ovr_bits[LANES],
                       bit acq_en, int cfg_len, int cfg_blank, int cfg_shift, int cfg_coef[TAPS]);
      bit lost;
      bit short_frame;
      bit in_sync;
      bit pulse_ok;
      bit pulse_bad;
      bit begin_now;
      bit abort_now;

      lost        = sync && !frame && (phase == 3);
      short_frame = sync && frame && (phase != 3);
      in_sync     = frame || (sync && !lost);
      pulse_ok    = start && acq_en && in_sync;
      pulse_bad   = start && acq_en && !in_sync;

      if (lost || pulse_bad) count_lost++;
      if (short_frame) count_short++;

      begin_now = pending && frame && !pulse_ok && !pulse_prev && !active;
      abort_now = active && (lost || pulse_ok);
      if (active && short_frame) short_seen = 1;

      if (abort_now) begin
        event_t ev;
        ev       = '{default: 0, kind: EV_ABORT, cycle: cycle};
        ev.flags = {pulse_ok, 1'b0, 1'b0, lost, short_seen};
        events.push_back(ev);
        active = 0;
        aborts++;
      end else if (begin_now) begin
        event_t ev;
        len        = legal_len(cfg_len);
        blank      = cfg_blank;
        shift      = cfg_shift;
        coef       = cfg_coef;
        short_seen = 0;
        slot       = 0;
        active     = 1;
        for (int c = 0; c < CHANNELS; c++) history[c].delete();
        ev = '{default: 0, kind: EV_START, cycle: cycle, len: len};
        events.push_back(ev);
      end

      if (active) take_slot(cycle, data, ovr_bits);

      pending    = (pending || pulse_ok) && !begin_now && !lost;
      pulse_prev = pulse_ok;
      phase      = frame ? 0 : (phase + 1) % 4;
      sync       = in_sync;
    endfunction

    // -------------------------------------------------------------------------
    // Blanking, DC tracking and the FIR output of a slot
    // -------------------------------------------------------------------------
    function void take_slot(longint cycle, int data[LANES], bit ovr_bits[LANES]);
      int n = slot / 4;
      int p = slot % 4;

      for (int l = 0; l < LANES; l++) begin
        channel_t ch = channel_t'(4 * l + p);
        int       e;
        longint   estimate;
        bit       clipped;
        if (n < blank) begin
          e = 0;
        end else begin
          estimate = (dc[ch] + (64'sd1 <<< (DC_FRAC - 1))) >>> DC_FRAC;
          e = saturate(longint'(data[l]) - estimate, 14, clipped);
          if (clipped) begin
            dc_sat[ch]++;
            count_dc_sat++;
          end
          dc[ch] = dc[ch] + (((longint'(data[l]) <<< DC_FRAC) - dc[ch]) >>> shift);
          if (ovr_bits[l]) ovr[ch]++;
        end
        history[ch].push_back(e);
      end

      if (n % 4 == 3) begin
        event_t ev;
        ev = '{default: 0, kind: EV_BEAT, cycle: cycle, phase: p, index: n / 4};
        for (int l = 0; l < LANES; l++) begin
          channel_t ch = channel_t'(4 * l + p);
          fir_output(ch, n / 4, ev.re[l], ev.im[l]);
        end
        events.push_back(ev);
        beats++;
      end

      slot++;
      if (slot == 16 * len) begin
        event_t ev;
        ev       = '{default: 0, kind: EV_END, cycle: cycle};
        ev.flags = {4'b0, short_seen};
        events.push_back(ev);
        active = 0;
        records++;
      end
    endfunction

    // Direct form of the mixed and filtered output m of one channel
    function void fir_output(channel_t ch, int m, output int re, output int im);
      longint acc_re = 0;
      longint acc_im = 0;
      bit     clip_re;
      bit     clip_im;
      for (int k = 0; k < TAPS; k++) begin
        int     idx = 4 * m + 3 - k;
        longint product;
        if (idx < 0) continue;
        product = longint'(coef[k]) * longint'(history[ch][idx]);
        case (idx % 4)
          0: acc_re += product;
          1: acc_im -= product;
          2: acc_re -= product;
          default: acc_im += product;
        endcase
      end
      re = saturate((acc_re + (64'sd1 <<< (OUT_SHIFT - 1))) >>> OUT_SHIFT, 16, clip_re);
      im = saturate((acc_im + (64'sd1 <<< (OUT_SHIFT - 1))) >>> OUT_SHIFT, 16, clip_im);
      if (clip_re || clip_im) ddc_sat[ch]++;
      count_ddc_sat += int'(clip_re) + int'(clip_im);
    endfunction

  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
