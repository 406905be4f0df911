// =============================================================================
// rdg_regs_tb_pkg.sv : APB driver and register file model
// =============================================================================

package rdg_regs_tb_pkg;

  import rdg_pkg::*;
  import rdg_reg_pkg::*;

  // The map is shared with other tests, which use other constants
  /* verilator lint_off UNUSEDPARAM */
  `include "rdg_regs_map.svh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int MAX_ERRORS = 20;

  // ---------------------------------------------------------------------------
  // One clock cycle as seen at the ports
  // ---------------------------------------------------------------------------
  typedef struct {
    logic         rst_n;
    logic         psel;
    logic         penable;
    logic         pwrite;
    logic [11:0]  paddr;
    logic [31:0]  pwdata;
    logic [3:0]   pstrb;
    logic         pready;
    logic [31:0]  prdata;
    logic         pslverr;
    logic         acq_start;
    logic         slot_start;
    logic         frame_start;
    reg_events_t  events;
    sat_counts_t  sat;
    chan_events_t chan;
    reg_status_t  status;
    acq_cfg_t     acq_cfg;
    ring_cfg_t    ring_cfg;
    desc_cfg_t    desc_cfg;
    det_cfg_t     det_cfg;
    geom_cfg_t    geom_cfg;
    fft_sched_t   fft_sched;
    logic         abort;
    logic         seq_restart;
    logic         irq;
  } regs_sample_t;

  // ---------------------------------------------------------------------------
  // APB driver
  // ---------------------------------------------------------------------------
  // Both classes live in this package. The events are waited on by tests, and
  // read and write drop the outputs that only the model checks.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  class rdg_apb_driver;
    virtual rdg_apb_if vif;
    int unsigned       idle_max;
    event              setup_started;
    event              access_started;
    int unsigned       transfers;

    function new(virtual rdg_apb_if bus);
      vif           = bus;
      this.idle_max = 0;
    endfunction

    // Called at a rising edge; returns at the edge that ends the transfer
    task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic slverr,
                            output bit aborted);
      aborted = 1'b0;
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= write ? wdata : 32'($urandom);
      vif.pstrb   <= write ? strb : 4'b0000;
      vif.pprot   <= 3'($urandom);
      ->setup_started;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      ->access_started;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          aborted = 1'b1;
          break;
        end
        if (vif.pready) break;
      end
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      transfers++;
      if (idle_max > 0) begin
        repeat ($urandom_range(idle_max, 0)) @(posedge vif.clk);
      end
    endtask

    task automatic write(input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb = 4'hF);
      logic [31:0] rdata;
      logic        slverr;
      bit          aborted;
      transfer(1'b1, addr, data, strb, rdata, slverr, aborted);
    endtask

    task automatic read(input logic [11:0] addr, output logic [31:0] data);
      logic slverr;
      bit   aborted;
      transfer(1'b0, addr, '0, '0, data, slverr, aborted);
    endtask
  endclass
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Register file model
  // ---------------------------------------------------------------------------
  // The model is written from the register map. It steps once per clock edge
  // on the sampled ports, checks every output and then updates its state.
  // Word and channel indices are int, of which only the low bits select.
  /* verilator lint_off UNUSEDSIGNAL */
  class rdg_regs_model;
    bit                  health_en;
    logic         [31:0] build_value;
    int                  errors;
    int                  index_of[int unsigned];

    // State
    logic         [31:0] live                      [RDG_NUM_WORDS];
    logic         [31:0] shadow                    [RDG_NUM_WORDS];
    logic         [ 8:0] irq_status;
    logic                irq_out;
    logic                held;
    logic         [31:0] rdata;
    logic                slverr;
    logic                abort;
    logic                restart;
    int                  acq_flight;
    logic         [31:0] gcnt                      [     NUM_GCNT];
    logic         [15:0] chcnt                     [    NUM_CHCNT] [NUM_CH];

    // Cases reached
    int unsigned         hit_reads;
    int unsigned         hit_writes;
    int unsigned         hit_slverr;
    int unsigned         hit_wait_state;
    int unsigned         hit_reset_in_access;
    int unsigned         hit_reset_in_setup;
    int unsigned         hit_first_cycle_access;
    int unsigned         hit_w1c_with_event;
    int unsigned         hit_clear_with_inc;
    int unsigned         hit_acq_load_with_write;
    int unsigned         hit_frame_load_with_write;
    int unsigned         hit_sixteen_lanes;
    int unsigned         hit_chcnt_full;
    int unsigned         hit_b2b;
    int unsigned         hit_ring_refused;
    int unsigned         hit_desc_refused;
    int unsigned         hit_value_refused;
    int unsigned         hit_ring_accepted;
    int unsigned         hit_desc_accepted;
    reg_events_t         late_events;
    sat_counts_t         late_sat;
    chan_events_t        late_chan;
    bit                  prev_rst_n;
    bit                  prev_done;

    function new(input logic [31:0] build, input bit with_health);
      build_value = build;
      health_en   = with_health;
      for (int unsigned w = 0; w < RDG_NUM_WORDS; w++) begin
        index_of[RDG_WORD_OFFSET[w]] = int'(w);
      end
      reset();
    endfunction

    function void reset();
      for (int w = 0; w < RDG_NUM_WORDS; w++) begin
        live[w]   = RDG_WORD_RESET[w] & RDG_WORD_RW_MASK[w];
        shadow[w] = live[w];
      end
      irq_status = '0;
      irq_out    = 1'b0;
      held       = 1'b0;
      rdata      = '0;
      slverr     = 1'b0;
      abort      = 1'b0;
      restart    = 1'b0;
      acq_flight = 0;
      foreach (gcnt[i]) gcnt[i] = '0;
      foreach (chcnt[k, c]) chcnt[k][c] = '0;
    endfunction

    function void fail(input string what);
      errors++;
      $error("model: %s", what);
      if (errors >= MAX_ERRORS) begin
        $display("TEST FAILED");
        $fatal(1, "model: too many mismatches");
      end
    endfunction

    // -------------------------------------------------------------------------
    // Lookups
    // -------------------------------------------------------------------------
    function int word_index(input logic [11:0] addr);
      if (addr[1:0] != 2'b00) return -1;
      if (!index_of.exists(int'(addr))) return -1;
      return index_of[int'(addr)];
    endfunction

    function logic [31:0] field(input int unsigned offset, input logic [31:0] mask,
                                input int unsigned shift, input bit from_shadow = 1'b0);
      int w;
      w = index_of[offset];
      return from_shadow ? (shadow[w] & mask) >> shift : (live[w] & mask) >> shift;
    endfunction

    // The ring is locked while acquisitions are enabled, begun, pending or
    // active, while a slot is not FREE and while the sequencer is busy
    function bit ring_locked(input regs_sample_t s);
      return field(RDG_CTRL_OFFSET, RDG_CTRL_ACQ_EN_MASK, 0) != 0 || acq_flight != 0 ||
          s.status.acq_pending || s.status.acq_active || s.status.slot_state != '0 ||
          s.status.seq_busy;
    endfunction

    function bit desc_locked(input regs_sample_t s);
      return s.status.seq_busy ||
          32'(s.status.desc_head) != field(RDG_DESC_TAIL_OFFSET, RDG_DESC_TAIL_TAIL_MASK, 0);
    endfunction

    // A refused value is judged after the strobes
    function bit value_refused(input int w, input regs_sample_t s, input logic [31:0] strobe_mask);
      logic [31:0] word;
      word = (live[w] & ~strobe_mask) | (s.pwdata & strobe_mask);
      case (RDG_WORD_OFFSET[w])
        RDG_RING_SLOTS_OFFSET: return (word & RDG_RING_SLOTS_SLOTS_MASK) > MAX_SLOTS;
        RDG_DESC_TAIL_OFFSET: begin
          return (word & RDG_DESC_TAIL_TAIL_MASK) >=
              field(RDG_DESC_COUNT_OFFSET, RDG_DESC_COUNT_COUNT_MASK, 0);
        end
        default: return 1'b0;
      endcase
    endfunction

    function logic [31:0] read_word(input int w, input regs_sample_t s);
      logic [31:0] value;
      int unsigned offset;
      int unsigned ch;
      offset = RDG_WORD_OFFSET[w];
      value  = live[w] & RDG_WORD_RW_MASK[w];
      if (RDG_WORD_W1C_MASK[w] != 0) value |= 32'(irq_status);
      ch = field(RDG_CH_SEL_OFFSET, RDG_CH_SEL_CHANNEL_MASK, RDG_CH_SEL_CHANNEL_SHIFT);
      case (offset)
        RDG_ID_OFFSET: value = RDG_WORD_RESET[w];
        RDG_BUILD_OFFSET: value = build_value;
        RDG_STATUS_OFFSET: begin
          value = 32'(s.status.seq_busy) << RDG_STATUS_SEQ_BUSY_SHIFT |
                  32'(s.status.seq_stopped) << RDG_STATUS_SEQ_STOPPED_SHIFT |
                  32'(s.status.acq_active) << RDG_STATUS_ACQ_ACTIVE_SHIFT |
                  32'(ring_locked(s)) << RDG_STATUS_RING_LOCKED_SHIFT |
                  32'(s.status.pass) << RDG_STATUS_PASS_SHIFT |
                  32'(s.status.job_acq_num) << RDG_STATUS_JOB_ACQ_NUM_SHIFT;
        end
        RDG_DESC_HEAD_OFFSET: value = 32'(s.status.desc_head);
        RDG_ACQ_NEXT_NUM_OFFSET: value = 32'(s.status.acq_next_num);
        RDG_SLOT_STATE_OFFSET: value = 32'(s.status.slot_state);
        RDG_JOB_CYCLES_OFFSET: value = s.status.job_cycles;
        RDG_LAST_STATUS_LO_OFFSET: value = s.status.last_status[31:0];
        RDG_LAST_STATUS_HI_OFFSET: value = s.status.last_status[63:32];
        RDG_FATAL_STATUS_OFFSET: begin
          value = 32'(s.status.fatal_code) << RDG_FATAL_STATUS_CODE_SHIFT |
                  32'(s.status.fatal_index) << RDG_FATAL_STATUS_INDEX_SHIFT;
        end
        RDG_CH_OVR_OFFSET: value = 32'(chcnt[0][ch]);
        RDG_CH_DDC_SAT_OFFSET: value = 32'(chcnt[1][ch]);
        RDG_CH_DC_SAT_OFFSET: value = 32'(chcnt[2][ch]);
        RDG_CH_IMPULSE_OFFSET: value = 32'(chcnt[3][ch]);
        RDG_CH_DEAD_OFFSET: value = 32'(chcnt[4][ch]);
        RDG_CH_HOT_OFFSET: value = 32'(chcnt[5][ch]);
        default: begin
          if (offset >= RDG_CNT_JOBS_DONE_OFFSET && offset <= RDG_CNT_DET_SAT_OFFSET) begin
            value = gcnt[(offset-RDG_CNT_JOBS_DONE_OFFSET)/4];
          end
        end
      endcase
      return value;
    endfunction

    // -------------------------------------------------------------------------
    // Expected configuration outputs
    // -------------------------------------------------------------------------
    function acq_cfg_t expected_acq();
      acq_cfg_t cfg;
      cfg.len = LEN_W'(field(RDG_ACQ_LEN_OFFSET, RDG_ACQ_LEN_LEN_MASK, 0, 1));
      cfg.blank = BLANK_W'(field(RDG_ACQ_BLANK_OFFSET, RDG_ACQ_BLANK_BLANK_MASK, 0, 1));
      cfg.dc_shift = DC_SHIFT_W'(field(RDG_ACQ_DC_SHIFT_OFFSET, RDG_ACQ_DC_SHIFT_SHIFT_MASK, 0, 1));
      for (int k = 0; k < FIR_TAPS; k++) begin
        cfg.fir[k] = COEF_W'(field(RDG_FIR_COEF_OFFSET + 4 * k, RDG_FIR_COEF_COEF_MASK, 0, 1));
      end
      cfg.health_dead = HEALTH_W'(field(RDG_HEALTH_DEAD_OFFSET, RDG_HEALTH_DEAD_RATIO_MASK, 0, 1));
      cfg.health_hot = HEALTH_W'(field(RDG_HEALTH_HOT_OFFSET, RDG_HEALTH_HOT_RATIO_MASK, 0, 1));
      cfg.health_impulse =
          HEALTH_W'(field(RDG_HEALTH_IMPULSE_OFFSET, RDG_HEALTH_IMPULSE_THRESHOLD_MASK, 0, 1));
      cfg.health_ovr = HEALTH_W'(field(RDG_HEALTH_OVR_OFFSET, RDG_HEALTH_OVR_LIMIT_MASK, 0, 1));
      cfg.health_floor = FLOOR_W'(field(RDG_HEALTH_FLOOR_OFFSET, RDG_HEALTH_FLOOR_FLOOR_MASK, 0, 1));
      return cfg;
    endfunction

    function det_cfg_t expected_det();
      det_cfg_t cfg;
      cfg.gain = DET_W'(field(RDG_DET_GAIN_OFFSET, RDG_DET_GAIN_GAIN_MASK, 0, 1));
      cfg.range = DET_W'(field(RDG_DET_RANGE_OFFSET, RDG_DET_RANGE_RANGE_MASK, 0, 1));
      cfg.cplx_shift = CPLX_SHIFT_W'(field(RDG_CPLX_SHIFT_OFFSET, RDG_CPLX_SHIFT_SHIFT_MASK, 0, 1));
      cfg.out_exp = EXP_W'(field(RDG_OUT_EXP_OFFSET, RDG_OUT_EXP_EXP_MASK, 0, 1));
      return cfg;
    endfunction

    function ring_cfg_t expected_ring();
      ring_cfg_t cfg;
      cfg.base = {
        8'(field(RDG_RING_BASE_HI_OFFSET, RDG_RING_BASE_HI_BASE_MASK, 0)),
        field(RDG_RING_BASE_LO_OFFSET, RDG_RING_BASE_LO_BASE_MASK, 0)
      };
      cfg.stride = STRIDE_W'(field(RDG_RING_STRIDE_OFFSET, RDG_RING_STRIDE_STRIDE_MASK, 0));
      cfg.slots = RING_SLOTS_W'(field(RDG_RING_SLOTS_OFFSET, RDG_RING_SLOTS_SLOTS_MASK, 0));
      cfg.acq_en = field(RDG_CTRL_OFFSET, RDG_CTRL_ACQ_EN_MASK, RDG_CTRL_ACQ_EN_SHIFT) != 0;
      return cfg;
    endfunction

    function desc_cfg_t expected_desc();
      desc_cfg_t cfg;
      cfg.base = {
        8'(field(RDG_DESC_BASE_HI_OFFSET, RDG_DESC_BASE_HI_BASE_MASK, 0)),
        field(RDG_DESC_BASE_LO_OFFSET, RDG_DESC_BASE_LO_BASE_MASK, 0)
      };
      cfg.count = DESC_IDX_W'(field(RDG_DESC_COUNT_OFFSET, RDG_DESC_COUNT_COUNT_MASK, 0));
      cfg.tail = DESC_IDX_W'(field(RDG_DESC_TAIL_OFFSET, RDG_DESC_TAIL_TAIL_MASK, 0));
      cfg.seq_en = field(RDG_CTRL_OFFSET, RDG_CTRL_SEQ_EN_MASK, RDG_CTRL_SEQ_EN_SHIFT) != 0;
      return cfg;
    endfunction

    function geom_cfg_t expected_geom();
      geom_cfg_t cfg;
      cfg.pitch = PITCH_W'(field(RDG_ARRAY_PITCH_OFFSET, RDG_ARRAY_PITCH_PITCH_MASK, 0));
      cfg.adc_rate = RATE_W'(field(RDG_ADC_RATE_OFFSET, RDG_ADC_RATE_RATE_MASK, 0));
      return cfg;
    endfunction

    function fft_sched_t expected_sched();
      fft_sched_t sched;
      sched[0] = SCHED_W'(field(RDG_FFT_SCHED_P1_OFFSET, RDG_FFT_SCHED_P1_SCHED_MASK, 0));
      sched[1] = SCHED_W'(field(RDG_FFT_SCHED_P2_OFFSET, RDG_FFT_SCHED_P2_SCHED_MASK, 0));
      sched[2] = SCHED_W'(field(RDG_FFT_SCHED_P3_OFFSET, RDG_FFT_SCHED_P3_SCHED_MASK, 0));
      sched[3] = SCHED_W'(field(RDG_FFT_SCHED_P4_OFFSET, RDG_FFT_SCHED_P4_SCHED_MASK, 0));
      return sched;
    endfunction

    // -------------------------------------------------------------------------
    // Output checks
    // -------------------------------------------------------------------------
    function void check_outputs(input regs_sample_t s);
      logic ready;
      ready = s.rst_n && held;
      if (s.pready !== ready) fail($sformatf("PREADY %b, expected %b", s.pready, ready));
      if (s.psel && s.penable && ready) begin
        if (s.pslverr !== slverr) begin
          fail($sformatf("PSLVERR %b at 0x%03h, expected %b", s.pslverr, s.paddr, slverr));
        end
        if (!s.pwrite && s.prdata !== rdata) begin
          fail($sformatf("read 0x%03h gave 0x%08h, expected 0x%08h", s.paddr, s.prdata, rdata));
        end
      end
      if (s.irq !== (s.rst_n && irq_out)) fail($sformatf("o_irq %b", s.irq));
      if (!s.rst_n) return;
      if (s.abort !== abort) fail($sformatf("o_abort %b, expected %b", s.abort, abort));
      if (s.seq_restart !== restart) fail($sformatf("o_seq_restart %b", s.seq_restart));
      if (s.acq_cfg !== expected_acq()) fail("o_acq_cfg differs");
      if (s.det_cfg !== expected_det()) fail("o_det_cfg differs");
      if (s.ring_cfg !== expected_ring()) fail("o_ring_cfg differs");
      if (s.desc_cfg !== expected_desc()) fail("o_desc_cfg differs");
      if (s.geom_cfg !== expected_geom()) fail("o_geom_cfg differs");
      if (s.fft_sched !== expected_sched()) fail("o_fft_sched differs");
    endfunction

    // -------------------------------------------------------------------------
    // Counters
    // -------------------------------------------------------------------------
    function void add(input int index, input int unsigned amount);
      longint unsigned sum;
      sum = longint'(gcnt[index]) + longint'(amount);
      gcnt[index] = (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : sum[31:0];
    endfunction

    function void count_lanes(input int kind, input lane_pulses_t pulses);
      for (int lane = 0; lane < AFE_LANES; lane++) begin
        if (pulses.lanes[lane]) begin
          int ch;
          ch = AFE_PHASES * lane + int'(pulses.phase);
          if (chcnt[kind][ch] != 16'hFFFF) chcnt[kind][ch]++;
          else hit_chcnt_full++;
        end
      end
    endfunction

    function void count_mask(input int kind, input logic [NUM_CH-1:0] mask);
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (mask[ch]) begin
          if (chcnt[kind][ch] != 16'hFFFF) chcnt[kind][ch]++;
          else hit_chcnt_full++;
        end
      end
    endfunction

    function bit any_increment(input regs_sample_t s);
      return s.events != '0 || s.sat != '0 || s.chan.ovr.lanes != '0 ||
          s.chan.ddc_sat.lanes != '0 || s.chan.dc_sat.lanes != '0 ||
          (health_en && (s.chan.impulse != '0 ||
                         (s.chan.mark_valid && (s.chan.dead | s.chan.hot) != '0)));
    endfunction

    function void count(input regs_sample_t s);
      add(0, 32'(s.events.job_done));
      add(1, 32'(s.events.job_err));
      add(2, 32'(s.events.acq_done));
      add(3, 32'(s.events.acq_drop));
      add(4, 32'(s.events.acq_damaged));
      add(5, 32'(s.events.slot_stale));
      add(6, 32'(s.events.short_frame));
      add(7, 32'(s.events.lost_sync));
      add(8, 32'(s.sat.dc));
      add(9, 32'(s.sat.ddc));
      add(10, 32'(s.sat.fft));
      add(11, 32'(s.sat.steer));
      add(12, 32'(s.sat.stolt));
      add(13, 32'(s.sat.align));
      add(14, 32'(s.sat.comp));
      add(15, 32'(s.sat.det));
      count_lanes(0, s.chan.ovr);
      count_lanes(1, s.chan.ddc_sat);
      count_lanes(2, s.chan.dc_sat);
      if (s.chan.ovr.lanes == '1 && s.chan.ddc_sat.lanes == '1 && s.chan.dc_sat.lanes == '1) begin
        hit_sixteen_lanes++;
      end
      if (health_en) begin
        count_mask(3, s.chan.impulse);
        if (s.chan.mark_valid) begin
          count_mask(4, s.chan.dead);
          count_mask(5, s.chan.hot);
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Clock edge
    // -------------------------------------------------------------------------
    function void step(input regs_sample_t s);
      logic                setup;
      logic                access;
      logic                capture;
      logic                done;
      logic                write_now;
      logic         [31:0] strobe_mask;
      logic         [31:0] ones;
      logic         [ 8:0] events;
      logic         [ 8:0] clear_bits;
      logic                clear;
      logic                ctrl_write;
      logic                next_slverr;
      logic         [31:0] next_rdata;
      logic         [ 8:0] enable;
      int                  w;
      regs_sample_t        seen;

      check_outputs(s);

      if (!s.rst_n) begin
        if (s.psel && s.penable) hit_reset_in_access++;
        if (s.psel && !s.penable) hit_reset_in_setup++;
        reset();
        late_events = '0;
        late_sat    = '0;
        late_chan   = '0;
        prev_rst_n = 1'b0;
        prev_done  = 1'b0;
        return;
      end

      // Events reach the counters and IRQ_STATUS one cycle after their pulse
      seen        = s;
      seen.events = late_events;
      seen.sat    = late_sat;
      seen.chan   = late_chan;
      late_events = s.events;
      late_sat    = s.sat;
      late_chan   = s.chan;

      setup       = s.psel && !s.penable;
      access      = s.psel && s.penable;
      capture     = setup || (access && !held);
      done        = access && held;
      write_now   = done && s.pwrite && !slverr;
      w           = word_index(s.paddr);
      for (int b = 0; b < 4; b++) strobe_mask[8*b+:8] = {8{s.pstrb[b]}};
      ones = s.pwdata & strobe_mask;

      if (access && !held) hit_wait_state++;
      if (setup && !prev_rst_n) hit_first_cycle_access++;
      if (setup && prev_done) hit_b2b++;
      if (done) begin
        if (s.pwrite) hit_writes++;
        else hit_reads++;
        if (slverr) hit_slverr++;
      end

      // Capture of the next transfer, from the state before this edge
      next_slverr = 1'b0;
      next_rdata  = '0;
      if (capture) begin
        if (w < 0) begin
          next_slverr = 1'b1;
        end else begin
          if (s.pwrite && (RDG_WORD_RW_MASK[w] | RDG_WORD_W1C_MASK[w] | RDG_WORD_W1P_MASK[w]) == 0) begin
            next_slverr = 1'b1;
          end
          if (s.pwrite && RDG_WORD_RING_LOCK[w] != 0) begin
            if (ring_locked(s)) begin
              next_slverr = 1'b1;
              hit_ring_refused++;
            end else begin
              hit_ring_accepted++;
            end
          end
          if (s.pwrite && RDG_WORD_DESC_LOCK[w] != 0) begin
            if (desc_locked(s)) begin
              next_slverr = 1'b1;
              hit_desc_refused++;
            end else begin
              hit_desc_accepted++;
            end
          end
          if (s.pwrite && value_refused(w, s, strobe_mask)) begin
            next_slverr = 1'b1;
            hit_value_refused++;
          end
          if (!s.pwrite) next_rdata = read_word(w, s);
        end
      end

      // Pulses
      ctrl_write = write_now && (w >= 0) && (RDG_WORD_OFFSET[w] == RDG_CTRL_OFFSET);
      abort = ctrl_write && (ones & RDG_CTRL_ABORT_MASK) != 0;
      restart = ctrl_write && (ones & RDG_CTRL_SEQ_RESTART_MASK) != 0;
      clear = ctrl_write && (ones & RDG_CTRL_CNT_CLEAR_MASK) != 0;

      // Interrupts
      enable = 9'(field(RDG_IRQ_ENABLE_OFFSET, RDG_IRQ_ENABLE_ENABLE_MASK, 0));
      irq_out = |(irq_status & enable);
      events = '0;
      events[RDG_IRQ_STATUS_JOB_DONE_SHIFT] = seen.events.job_done;
      events[RDG_IRQ_STATUS_JOB_ERR_SHIFT] = seen.events.job_err;
      events[RDG_IRQ_STATUS_ACQ_DONE_SHIFT] = seen.events.acq_done;
      events[RDG_IRQ_STATUS_ACQ_DROP_SHIFT] = seen.events.acq_drop;
      events[RDG_IRQ_STATUS_ACQ_DAMAGED_SHIFT] = seen.events.acq_damaged;
      events[RDG_IRQ_STATUS_SEQ_STOP_SHIFT] = seen.events.seq_stop;
      events[RDG_IRQ_STATUS_AFE_SYNC_SHIFT] = seen.events.short_frame || seen.events.lost_sync;
      events[RDG_IRQ_STATUS_SAT_SHIFT] = seen.sat != '0;
      events[RDG_IRQ_STATUS_DESC_EMPTY_SHIFT] = seen.events.desc_empty;
      clear_bits = '0;
      if (write_now && (w >= 0) && RDG_WORD_W1C_MASK[w] != 0) begin
        clear_bits = 9'(ones & RDG_WORD_W1C_MASK[w]);
      end
      if ((clear_bits & events) != '0) hit_w1c_with_event++;
      irq_status = (irq_status & ~clear_bits) | events;

      // Counters
      if (clear) begin
        if (any_increment(seen)) hit_clear_with_inc++;
        foreach (gcnt[i]) gcnt[i] = '0;
        foreach (chcnt[k, c]) chcnt[k][c] = '0;
      end else begin
        count(seen);
      end

      // Shadows take the live value from before a write in the same cycle
      for (int v = 0; v < RDG_NUM_WORDS; v++) begin
        if (s.acq_start && RDG_WORD_SHADOW[v] == 1) shadow[v] = live[v];
        if (s.frame_start && RDG_WORD_SHADOW[v] == 2) shadow[v] = live[v];
      end
      if (write_now && s.acq_start && RDG_WORD_SHADOW[w] == 1) hit_acq_load_with_write++;
      if (write_now && s.frame_start && RDG_WORD_SHADOW[w] == 2) hit_frame_load_with_write++;

      // Writes, of which a new ring size also restarts the tail
      if (write_now) begin
        logic [31:0] old_value;
        old_value = live[w];
        live[w] = (live[w] & ~(RDG_WORD_RW_MASK[w] & strobe_mask)) |
            (s.pwdata & RDG_WORD_RW_MASK[w] & strobe_mask);
        if (RDG_WORD_OFFSET[w] == RDG_DESC_COUNT_OFFSET && live[w] != old_value) begin
          live[index_of[RDG_DESC_TAIL_OFFSET]] = '0;
        end
      end

      // Acquisitions begun and not yet at the slot table
      acq_flight += int'(s.acq_start) - int'(s.slot_start);

      held       = capture;
      slverr     = next_slverr;
      rdata      = next_rdata;
      prev_rst_n = 1'b1;
      prev_done  = done;
    endfunction

    function void report();
      $display("model: %0d reads, %0d writes, %0d PSLVERR, %0d wait states", hit_reads, hit_writes,
               hit_slverr, hit_wait_state);
      $display("model: reset in setup %0d, in access %0d, setup in first cycle %0d, b2b %0d",
               hit_reset_in_setup, hit_reset_in_access, hit_first_cycle_access, hit_b2b);
      $display("model: W1C with event %0d, clear with increment %0d", hit_w1c_with_event,
               hit_clear_with_inc);
      $display("model: acq load with write %0d, frame load with write %0d",
               hit_acq_load_with_write, hit_frame_load_with_write);
      $display("model: sixteen lanes %0d, increments at full %0d", hit_sixteen_lanes,
               hit_chcnt_full);
      $display("model: ring writes refused %0d, accepted %0d, descriptor ring %0d and %0d",
               hit_ring_refused, hit_ring_accepted, hit_desc_refused, hit_desc_accepted);
      $display("model: values refused %0d", hit_value_refused);
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

endpackage
