// =============================================================================
// rdg_regs.sv : APB4 register file, shadows, counters and interrupt
// =============================================================================

module rdg_regs
  import rdg_pkg::*;
  import rdg_reg_pkg::*;
#(
    parameter int NUM_LANES    = 4,
    parameter int FFT_MAX_LOG2 = 10,
    parameter bit HEALTH_EN    = 1'b1,
    parameter bit SINC_EN      = 1'b1,
    parameter bit COMPOUND_EN  = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 completer
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_STRB_W-1:0] i_apb_pstrb,
    // PPROT carries no meaning for this completer
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] i_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  o_apb_pready,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pslverr,

    // Shadow loads and acquisition starts
    input logic i_acq_start,
    input logic i_slot_start,
    input logic i_frame_start,

    // Events and status
    input reg_events_t  i_events,
    input sat_counts_t  i_sat,
    input chan_events_t i_chan,
    input reg_status_t  i_status,

    // Configuration
    output acq_cfg_t   o_acq_cfg,
    output ring_cfg_t  o_ring_cfg,
    output desc_cfg_t  o_desc_cfg,
    output det_cfg_t   o_det_cfg,
    output geom_cfg_t  o_geom_cfg,
    output fft_sched_t o_fft_sched,

    // Control pulses and interrupt
    output logic o_abort,
    output logic o_seq_restart,
    output logic o_irq
);

  localparam int FIR_IDX_W = $clog2(FIR_TAPS);
  localparam int PASS_IDX_W = $clog2(NUM_PASSES);
  localparam int GCNT_IDX_W = $clog2(NUM_GCNT);
  localparam int CHCNT_IDX_W = 3;

  localparam logic [APB_DATA_W-1:0] BUILD_VALUE =
      (APB_DATA_W'(NUM_LANES) << BUILD_LANES_LSB) |
      (APB_DATA_W'(FFT_MAX_LOG2) << BUILD_LOG2_LSB) |
      (APB_DATA_W'(HEALTH_EN) << BUILD_HEALTH_BIT) |
      (APB_DATA_W'(SINC_EN) << BUILD_SINC_BIT) |
      (APB_DATA_W'(COMPOUND_EN) << BUILD_COMPOUND_BIT);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  logic                                                  apb_setup;
  logic                                                  apb_access;
  logic                                                  apb_capture;
  logic                                                  apb_done;
  logic                                                  write_now;
  logic                                                  held_r;
  logic         [         APB_DATA_W-1:0]                rdata_r;
  logic         [         APB_DATA_W-1:0]                rdata_nxt;
  reg_addr_t                                             addr_r;
  logic         [         APB_DATA_W-1:0]                table_r;
  logic         [         APB_DATA_W-1:0]                table_nxt;
  logic         [          NUM_CHCNT-1:0]                window_sel_r;
  logic         [          NUM_CHCNT-1:0]                window_sel_nxt;
  logic         [          NUM_CHCNT-1:0][ CH_CNT_W-1:0] window_r;
  logic         [           CH_CNT_W-1:0]                window_word;
  logic                                                  slverr_r;
  logic                                                  slverr_nxt;

  logic         [         APB_DATA_W-1:0]                strobe_mask;
  logic         [         APB_DATA_W-1:0]                ones_written;
  logic         [         APB_DATA_W-1:0]                read_value;
  logic         [         APB_DATA_W-1:0]                table_value;
  logic                                                  addr_mapped;
  logic                                                  addr_read_only;
  logic                                                  addr_ring;
  logic                                                  addr_desc;
  logic                                                  ring_in_use;
  logic                                                  ring_locked;
  logic                                                  desc_in_use;
  logic                                                  slots_taken;
  logic                                                  value_refused;
  logic         [       RING_SLOTS_W-1:0]                slots_written;
  logic         [         DESC_IDX_W-1:0]                tail_written;
  logic         [       ACQ_FLIGHT_W-1:0]                acq_flight_r;
  logic                                                  case_mapped;
  logic                                                  case_read_only;
  logic                                                  word_aligned;
  logic                                                  fir_hit;
  logic                                                  sched_hit;
  logic                                                  gcnt_hit;
  logic                                                  chcnt_hit;
  logic         [          FIR_IDX_W-1:0]                fir_index;
  logic         [         PASS_IDX_W-1:0]                pass_index;
  logic         [         GCNT_IDX_W-1:0]                gcnt_index;
  logic         [        CHCNT_IDX_W-1:0]                chcnt_index;

  logic                                                  seq_en_r;
  logic                                                  seq_en_nxt;
  logic                                                  acq_en_r;
  logic                                                  acq_en_nxt;
  logic         [            NUM_IRQ-1:0]                irq_status_r;
  logic         [            NUM_IRQ-1:0]                irq_status_nxt;
  logic         [            NUM_IRQ-1:0]                irq_enable_r;
  logic         [            NUM_IRQ-1:0]                irq_enable_nxt;
  logic         [            NUM_IRQ-1:0]                irq_event;
  logic         [            NUM_IRQ-1:0]                irq_clear;
  logic                                                  irq_r;
  logic         [AXI_ADDR_W-1:DESC_ALIGN]                desc_base_r;
  logic         [AXI_ADDR_W-1:DESC_ALIGN]                desc_base_nxt;
  logic         [         DESC_IDX_W-1:0]                desc_count_r;
  logic         [         DESC_IDX_W-1:0]                desc_count_nxt;
  logic         [         DESC_IDX_W-1:0]                desc_tail_r;
  logic         [         DESC_IDX_W-1:0]                desc_tail_nxt;
  logic         [AXI_ADDR_W-1:RING_ALIGN]                ring_base_r;
  logic         [AXI_ADDR_W-1:RING_ALIGN]                ring_base_nxt;
  logic         [  STRIDE_W-1:RING_ALIGN]                ring_stride_r;
  logic         [  STRIDE_W-1:RING_ALIGN]                ring_stride_nxt;
  logic         [       RING_SLOTS_W-1:0]                ring_slots_r;
  logic         [       RING_SLOTS_W-1:0]                ring_slots_nxt;
  acq_cfg_t                                              acq_live_r;
  acq_cfg_t                                              acq_live_nxt;
  acq_cfg_t                                              acq_shadow_r;
  det_cfg_t                                              det_live_r;
  det_cfg_t                                              det_live_nxt;
  det_cfg_t                                              det_shadow_r;
  geom_cfg_t                                             geom_r;
  geom_cfg_t                                             geom_nxt;
  fft_sched_t                                            sched_r;
  fft_sched_t                                            sched_nxt;
  logic         [               CH_W-1:0]                ch_sel_r;
  logic         [               CH_W-1:0]                ch_sel_nxt;

  reg_events_t                                           events_r;
  sat_counts_t                                           sat_r;
  chan_events_t                                          chan_r;
  logic                                                  abort_r;
  logic                                                  restart_r;
  logic                                                  ctrl_write;
  logic                                                  cnt_clear_now;

  logic         [           NUM_GCNT-1:0][SAT_INC_W-1:0] gcnt_inc;
  logic         [           NUM_GCNT-1:0][   GCNT_W-1:0] gcnt;
  logic         [          NUM_CHCNT-1:0][ CH_CNT_W-1:0] ch_window;

  // ---------------------------------------------------------------------------
  // APB phases
  // ---------------------------------------------------------------------------
  // The address is decoded and the read data held in the setup phase. An
  // access phase whose setup phase fell in reset is decoded in its first cycle
  // instead and completes one cycle later.
  assign apb_setup     = i_apb_psel & ~i_apb_penable;
  assign apb_access    = i_apb_psel & i_apb_penable;
  assign apb_capture   = apb_setup | (apb_access & ~held_r);
  assign apb_done      = apb_access & held_r;
  assign write_now     = apb_done & i_apb_pwrite & ~slverr_r;

  // Ready is forced low in the cycles in which reset is sampled low
  assign o_apb_pready  = held_r & i_rst_n;
  assign o_apb_prdata  = rdata_r | table_r | APB_DATA_W'(window_word);
  assign o_apb_pslverr = slverr_r;

  always_comb begin
    for (int b = 0; b < APB_STRB_W; b++) begin
      strobe_mask[8*b+:8] = {8{i_apb_pstrb[b]}};
    end
  end

  assign ones_written = i_apb_pwdata & strobe_mask;

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_word,
                                                  input logic [APB_DATA_W-1:0] new_word,
                                                  input logic [APB_DATA_W-1:0] mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // ---------------------------------------------------------------------------
  // Address decode and read mux
  // ---------------------------------------------------------------------------
  assign word_aligned = i_apb_paddr[WORD_LSB-1:0] == '0;
  assign fir_hit = word_aligned &&
      (i_apb_paddr[APB_ADDR_W-1:WORD_LSB+FIR_IDX_W] ==
       ADDR_FIR_COEF[APB_ADDR_W-1:WORD_LSB+FIR_IDX_W]);
  assign sched_hit = word_aligned &&
      (i_apb_paddr[APB_ADDR_W-1:WORD_LSB+PASS_IDX_W] ==
       ADDR_FFT_SCHED[APB_ADDR_W-1:WORD_LSB+PASS_IDX_W]);
  assign gcnt_hit = word_aligned &&
      (i_apb_paddr[APB_ADDR_W-1:WORD_LSB+GCNT_IDX_W] ==
       ADDR_CNT[APB_ADDR_W-1:WORD_LSB+GCNT_IDX_W]);
  assign fir_index = i_apb_paddr[WORD_LSB+:FIR_IDX_W];
  assign pass_index = i_apb_paddr[WORD_LSB+:PASS_IDX_W];
  assign gcnt_index = i_apb_paddr[WORD_LSB+:GCNT_IDX_W];

  // The window words follow CH_SEL, so word k of the window is counter k - 1
  assign chcnt_index = i_apb_paddr[WORD_LSB+:CHCNT_IDX_W] - CHCNT_IDX_W'(1);
  assign chcnt_hit = word_aligned &&
      (i_apb_paddr[APB_ADDR_W-1:WORD_LSB+CHCNT_IDX_W] ==
       ADDR_CH_CNT[APB_ADDR_W-1:WORD_LSB+CHCNT_IDX_W]) &&
      (i_apb_paddr[WORD_LSB+:CHCNT_IDX_W] != '0) &&
      (chcnt_index < CHCNT_IDX_W'(NUM_CHCNT));

  // Indexed tables, each a range that the named registers do not use
  always_comb begin
    table_value = '0;
    if (fir_hit) begin
      table_value[COEF_W-1:0] = acq_live_r.fir[fir_index];
    end
    if (sched_hit) begin
      table_value[SCHED_W-1:0] = sched_r[pass_index];
    end
    if (gcnt_hit) begin
      table_value = gcnt[gcnt_index];
    end
  end

  // Named registers
  rdg_regs_named #(
      .BUILD_VALUE(BUILD_VALUE)
  ) u_named (
      .i_addr       (i_apb_paddr),
      .i_seq_en     (seq_en_r),
      .i_acq_en     (acq_en_r),
      .i_irq_status (irq_status_r),
      .i_irq_enable (irq_enable_r),
      .i_desc_base  (desc_base_r),
      .i_desc_count (desc_count_r),
      .i_desc_tail  (desc_tail_r),
      .i_ring_base  (ring_base_r),
      .i_ring_stride(ring_stride_r),
      .i_ring_slots (ring_slots_r),
      .i_ring_locked(ring_locked),
      .i_acq_live   (acq_live_r),
      .i_det_live   (det_live_r),
      .i_geom       (geom_r),
      .i_ch_sel     (ch_sel_r),
      .i_status     (i_status),
      .o_value      (read_value),
      .o_mapped     (case_mapped),
      .o_read_only  (case_read_only),
      .o_ring       (addr_ring),
      .o_desc       (addr_desc)
  );

  // ---------------------------------------------------------------------------
  // Ring locks and refused values
  // ---------------------------------------------------------------------------
  // An acquisition is counted from its begin at the ingest until its start
  // reaches the slot table, which covers the DDC and health pipelines that
  // neither STATUS.ACQ_ACTIVE nor the slot states see.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acq_flight_r <= '0;
    end else begin
      acq_flight_r <= acq_flight_r + ACQ_FLIGHT_W'(i_acq_start) - ACQ_FLIGHT_W'(i_slot_start);
    end
  end

  // The descriptor checks compare a job's buffers with the raw-record ring, so
  // a busy sequencer also holds the ring
  assign slots_taken = (i_status.slot_state != '0);
  assign ring_in_use = i_status.acq_pending || i_status.acq_active || (acq_flight_r != '0) ||
                       slots_taken || i_status.seq_busy;
  assign ring_locked = acq_en_r || ring_in_use;

  // A size or base change moves entries under a fetch or a queued descriptor
  assign desc_in_use = i_status.seq_busy || (i_status.desc_head != desc_tail_r);

  // Values are judged after the strobes, as the register would hold them
  assign slots_written = RING_SLOTS_W'(merge(APB_DATA_W'(ring_slots_r), i_apb_pwdata, strobe_mask));
  assign tail_written = DESC_IDX_W'(merge(APB_DATA_W'(desc_tail_r), i_apb_pwdata, strobe_mask));
  assign value_refused =
      ((i_apb_paddr == ADDR_RING_SLOTS) && (slots_written > RING_SLOTS_W'(MAX_SLOTS))) ||
      ((i_apb_paddr == ADDR_DESC_TAIL) && (tail_written >= desc_count_r));

  // ---------------------------------------------------------------------------
  // Transfer capture
  // ---------------------------------------------------------------------------
  // The named registers, the indexed tables and the channel window each have
  // their own read register, ORed at the port, so no select waits for another
  // decode. All six window words are held in the setup phase and the word is
  // picked after the register, because the address decode and the 64-way
  // channel select do not fit in the setup cycle together.
  assign addr_mapped = case_mapped || fir_hit || sched_hit || gcnt_hit || chcnt_hit;
  assign addr_read_only = case_read_only || gcnt_hit || chcnt_hit;

  always_comb begin
    rdata_nxt      = '0;
    table_nxt      = '0;
    window_sel_nxt = '0;
    slverr_nxt     = 1'b0;
    if (apb_capture) begin
      slverr_nxt = !addr_mapped ||
          (i_apb_pwrite && addr_read_only) ||
          (i_apb_pwrite && (value_refused || (addr_desc && desc_in_use))) ||
          (i_apb_pwrite && addr_ring && ring_in_use) ||
          (i_apb_pwrite && addr_ring && acq_en_r);
      if (!i_apb_pwrite) begin
        rdata_nxt = read_value;
        table_nxt = table_value;
      end
      for (int kind = 0; kind < NUM_CHCNT; kind++) begin
        window_sel_nxt[kind] = !i_apb_pwrite && chcnt_hit && (chcnt_index == CHCNT_IDX_W'(kind));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r       <= 1'b0;
      addr_r       <= '0;
      rdata_r      <= '0;
      table_r      <= '0;
      window_sel_r <= '0;
      slverr_r     <= 1'b0;
    end else begin
      held_r       <= apb_capture;
      addr_r       <= apb_capture ? i_apb_paddr : addr_r;
      rdata_r      <= rdata_nxt;
      table_r      <= table_nxt;
      window_sel_r <= window_sel_nxt;
      slverr_r     <= slverr_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (apb_capture) begin
      window_r <= ch_window;
    end
  end

  always_comb begin
    window_word = '0;
    for (int kind = 0; kind < NUM_CHCNT; kind++) begin
      window_word |= window_r[kind] & {CH_CNT_W{window_sel_r[kind]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------
  // Writes decode the address held from the setup phase, which keeps the APB
  // inputs off the decode path. PADDR is stable across the transfer.
  always_comb begin
    logic [APB_DATA_W-1:0] word;

    seq_en_nxt      = seq_en_r;
    acq_en_nxt      = acq_en_r;
    irq_enable_nxt  = irq_enable_r;
    desc_base_nxt   = desc_base_r;
    desc_count_nxt  = desc_count_r;
    desc_tail_nxt   = desc_tail_r;
    ring_base_nxt   = ring_base_r;
    ring_stride_nxt = ring_stride_r;
    ring_slots_nxt  = ring_slots_r;
    acq_live_nxt    = acq_live_r;
    det_live_nxt    = det_live_r;
    geom_nxt        = geom_r;
    sched_nxt       = sched_r;
    ch_sel_nxt      = ch_sel_r;
    word            = '0;

    for (int tap = 0; tap < FIR_TAPS; tap++) begin
      if (write_now && (addr_r == ADDR_FIR_COEF + reg_addr_t'(4 * tap))) begin
        word = merge(APB_DATA_W'(acq_live_r.fir[tap]), i_apb_pwdata, strobe_mask);
        acq_live_nxt.fir[tap] = word[COEF_W-1:0];
      end
    end

    for (int pass = 0; pass < NUM_PASSES; pass++) begin
      if (write_now && (addr_r == ADDR_FFT_SCHED + reg_addr_t'(4 * pass))) begin
        word = merge(APB_DATA_W'(sched_r[pass]), i_apb_pwdata, strobe_mask);
        sched_nxt[pass] = word[SCHED_W-1:0];
      end
    end

    if (write_now) begin
      unique case (addr_r)
        ADDR_CTRL: begin
          word = '0;
          word[CTRL_SEQ_EN_BIT] = seq_en_r;
          word[CTRL_ACQ_EN_BIT] = acq_en_r;
          word = merge(word, i_apb_pwdata, strobe_mask);
          seq_en_nxt = word[CTRL_SEQ_EN_BIT];
          acq_en_nxt = word[CTRL_ACQ_EN_BIT];
        end
        ADDR_IRQ_ENABLE: begin
          word           = merge(APB_DATA_W'(irq_enable_r), i_apb_pwdata, strobe_mask);
          irq_enable_nxt = word[NUM_IRQ-1:0];
        end
        ADDR_DESC_BASE_LO: begin
          word = merge({desc_base_r[ADDR_HI_LSB-1:DESC_ALIGN], DESC_ALIGN'(0)}, i_apb_pwdata,
                       strobe_mask);
          desc_base_nxt[ADDR_HI_LSB-1:DESC_ALIGN] = word[ADDR_HI_LSB-1:DESC_ALIGN];
        end
        ADDR_DESC_BASE_HI: begin
          word =
              merge(APB_DATA_W'(desc_base_r[AXI_ADDR_W-1:ADDR_HI_LSB]), i_apb_pwdata, strobe_mask);
          desc_base_nxt[AXI_ADDR_W-1:ADDR_HI_LSB] = word[ADDR_HI_W-1:0];
        end
        ADDR_DESC_COUNT: begin
          word           = merge(APB_DATA_W'(desc_count_r), i_apb_pwdata, strobe_mask);
          desc_count_nxt = word[DESC_IDX_W-1:0];
          // A new size restarts the ring at entry 0, where the fetch moves its head
          if (desc_count_nxt != desc_count_r) begin
            desc_tail_nxt = '0;
          end
        end
        ADDR_DESC_TAIL: begin
          word          = merge(APB_DATA_W'(desc_tail_r), i_apb_pwdata, strobe_mask);
          desc_tail_nxt = word[DESC_IDX_W-1:0];
        end
        ADDR_RING_BASE_LO: begin
          word = merge({ring_base_r[ADDR_HI_LSB-1:RING_ALIGN], RING_ALIGN'(0)}, i_apb_pwdata,
                       strobe_mask);
          ring_base_nxt[ADDR_HI_LSB-1:RING_ALIGN] = word[ADDR_HI_LSB-1:RING_ALIGN];
        end
        ADDR_RING_BASE_HI: begin
          word =
              merge(APB_DATA_W'(ring_base_r[AXI_ADDR_W-1:ADDR_HI_LSB]), i_apb_pwdata, strobe_mask);
          ring_base_nxt[AXI_ADDR_W-1:ADDR_HI_LSB] = word[ADDR_HI_W-1:0];
        end
        ADDR_RING_STRIDE: begin
          word = merge(APB_DATA_W'({ring_stride_r, RING_ALIGN'(0)}), i_apb_pwdata, strobe_mask);
          ring_stride_nxt = word[STRIDE_W-1:RING_ALIGN];
        end
        ADDR_RING_SLOTS: begin
          word           = merge(APB_DATA_W'(ring_slots_r), i_apb_pwdata, strobe_mask);
          ring_slots_nxt = word[RING_SLOTS_W-1:0];
        end
        ADDR_ACQ_LEN: begin
          word             = merge(APB_DATA_W'(acq_live_r.len), i_apb_pwdata, strobe_mask);
          acq_live_nxt.len = word[LEN_W-1:0];
        end
        ADDR_ACQ_BLANK: begin
          word               = merge(APB_DATA_W'(acq_live_r.blank), i_apb_pwdata, strobe_mask);
          acq_live_nxt.blank = word[BLANK_W-1:0];
        end
        ADDR_ACQ_DC_SHIFT: begin
          word = merge(APB_DATA_W'(acq_live_r.dc_shift), i_apb_pwdata, strobe_mask);
          acq_live_nxt.dc_shift = word[DC_SHIFT_W-1:0];
        end
        ADDR_ARRAY_PITCH: begin
          word           = merge(APB_DATA_W'(geom_r.pitch), i_apb_pwdata, strobe_mask);
          geom_nxt.pitch = word[PITCH_W-1:0];
        end
        ADDR_ADC_RATE: begin
          word              = merge(APB_DATA_W'(geom_r.adc_rate), i_apb_pwdata, strobe_mask);
          geom_nxt.adc_rate = word[RATE_W-1:0];
        end
        ADDR_HEALTH_DEAD: begin
          word = merge(APB_DATA_W'(acq_live_r.health_dead), i_apb_pwdata, strobe_mask);
          acq_live_nxt.health_dead = word[HEALTH_W-1:0];
        end
        ADDR_HEALTH_HOT: begin
          word = merge(APB_DATA_W'(acq_live_r.health_hot), i_apb_pwdata, strobe_mask);
          acq_live_nxt.health_hot = word[HEALTH_W-1:0];
        end
        ADDR_HEALTH_OVR: begin
          word = merge(APB_DATA_W'(acq_live_r.health_ovr), i_apb_pwdata, strobe_mask);
          acq_live_nxt.health_ovr = word[HEALTH_W-1:0];
        end
        ADDR_HEALTH_FLOOR: begin
          word = merge(acq_live_r.health_floor, i_apb_pwdata, strobe_mask);
          acq_live_nxt.health_floor = word;
        end
        ADDR_HEALTH_IMPULSE: begin
          word = merge(APB_DATA_W'(acq_live_r.health_impulse), i_apb_pwdata, strobe_mask);
          acq_live_nxt.health_impulse = word[HEALTH_W-1:0];
        end
        ADDR_DET_GAIN: begin
          word              = merge(APB_DATA_W'(det_live_r.gain), i_apb_pwdata, strobe_mask);
          det_live_nxt.gain = word[DET_W-1:0];
        end
        ADDR_DET_RANGE: begin
          word               = merge(APB_DATA_W'(det_live_r.range), i_apb_pwdata, strobe_mask);
          det_live_nxt.range = word[DET_W-1:0];
        end
        ADDR_CPLX_SHIFT: begin
          word = merge(APB_DATA_W'(det_live_r.cplx_shift), i_apb_pwdata, strobe_mask);
          det_live_nxt.cplx_shift = word[CPLX_SHIFT_W-1:0];
        end
        ADDR_OUT_EXP: begin
          word = merge(APB_DATA_W'(unsigned'(det_live_r.out_exp)), i_apb_pwdata, strobe_mask);
          det_live_nxt.out_exp = word[EXP_W-1:0];
        end
        ADDR_CH_SEL: begin
          word       = merge(APB_DATA_W'(ch_sel_r), i_apb_pwdata, strobe_mask);
          ch_sel_nxt = word[CH_W-1:0];
        end
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Control pulses
  // ---------------------------------------------------------------------------
  // Counters are cleared at the edge that ends the access phase, so an
  // increment in that cycle is lost. The pulse outputs follow one cycle later.
  assign ctrl_write    = write_now && (addr_r == ADDR_CTRL);
  assign cnt_clear_now = ctrl_write && ones_written[CTRL_CNT_CLEAR_BIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r   <= 1'b0;
      restart_r <= 1'b0;
    end else begin
      abort_r   <= ctrl_write && ones_written[CTRL_ABORT_BIT];
      restart_r <= ctrl_write && ones_written[CTRL_RESTART_BIT];
    end
  end

  assign o_abort       = abort_r;
  assign o_seq_restart = restart_r;

  // ---------------------------------------------------------------------------
  // Event inputs
  // ---------------------------------------------------------------------------
  // Every count and interrupt input is registered before it reaches a counter,
  // so the 32-bit saturating adds start from a flop. Counters and IRQ_STATUS
  // therefore see an event one cycle after its pulse.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
      sat_r    <= '0;
      chan_r   <= '0;
    end else begin
      events_r <= i_events;
      sat_r    <= i_sat;
      chan_r   <= i_chan;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  always_comb begin
    irq_event                  = '0;
    irq_event[IRQ_JOB_DONE]    = events_r.job_done;
    irq_event[IRQ_JOB_ERR]     = events_r.job_err;
    irq_event[IRQ_ACQ_DONE]    = events_r.acq_done;
    irq_event[IRQ_ACQ_DROP]    = events_r.acq_drop;
    irq_event[IRQ_ACQ_DAMAGED] = events_r.acq_damaged;
    irq_event[IRQ_SEQ_STOP]    = events_r.seq_stop;
    irq_event[IRQ_AFE_SYNC]    = events_r.short_frame | events_r.lost_sync;
    irq_event[IRQ_SAT]         = sat_r != '0;
    irq_event[IRQ_DESC_EMPTY]  = events_r.desc_empty;
  end

  assign irq_clear = (write_now && (addr_r == ADDR_IRQ_STATUS)) ? ones_written[NUM_IRQ-1:0] : '0;
  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_event;

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_en_r      <= 1'b0;
      acq_en_r      <= 1'b0;
      irq_status_r  <= '0;
      irq_enable_r  <= '0;
      irq_r         <= 1'b0;
      desc_base_r   <= '0;
      desc_count_r  <= '0;
      desc_tail_r   <= '0;
      ring_base_r   <= '0;
      ring_stride_r <= '0;
      ring_slots_r  <= '0;
      acq_live_r    <= ACQ_CFG_RESET;
      acq_shadow_r  <= ACQ_CFG_RESET;
      det_live_r    <= DET_CFG_RESET;
      det_shadow_r  <= DET_CFG_RESET;
      geom_r        <= GEOM_CFG_RESET;
      sched_r       <= FFT_SCHED_RESET;
      ch_sel_r      <= '0;
    end else begin
      seq_en_r      <= seq_en_nxt;
      acq_en_r      <= acq_en_nxt;
      irq_status_r  <= irq_status_nxt;
      irq_enable_r  <= irq_enable_nxt;
      irq_r         <= |(irq_status_r & irq_enable_r);
      desc_base_r   <= desc_base_nxt;
      desc_count_r  <= desc_count_nxt;
      desc_tail_r   <= desc_tail_nxt;
      ring_base_r   <= ring_base_nxt;
      ring_stride_r <= ring_stride_nxt;
      ring_slots_r  <= ring_slots_nxt;
      acq_live_r    <= acq_live_nxt;
      det_live_r    <= det_live_nxt;
      geom_r        <= geom_nxt;
      sched_r       <= sched_nxt;
      ch_sel_r      <= ch_sel_nxt;

      // A write in the cycle of a load reaches the live register only
      if (i_acq_start) begin
        acq_shadow_r <= acq_live_r;
      end
      if (i_frame_start) begin
        det_shadow_r <= det_live_r;
      end
    end
  end

  assign o_irq = irq_r & i_rst_n;
  assign o_acq_cfg = acq_shadow_r;
  assign o_det_cfg = det_shadow_r;
  assign o_geom_cfg = geom_r;
  assign o_fft_sched = sched_r;

  assign o_ring_cfg = '{
          base: {ring_base_r, RING_ALIGN'(0)},
          stride: {ring_stride_r, RING_ALIGN'(0)},
          slots: ring_slots_r,
          acq_en: acq_en_r
      };

  assign o_desc_cfg = '{
          base: {desc_base_r, DESC_ALIGN'(0)},
          count: desc_count_r,
          tail: desc_tail_r,
          seq_en: seq_en_r
      };

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  always_comb begin
    gcnt_inc                   = '0;
    gcnt_inc[GCNT_JOBS_DONE]   = SAT_INC_W'(events_r.job_done);
    gcnt_inc[GCNT_JOBS_ERR]    = SAT_INC_W'(events_r.job_err);
    gcnt_inc[GCNT_ACQ_DONE]    = SAT_INC_W'(events_r.acq_done);
    gcnt_inc[GCNT_ACQ_DROP]    = SAT_INC_W'(events_r.acq_drop);
    gcnt_inc[GCNT_ACQ_DAMAGED] = SAT_INC_W'(events_r.acq_damaged);
    gcnt_inc[GCNT_SLOT_STALE]  = SAT_INC_W'(events_r.slot_stale);
    gcnt_inc[GCNT_SHORT_FRAME] = SAT_INC_W'(events_r.short_frame);
    gcnt_inc[GCNT_LOST_SYNC]   = SAT_INC_W'(events_r.lost_sync);
    gcnt_inc[GCNT_DC_SAT]      = sat_r.dc;
    gcnt_inc[GCNT_DDC_SAT]     = sat_r.ddc;
    gcnt_inc[GCNT_FFT_SAT]     = sat_r.fft;
    gcnt_inc[GCNT_STEER_SAT]   = sat_r.steer;
    gcnt_inc[GCNT_STOLT_SAT]   = sat_r.stolt;
    gcnt_inc[GCNT_ALIGN_SAT]   = sat_r.align;
    gcnt_inc[GCNT_COMP_SAT]    = sat_r.comp;
    gcnt_inc[GCNT_DET_SAT]     = sat_r.det;
  end

  for (genvar index = 0; index < NUM_GCNT; index++) begin : g_gcnt
    rdg_regs_counter #(
        .WIDTH(GCNT_W),
        .INC_W(SAT_INC_W)
    ) u_counter (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(cnt_clear_now),
        .i_inc  (gcnt_inc[index]),
        .o_count(gcnt[index])
    );
  end

  rdg_regs_chan_counters #(
      .HEALTH_EN(HEALTH_EN)
  ) u_chan_counters (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (cnt_clear_now),
      .i_chan  (chan_r),
      .i_ch_sel(ch_sel_r),
      .o_window(ch_window)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_apb_pready);

  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apb_setup |=> apb_access);

  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apb_access |-> $past(
      apb_setup
  ) || $past(
      apb_access && !o_apb_pready
  ));

  a_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apb_access && $past(
      i_apb_psel
  ) |-> $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ) && (!i_apb_pwrite || ($stable(
      i_apb_pwdata
  ) && $stable(
      i_apb_pstrb
  ))));

  a_response_only_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !held_r |-> !o_apb_pslverr && (o_apb_prdata == '0));

  a_no_write_on_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    apb_done && o_apb_pslverr |-> !write_now);

  a_pulse_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_abort || o_seq_restart) |=> !(o_abort || o_seq_restart));

  // A ring register changes only after a setup phase that saw the ring free
  a_ring_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$stable(
      {o_ring_cfg.base, o_ring_cfg.stride, o_ring_cfg.slots}
  ) |-> $past(
      !ring_locked, 2
  ));

  a_ring_slots_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_slots_r <= RING_SLOTS_W'(MAX_SLOTS));

  a_tail_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (desc_count_r == '0) ? (desc_tail_r == '0) : (desc_tail_r < desc_count_r));

  // Every begun acquisition reaches the slot table well within FLIGHT_LIMIT
  // cycles, so a count left over after a quiet stretch would hold the ring
  // locked for good
  localparam int FLIGHT_LIMIT = 256;

  int unsigned since_begin;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_acq_start) begin
      since_begin <= 0;
    end else if (since_begin < FLIGHT_LIMIT) begin
      since_begin <= since_begin + 1;
    end
  end

  a_flight_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (since_begin == FLIGHT_LIMIT) |-> (acq_flight_r == '0));

  a_flight_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_slot_start && !i_acq_start && (acq_flight_r == '0)) &&
    !(i_acq_start && !i_slot_start && (acq_flight_r == '1)));
`endif

endmodule
