// =============================================================================
// tb_acq_chain.sv : ingest, DDC, pace queue and writer, header counts
// =============================================================================

module tb_acq_chain;

  import rdg_pkg::*;
  import rdg_ddc_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int WATCHDOG = 400_000;
  localparam longint RING_BASE = 64'h00_2000_0000;
  localparam longint RING_STRIDE = 64'h8000;
  localparam int RING_SLOTS = 8;
  localparam int REC_LEN = 64;
  localparam int DC_SHIFT = 8;
  localparam int B_LATENCY = 4;

  // Health limits that leave the overrange count as the only mark
  localparam int HEALTH_OVR = 256;

  // Header words
  localparam int HDR_WORDS = SLOT_HDR_BYTES / 4;
  localparam int WORD_DEAD = 2;
  localparam int WORD_HOT = 4;
  localparam int WORD_COUNTS = 7;
  localparam int WORD_OVR = 72;

  string test;
  int    blank;
  int    reset_cycles;
  int    sweeps;

  // ---------------------------------------------------------------------------
  // Clock and pins
  // ---------------------------------------------------------------------------
  logic                                     clk = 1'b0;
  logic                                     rst_n = 1'b0;
  logic                                     rst_next = 1'b0;
  logic        [AFE_LANES-1:0][ADC_W-1:0]   afe_data = '0;
  logic        [AFE_LANES-1:0]              afe_ovr = '0;
  logic                                     afe_frame = 1'b0;
  logic                                     afe_start = 1'b0;
  logic                                     b_valid = 1'b0;
  logic                                     release_slot = 1'b0;
  longint                                   cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // DUT chain, connected as the top level connects it without channel health
  // in front of the DDC
  // ---------------------------------------------------------------------------
  logic                                     slot_valid;
  logic        [rdg_afe_pkg::PHASE_W-1:0]                slot_phase;
  logic        [rdg_afe_pkg::STEP_W-1:0]    slot_step;
  logic        [rdg_afe_pkg::GROUP_W-1:0]   slot_group;
  logic        [AFE_LANES-1:0][ADC_W-1:0]   slot_data;
  logic        [AFE_LANES-1:0]              slot_ovr;
  logic                                     ingest_first;
  logic        [LEN_W-1:0]                  ingest_len;
  logic                                     ingest_last;
  logic                                     ingest_abort;
  acq_flags_t                               ingest_flags;
  logic                                     ddc_start;
  logic        [LEN_W-1:0]                  ddc_len;
  logic                                     smp_valid;
  logic        [rdg_afe_pkg::PHASE_W-1:0]                smp_phase;
  logic        [LEN_W-1:0]                  smp_index;
  cplx16_t     [AFE_LANES-1:0]              smp_data;
  logic                                     ddc_end;
  logic                                     ddc_abort;
  acq_flags_t                               ddc_flags;
  logic        [AFE_LANES-1:0]              ovr_lanes;
  logic        [rdg_afe_pkg::PHASE_W-1:0]                ovr_phase;
  logic                                     pace_start;
  logic        [LEN_W-1:0]                  pace_len;
  logic                                     pace_valid;
  logic        [rdg_afe_pkg::PHASE_W-1:0]                pace_phase;
  logic        [LEN_W-1:0]                  pace_index;
  cplx16_t     [AFE_LANES-1:0]              pace_data;
  logic                                     pace_end;
  logic                                     pace_abort;
  acq_flags_t                               pace_flags;
  logic        [AFE_LANES-1:0]              pace_ovr_lanes;
  logic        [rdg_afe_pkg::PHASE_W-1:0]                pace_ovr_phase;
  cplx16_t                                  smp_lanes         [AFE_LANES];
  logic                                     aw_valid;
  axi_ax_t                                  aw;
  logic                                     w_valid;
  axi_w_t                                   w;
  axi_b_t                                   b;
  slot_entry_t                              slots             [MAX_SLOTS];
  logic        [SLOT_W-1:0]                 oldest;
  logic        [SLOT_W:0]                   used_count;

  rdg_afe_ingest u_ingest (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_afe_data     (afe_data),
      .i_afe_ovr      (afe_ovr),
      .i_afe_frame    (afe_frame),
      .i_afe_acq_start(afe_start),
      .i_acq_en       (1'b1),
      .i_acq_len      (LEN_W'(REC_LEN)),
      .i_acq_blank    (rdg_afe_pkg::BLANK_W'(blank)),
      .i_acq_dc_shift (rdg_afe_pkg::DC_SHIFT_W'(DC_SHIFT)),
      .o_acq_begin    (),
      .o_acq_pending  (),
      .o_slot_valid   (slot_valid),
      .o_slot_phase   (slot_phase),
      .o_slot_step    (slot_step),
      .o_slot_group   (slot_group),
      .o_slot_data    (slot_data),
      .o_slot_ovr     (slot_ovr),
      .o_acq_first    (ingest_first),
      .o_acq_len      (ingest_len),
      .o_acq_last     (ingest_last),
      .o_acq_abort    (ingest_abort),
      .o_acq_flags    (ingest_flags),
      .o_short_frame  (),
      .o_lost_sync    (),
      .o_dc_sat_lanes (),
      .o_dc_sat_phase (),
      .o_dc_sat_count ()
  );

  rdg_ddc u_ddc (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_slot_valid   (slot_valid),
      .i_slot_phase   (slot_phase),
      .i_slot_step    (slot_step),
      .i_slot_group   (slot_group),
      .i_slot_data    (slot_data),
      .i_slot_ovr     (slot_ovr),
      .i_acq_first    (ingest_first),
      .i_acq_len      (ingest_len),
      .i_acq_last     (ingest_last),
      .i_acq_abort    (ingest_abort),
      .i_acq_flags    (ingest_flags),
      .i_fir_coef     ('0),
      .o_acq_start    (ddc_start),
      .o_acq_len      (ddc_len),
      .o_smp_valid    (smp_valid),
      .o_smp_phase    (smp_phase),
      .o_smp_index    (smp_index),
      .o_smp_data     (smp_data),
      .o_acq_end      (ddc_end),
      .o_acq_abort    (ddc_abort),
      .o_acq_flags    (ddc_flags),
      .o_acq_active   (),
      .o_ovr_lanes    (ovr_lanes),
      .o_ovr_phase    (ovr_phase),
      .o_ddc_sat_lanes(),
      .o_ddc_sat_phase(),
      .o_ddc_sat_count(),
      .o_history      ()
  );

  rdg_acq_pace u_pace (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_acq_start(ddc_start),
      .i_acq_len  (ddc_len),
      .i_smp_valid(smp_valid),
      .i_smp_phase(smp_phase),
      .i_smp_index(smp_index),
      .i_smp_data (smp_data),
      .i_acq_end  (ddc_end),
      .i_acq_abort(ddc_abort),
      .i_acq_flags(ddc_flags),
      .i_ovr_lanes(ovr_lanes),
      .i_ovr_phase(ovr_phase),
      .o_acq_start(pace_start),
      .o_acq_len  (pace_len),
      .o_smp_valid(pace_valid),
      .o_smp_phase(pace_phase),
      .o_smp_index(pace_index),
      .o_smp_data (pace_data),
      .o_acq_end  (pace_end),
      .o_acq_abort(pace_abort),
      .o_acq_flags(pace_flags),
      .o_ovr_lanes(pace_ovr_lanes),
      .o_ovr_phase(pace_ovr_phase)
  );

  always_comb begin
    for (int lane = 0; lane < AFE_LANES; lane++) begin
      smp_lanes[lane] = pace_data[lane];
    end
  end

  rdg_acq_writer #(
      .HEALTH_EN(1'b1)
  ) u_writer (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_health_floor  ('0),
      .i_health_dead   ('0),
      .i_health_hot    ('0),
      .i_health_ovr    (rdg_health_pkg::OVR_LIMIT_W'(HEALTH_OVR)),
      .i_health_impulse('0),
      .i_ring_base     (AXI_ADDR_W'(RING_BASE)),
      .i_ring_stride   (AXI_ADDR_W'(RING_STRIDE)),
      .i_ring_slots    ((SLOT_W + 1)'(RING_SLOTS)),
      .i_acq_start     (pace_start),
      .i_acq_len       (pace_len),
      .i_smp_valid     (pace_valid),
      .i_smp_phase     (pace_phase),
      .i_smp_index     (pace_index),
      .i_smp_data      (smp_lanes),
      .i_acq_end       (pace_end),
      .i_acq_abort     (pace_abort),
      .i_acq_flags     (pace_flags),
      .i_ovr_lanes     (pace_ovr_lanes),
      .i_ovr_phase     (pace_ovr_phase),
      .o_aw_valid      (aw_valid),
      .o_aw            (aw),
      .i_aw_ready      (1'b1),
      .o_w_valid       (w_valid),
      .o_w             (w),
      .i_w_ready       (1'b1),
      .i_b_valid       (b_valid),
      .i_b             (b),
      .o_slots         (slots),
      .o_oldest        (oldest),
      .o_used_count    (used_count),
      .o_next_num      (),
      .i_release       (release_slot),
      .o_evt_filled    (),
      .o_evt_dropped   (),
      .o_evt_damaged   (),
      .o_marks_valid   (),
      .o_marks_dead    (),
      .o_marks_hot     ()
  );

  assign b = '{id: WR_ID_ACQ, resp: AXI_RESP_OKAY};

  // ---------------------------------------------------------------------------
  // Expected counts per acquisition number
  // ---------------------------------------------------------------------------
  typedef int counts_t[NUM_CH];

  ddc_model model;
  counts_t  expect_ovr   [int];
  int       record_first [int];
  counts_t  open_base;
  counts_t  step_base;
  int       open_num = -1;
  int       next_num = 0;
  longint   last_start = -1;
  longint   last_close = -1;
  int       errors = 0;
  int       complete = 0;
  int       checked = 0;

  // Pull the model's record events after each cycle. A record's first slot is
  // counted in the step of its start, so its base is the count before that
  // step.
  function automatic void take_events();
    while (model.events.size() > 0) begin
      event_t ev = model.events.pop_front();
      case (ev.kind)
        EV_START: begin
          open_num = next_num;
          next_num++;
          open_base = step_base;
          record_first[open_num] = int'(ev.cycle);
          last_start = ev.cycle;
        end
        EV_END: begin
          counts_t counts;
          for (int c = 0; c < NUM_CH; c++) counts[c] = model.ovr[c] - open_base[c];
          expect_ovr[open_num] = counts;
          complete++;
          last_close = ev.cycle;
          open_num = -1;
        end
        EV_ABORT: begin
          last_close = ev.cycle;
          open_num = -1;
        end
        default: ;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Port driver
  // ---------------------------------------------------------------------------
  typedef enum int {
    OVR_ALL,
    OVR_RANDOM,
    OVR_NONE
  } ovr_mode_e;

  ovr_mode_e ovr_mode = OVR_ALL;
  int        frame_count = 0;
  int        zero_coef  [TAPS];

  // One cycle of the port. The pins and the reset change one time unit after
  // the falling edge, and the model steps on the same values.
  task automatic tick(bit start = 1'b0, bit drop_strobe = 1'b0);
    int  data_now[LANES];
    bit  ovr_now [LANES];
    bit  frame_now;
    @(negedge clk);
    #1;
    frame_now = (frame_count == 0) && !drop_strobe;
    for (int l = 0; l < LANES; l++) begin
      data_now[l] = int'($urandom_range(255)) - 128;
      case (ovr_mode)
        OVR_ALL:    ovr_now[l] = 1'b1;
        OVR_RANDOM: ovr_now[l] = 1'($urandom_range(1));
        default:    ovr_now[l] = 1'b0;
      endcase
      afe_data[l] = ADC_W'(data_now[l]);
      afe_ovr[l]  = ovr_now[l];
    end
    afe_frame = frame_now;
    afe_start = start;
    rst_n     = rst_next;
    if (rst_n) begin
      step_base = model.ovr;
      model.step(cycle + 1, frame_now, start, data_now, ovr_now, 1'b1, REC_LEN, blank, DC_SHIFT,
                 zero_coef);
      take_events();
    end
    frame_count = (frame_count + 1) % 4;
  endtask

  task automatic idle(int count);
    repeat (count) tick();
  endtask

  // Run until the pins of the next cycle are those of cycle `target`
  task automatic run_to(longint target);
    while (cycle + 1 < target) tick();
  endtask

  // Start pulse that the ingest accepts, then wait for its record to begin
  task automatic begin_record(output longint first);
    int begun = next_num;
    tick(1'b1);
    while (next_num == begun) tick();
    first = last_start;
  endtask

  task automatic wait_closed();
    while (open_num >= 0) tick();
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  // Back-to-back records: the start pulse is on the strobe after the last
  // slot, so the next record begins five cycles after that slot, the least
  // gap the ingest allows.
  task automatic case_back_to_back(int records, ovr_mode_e mode);
    longint first;
    ovr_mode = mode;
    begin_record(first);
    for (int r = 1; r < records; r++) begin
      run_to(first + 16 * REC_LEN);
      begin_record(first);
    end
    wait_closed();
    idle(16);
  endtask

  // A start pulse at slot `offset` of the record's last-but-one block of 16
  // slots aborts it, and the next record begins at the following strobe,
  // between 2 and 5 cycles after the abort.
  task automatic case_restart(int offset, ovr_mode_e mode);
    longint first;
    ovr_mode = mode;
    begin_record(first);
    run_to(first + 16 * $urandom_range(1, 3) + offset);
    begin_record(first);
    run_to(first + 16 * REC_LEN);
    begin_record(first);
    wait_closed();
    idle(16);
  endtask

  // A missing strobe at slot `4 block` aborts with lost sync. The strobe
  // returns one cycle later with a start pulse, so the next record begins 5
  // cycles after the abort.
  task automatic case_lost_sync(int block, ovr_mode_e mode);
    longint first;
    ovr_mode = mode;
    begin_record(first);
    run_to(first + 16 * $urandom_range(1, 3) + 4 * block);
    tick(1'b0, 1'b1);
    frame_count = 0;
    begin_record(first);
    wait_closed();
    idle(16);
  endtask

  // ---------------------------------------------------------------------------
  // AXI memory and sequencer
  // ---------------------------------------------------------------------------
  logic   [31:0] memory     [longint];
  longint        aw_queue   [$];
  longint        b_due      [$];
  int            beat = 0;

  function automatic logic [31:0] read_word(longint addr);
    return memory.exists(addr >> 2) ? memory[addr>>2] : 32'hDEAD_BEEF;
  endfunction

  function automatic void check_header(int slot, int num);
    longint       base = RING_BASE + longint'(slot) * RING_STRIDE;
    logic  [31:0] word;
    logic  [63:0] hot_seen;
    logic  [63:0] hot_expect;
    int           flagged;
    int           wrong;
    string        list;

    if (!expect_ovr.exists(num)) begin
      $display("ERROR: slot %0d filled with acquisition %0d, which did not complete", slot, num);
      errors++;
      return;
    end

    word = read_word(base);
    if (word != {5'b0, 11'(REC_LEN), 16'(num)}) begin
      $display("ERROR: acquisition %0d header word 0 %08x", num, word);
      errors++;
    end

    wrong = 0;
    list  = "";
    for (int c = 0; c < NUM_CH; c++) begin
      int seen;
      word = read_word(base + 4 * (WORD_OVR + c / 2));
      seen = int'(word[16*(c%2)+:16]);
      if (seen != expect_ovr[num][c]) begin
        if (wrong < 6) list = {list, $sformatf(" ch%0d %0d/%0d", c, seen, expect_ovr[num][c])};
        wrong++;
      end
    end
    if (wrong != 0) begin
      $display("ERROR: acquisition %0d (first slot at pin cycle %0d) has %0d wrong overrange counts, seen/expected:%s",
               num, record_first[num], wrong, list);
      errors++;
    end

    flagged = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      hot_expect[c] = (expect_ovr[num][c] > HEALTH_OVR);
      flagged += int'(hot_expect[c]);
    end
    hot_seen = {read_word(base + 4 * (WORD_HOT + 1)), read_word(base + 4 * WORD_HOT)};
    if (hot_seen != hot_expect) begin
      $display("ERROR: acquisition %0d hot mask %016x, expected %016x", num, hot_seen, hot_expect);
      errors++;
    end
    if ({read_word(base + 4 * (WORD_DEAD + 1)), read_word(base + 4 * WORD_DEAD)} != '0) begin
      $display("ERROR: acquisition %0d has dead channels", num);
      errors++;
    end
    word = read_word(base + 4 * WORD_COUNTS);
    if (int'(word[14:8]) != flagged) begin
      $display("ERROR: acquisition %0d header word 7 %08x, expected %0d flagged", num, word,
               flagged);
      errors++;
    end
    checked++;
  endfunction

  // Outputs are read at the falling edge, before the pins change, and the
  // memory's inputs are set at the end of the same step.
  always @(negedge clk) begin
    automatic bit release_next = 1'b0;
    automatic bit b_next = 1'b0;

    if (!rst_n) begin
      aw_queue.delete();
      b_due.delete();
      beat = 0;
    end else begin
      if (aw_valid) aw_queue.push_back(longint'(aw.addr));
      if (w_valid) begin
        longint addr;
        if (aw_queue.size() == 0) begin
          $display("ERROR: W beat before its AW request");
          errors++;
        end else begin
          addr = aw_queue[0] + 32 * beat;
          for (int k = 0; k < AXI_DATA_W / 32; k++) memory[(addr>>2)+k] = w.data[32*k+:32];
          beat++;
          if (w.last) begin
            void'(aw_queue.pop_front());
            b_due.push_back(cycle + B_LATENCY);
            beat = 0;
          end
        end
      end
      if (b_due.size() > 0 && b_due[0] <= cycle) begin
        void'(b_due.pop_front());
        b_next = 1'b1;
      end

      if (!release_slot && used_count != 0) begin
        if (slots[oldest].state == SLOT_FILLED) begin
          check_header(int'(oldest), int'(slots[oldest].acq_num));
          release_next = 1'b1;
        end else if (slots[oldest].state == SLOT_DAMAGED) begin
          release_next = 1'b1;
        end
      end
    end

    b_valid      <= b_next;
    release_slot <= release_next;
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: cycle watchdog after %0d cycles", WATCHDOG);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "gap";
    if (!$value$plusargs("BLANK=%d", blank)) blank = 0;
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 4;
    if (!$value$plusargs("SWEEPS=%d", sweeps)) sweeps = 1;
    for (int k = 0; k < TAPS; k++) zero_coef[k] = 0;
    model = new();

    // The first rising edge already samples the reset low
    repeat (reset_cycles - 1) tick();
    rst_next = 1'b1;
    frame_count = 0;
    idle(12);

    case (test)
      "gap": begin
        case_back_to_back(3, OVR_ALL);
        case_back_to_back(3, OVR_RANDOM);
      end
      "restart": begin
        for (int s = 0; s < sweeps; s++) begin
          for (int offset = 0; offset < 16; offset++) begin
            case_restart(offset, (offset % 2 == 0) ? OVR_ALL : OVR_RANDOM);
          end
          for (int block = 0; block < 4; block++) begin
            case_lost_sync(block, (block % 2 == 0) ? OVR_ALL : OVR_RANDOM);
          end
        end
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test);
        $fatal(1, "unknown test");
      end
    endcase

    // Drain every header
    idle(3000);
    if (checked != complete) begin
      $display("ERROR: %0d complete records, %0d headers checked", complete, checked);
      errors++;
    end
    $display("%0d records begun, %0d complete, %0d headers checked", next_num, complete, checked);
    if (errors == 0 && checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $finish;
  end

endmodule
