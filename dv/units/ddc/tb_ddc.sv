// =============================================================================
// tb_ddc.sv : AFE ingest and DDC testbench against the reference model
// =============================================================================

module tb_ddc;

  import rdg_pkg::*;
  import rdg_ddc_model_pkg::*;

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int DRAIN_CYCLES = 40;

  string                             test_name;
  int                                records;

  // ---------------------------------------------------------------------------
  // Clock, reset and port
  // ---------------------------------------------------------------------------
  logic                              clk;
  logic                              rst_n;
  logic   [AFE_LANES-1:0][ADC_W-1:0] afe_data;
  logic   [AFE_LANES-1:0]            afe_ovr;
  logic                              afe_frame;
  logic                              afe_acq_start;
  logic                              acq_en;
  longint                            cycle;

  // Reset is low from time zero, so the first edge already resets the design
  initial begin
    clk           = 1'b0;
    rst_n         = 1'b0;
    afe_frame     = 1'b0;
    afe_acq_start = 1'b0;
    acq_en        = 1'b0;
  end

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Live registers and their shadow, loaded as the register file does
  int                              live_len;
  int                              live_blank;
  int                              live_shift;
  int                              live_coef    [FIR_TAPS];
  logic [   LEN_W-1:0]             shadow_len;
  logic [        11:0]             shadow_blank;
  logic [         3:0]             shadow_shift;
  logic [FIR_TAPS-1:0][COEF_W-1:0] shadow_coef;
  logic                            acq_begin;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_len   <= LEN_W'(REC_LEN_MIN);
      shadow_blank <= '0;
      shadow_shift <= 4'd8;
      shadow_coef  <= '0;
    end else if (acq_begin) begin
      shadow_len   <= LEN_W'(live_len);
      shadow_blank <= 12'(live_blank);
      shadow_shift <= 4'(live_shift);
      for (int k = 0; k < FIR_TAPS; k++) shadow_coef[k] <= COEF_W'(live_coef[k]);
    end
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                                  slot_valid;
  logic       [          1:0]            slot_phase;
  logic       [          1:0]            slot_step;
  logic       [          9:0]            slot_group;
  logic       [AFE_LANES-1:0][ADC_W-1:0] slot_data;
  logic       [AFE_LANES-1:0]            slot_ovr;
  logic                                  in_first;
  logic       [    LEN_W-1:0]            in_len;
  logic                                  in_last;
  logic                                  in_abort;
  acq_flags_t                            in_flags;
  logic                                  short_frame;
  logic                                  lost_sync;
  logic       [AFE_LANES-1:0]            dc_sat_lanes;
  logic       [          1:0]            dc_sat_phase;
  logic       [          4:0]            dc_sat_count;

  logic                                  acq_start;
  logic       [    LEN_W-1:0]            acq_len;
  logic                                  smp_valid;
  logic       [          1:0]            smp_phase;
  logic       [    LEN_W-1:0]            smp_index;
  cplx16_t    [AFE_LANES-1:0]            smp_data;
  logic                                  acq_end;
  logic                                  acq_abort;
  acq_flags_t                            acq_flags;
  logic                                  acq_active;
  logic       [AFE_LANES-1:0]            ovr_lanes;
  logic       [          1:0]            ovr_phase;
  logic       [AFE_LANES-1:0]            ddc_sat_lanes;
  logic       [          1:0]            ddc_sat_phase;
  logic       [          5:0]            ddc_sat_count;

  rdg_afe_ingest u_ingest (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_afe_data     (afe_data),
      .i_afe_ovr      (afe_ovr),
      .i_afe_frame    (afe_frame),
      .i_afe_acq_start(afe_acq_start),
      .i_acq_en       (acq_en),
      .i_acq_len      (shadow_len),
      .i_acq_blank    (shadow_blank),
      .i_acq_dc_shift (shadow_shift),
      .o_acq_begin    (acq_begin),
      .o_slot_valid   (slot_valid),
      .o_slot_phase   (slot_phase),
      .o_slot_step    (slot_step),
      .o_slot_group   (slot_group),
      .o_slot_data    (slot_data),
      .o_slot_ovr     (slot_ovr),
      .o_acq_first    (in_first),
      .o_acq_len      (in_len),
      .o_acq_last     (in_last),
      .o_acq_abort    (in_abort),
      .o_acq_flags    (in_flags),
      .o_short_frame  (short_frame),
      .o_lost_sync    (lost_sync),
      .o_dc_sat_lanes (dc_sat_lanes),
      .o_dc_sat_phase (dc_sat_phase),
      .o_dc_sat_count (dc_sat_count)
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
      .i_acq_first    (in_first),
      .i_acq_len      (in_len),
      .i_acq_last     (in_last),
      .i_acq_abort    (in_abort),
      .i_acq_flags    (in_flags),
      .i_fir_coef     (shadow_coef),
      .o_acq_start    (acq_start),
      .o_acq_len      (acq_len),
      .o_smp_valid    (smp_valid),
      .o_smp_phase    (smp_phase),
      .o_smp_index    (smp_index),
      .o_smp_data     (smp_data),
      .o_acq_end      (acq_end),
      .o_acq_abort    (acq_abort),
      .o_acq_flags    (acq_flags),
      .o_acq_active   (acq_active),
      .o_ovr_lanes    (ovr_lanes),
      .o_ovr_phase    (ovr_phase),
      .o_ddc_sat_lanes(ddc_sat_lanes),
      .o_ddc_sat_phase(ddc_sat_phase),
      .o_ddc_sat_count(ddc_sat_count)
  );

  // ---------------------------------------------------------------------------
  // AFE stimulus
  // ---------------------------------------------------------------------------
  ddc_model model;

  // Requests from the test program, taken at the next falling edge
  bit       start_req;
  int       reset_req;
  bit       acq_en_next;

  // Signal settings
  int       afe_phase;
  int       short_permille;
  int       miss_permille;
  int       ovr_permille;
  int       amplitude;
  int       full_scale_permille;
  int       tone_amplitude;
  int       offset              [NUM_CH];
  int       tone_index;

  int       errors;

  function automatic int clamp14(int value);
    if (value > 8191) return 8191;
    if (value < -8192) return -8192;
    return value;
  endfunction

  function automatic int channel_sample(channel_t ch);
    int value;
    if ($urandom_range(999) < full_scale_permille) begin
      value = ($urandom_range(1) == 1) ? 8191 : -8192;
    end else begin
      value = offset[ch] + $signed($urandom_range(2 * amplitude)) - amplitude;
      // Real tone at fs/4, which lands at DC after mixing
      case (tone_index % 4)
        0: value += tone_amplitude;
        2: value -= tone_amplitude;
        default: ;
      endcase
    end
    return clamp14(value);
  endfunction

  // One cycle of pins: drive them and step the model with the same values
  task automatic drive_cycle();
    bit frame;
    int data[AFE_LANES];
    bit ovr_bits[AFE_LANES];

    frame = 1'b0;
    if (afe_phase == 0) begin
      frame = ($urandom_range(999) >= miss_permille);
    end else if ($urandom_range(999) < short_permille) begin
      afe_phase = 0;
      frame     = 1'b1;
    end
    if (afe_phase == 0) tone_index++;

    for (int l = 0; l < AFE_LANES; l++) begin
      data[l]     = channel_sample(channel_t'(4 * l + afe_phase));
      ovr_bits[l] = ($urandom_range(999) < ovr_permille);
      afe_data[l] = ADC_W'(data[l]);
      afe_ovr[l]  = ovr_bits[l];
    end
    afe_frame     = frame;
    afe_acq_start = start_req;
    acq_en        = acq_en_next;

    if (reset_req > 0) begin
      rst_n = 1'b0;
      reset_req--;
      model.reset();
      clear_seen();
    end else begin
      rst_n = 1'b1;
      model.step(cycle, frame, start_req, data, ovr_bits, acq_en_next, live_len, live_blank,
                 live_shift, live_coef);
    end
    start_req = 1'b0;
    afe_phase = (afe_phase + 1) % 4;
  endtask

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  int seen_ovr       [NUM_CH];
  int seen_dc_sat    [NUM_CH];
  int seen_ddc_sat   [NUM_CH];
  int seen_short;
  int seen_lost;
  int seen_dc_count;
  int seen_ddc_count;
  int seen_beats;
  int seen_records;
  int seen_aborts;

  function automatic void clear_seen();
    for (int c = 0; c < NUM_CH; c++) begin
      seen_ovr[c]     = 0;
      seen_dc_sat[c]  = 0;
      seen_ddc_sat[c] = 0;
    end
    seen_short     = 0;
    seen_lost      = 0;
    seen_dc_count  = 0;
    seen_ddc_count = 0;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic void expect_event(event_kind_e kind, int latency, output event_t ev);
    if (model.events.size() == 0) begin
      fail($sformatf("unexpected %s", kind.name()));
      ev = '{default: 0, kind: kind, cycle: 0};
      return;
    end
    ev = model.events.pop_front();
    if (ev.kind != kind) begin
      fail($sformatf("got %s, model expects %s", kind.name(), ev.kind.name()));
    end else if (cycle - ev.cycle != longint'(latency)) begin
      fail($sformatf("%s after %0d cycles, expected %0d", kind.name(), cycle - ev.cycle, latency));
    end
  endfunction

  task automatic check_outputs();
    event_t ev;

    if (acq_end) begin
      expect_event(EV_END, LAT_END, ev);
      if (acq_flags != ev.flags) fail($sformatf("end flags %b, expected %b", acq_flags, ev.flags));
      seen_records++;
    end
    if (acq_abort) begin
      expect_event(EV_ABORT, LAT_ABORT, ev);
      if (acq_flags != ev.flags)
        fail($sformatf("abort flags %b, expected %b", acq_flags, ev.flags));
      seen_aborts++;
    end
    if (acq_start) begin
      expect_event(EV_START, LAT_START, ev);
      if (int'(acq_len) != ev.len) fail($sformatf("length %0d, expected %0d", acq_len, ev.len));
    end
    if (smp_valid) begin
      expect_event(EV_BEAT, LAT_BEAT, ev);
      seen_beats++;
      if (int'(smp_phase) != ev.phase || int'(smp_index) != ev.index) begin
        fail($sformatf("beat %0d/%0d, expected %0d/%0d", smp_index, smp_phase, ev.index, ev.phase));
      end
      for (int l = 0; l < AFE_LANES; l++) begin
        if (int'(smp_data[l].re) != ev.re[l] || int'(smp_data[l].im) != ev.im[l]) begin
          fail($sformatf(
               "index %0d channel %0d: (%0d, %0d), expected (%0d, %0d)",
               ev.index,
               4 * l + ev.phase,
               smp_data[l].re,
               smp_data[l].im,
               ev.re[l],
               ev.im[l]
               ));
        end
      end
    end
    if (!acq_end && !acq_abort && !acq_start && !smp_valid && acq_flags != '0) begin
      fail("flags outside end or abort");
    end

    // An event the design has not produced by its cycle is missing
    if (model.events.size() > 0 && cycle - model.events[0].cycle > longint'(LAT_END)) begin
      fail($sformatf("missing %s of cycle %0d", model.events[0].kind.name(), model.events[0].cycle
           ));
      void'(model.events.pop_front());
    end

    for (int l = 0; l < AFE_LANES; l++) begin
      if (ovr_lanes[l]) seen_ovr[4*l+int'(ovr_phase)]++;
      if (dc_sat_lanes[l]) seen_dc_sat[4*l+int'(dc_sat_phase)]++;
      if (ddc_sat_lanes[l]) seen_ddc_sat[4*l+int'(ddc_sat_phase)]++;
    end
    seen_short += int'(short_frame);
    seen_lost += int'(lost_sync);
    seen_dc_count += int'(dc_sat_count);
    seen_ddc_count += int'(ddc_sat_count);
  endtask

  function automatic void compare_counts();
    for (int c = 0; c < NUM_CH; c++) begin
      if (seen_ovr[c] != model.ovr[c]) begin
        fail($sformatf("channel %0d overrange %0d, expected %0d", c, seen_ovr[c], model.ovr[c]));
      end
      if (seen_dc_sat[c] != model.dc_sat[c]) begin
        fail($sformatf(
             "channel %0d DC saturations %0d, expected %0d", c, seen_dc_sat[c], model.dc_sat[c]));
      end
      if (seen_ddc_sat[c] != model.ddc_sat[c]) begin
        fail($sformatf(
             "channel %0d DDC saturations %0d, expected %0d", c, seen_ddc_sat[c], model.ddc_sat[c]
             ));
      end
    end
    if (seen_short != model.count_short) begin
      fail($sformatf("short frames %0d, expected %0d", seen_short, model.count_short));
    end
    if (seen_lost != model.count_lost) begin
      fail($sformatf("lost sync %0d, expected %0d", seen_lost, model.count_lost));
    end
    if (seen_dc_count != model.count_dc_sat) begin
      fail($sformatf("DC saturated components %0d, expected %0d", seen_dc_count, model.count_dc_sat
           ));
    end
    if (seen_ddc_count != model.count_ddc_sat) begin
      fail($sformatf(
           "DDC saturated components %0d, expected %0d", seen_ddc_count, model.count_ddc_sat));
    end
  endfunction

  // Falling edge: check the outputs of this cycle, then drive the next pins
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n === 1'b1) check_outputs();
      drive_cycle();
      if (cycle > WATCHDOG_CYCLES) begin
        $display("TEST FAILED");
        $fatal(1, "watchdog: %0d cycles without finishing", cycle);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test program
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic pulse_start();
    @(posedge clk);
    start_req = 1'b1;
  endtask

  task automatic wait_idle();
    do @(posedge clk); while (model.active || model.pending || acq_active);
    wait_cycles(DRAIN_CYCLES);
  endtask

  task automatic random_coefficients(int magnitude);
    for (int k = 0; k < FIR_TAPS; k++) begin
      live_coef[k] = $signed($urandom_range(2 * magnitude)) - magnitude;
      if (live_coef[k] > 32767) live_coef[k] = 32767;
    end
  endtask

  task automatic random_offsets(int magnitude);
    for (int c = 0; c < NUM_CH; c++) begin
      offset[c] = $signed($urandom_range(2 * magnitude)) - magnitude;
    end
  endtask

  task automatic set_record(int len, int blank, int shift);
    live_len   = len;
    live_blank = blank;
    live_shift = shift;
  endtask

  task automatic run_records(int count, bit random_blank);
    int lengths[] = '{64, 80, 128, 256, 1024, 70, 3, 2000};
    int magnitudes[] = '{32768, 8192, 2048};
    for (int r = 0; r < count; r++) begin
      int blank = 0;
      if (random_blank && ($urandom_range(1) == 1)) blank = $urandom_range(300);
      set_record(lengths[$urandom_range(lengths.size()-1)], blank, $urandom_range(15));
      random_coefficients(magnitudes[$urandom_range(magnitudes.size()-1)]);
      wait_cycles($urandom_range(20));
      pulse_start();
      wait_idle();
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("RECORDS=%d", records)) records = 4;

    model = new();
    cycle = 0;
    errors = 0;
    start_req = 1'b0;
    reset_req = 4;
    acq_en_next = 1'b1;
    afe_phase = 0;
    short_permille = 0;
    miss_permille = 0;
    ovr_permille = 20;
    amplitude = 3000;
    full_scale_permille = 0;
    tone_amplitude = 0;
    tone_index = 0;
    random_offsets(1000);
    set_record(64, 0, 8);
    random_coefficients(32768);
    clear_seen();

    wait_cycles(8);

    case (test_name)
      // Random data, coefficients, lengths, blanking and loop shifts
      "random": begin
        tone_amplitude = 1500;
        run_records(records, 1'b1);
      end

      // Full-scale input and large coefficients drive every saturation
      "fullscale": begin
        amplitude = 8192;
        full_scale_permille = 300;
        random_offsets(6000);
        set_record(128, 8, 0);
        for (int k = 0; k < FIR_TAPS; k++) live_coef[k] = (k % 2 == 1) ? 32767 : -32768;
        pulse_start();
        wait_idle();
        run_records(records, 1'b0);
      end

      // Start pulses during records, while pending and next to a strobe
      "restart": begin
        for (int r = 0; r < records; r++) begin
          set_record(64 + 16 * $urandom_range(8), $urandom_range(40), $urandom_range(12));
          random_coefficients(20000);
          pulse_start();
          wait_cycles($urandom_range(16 * 64));
          pulse_start();
          wait_cycles($urandom_range(3));
          if ($urandom_range(1) == 1) pulse_start();
          wait_cycles($urandom_range(8));
          pulse_start();
          wait_idle();
        end
      end

      // Reset in mid-record, then a strobe and a start in the first cycle after it
      "reset": begin
        for (int r = 0; r < records; r++) begin
          set_record(128, $urandom_range(20), 4);
          random_coefficients(32768);
          pulse_start();
          wait_cycles(200 + $urandom_range(1500));
          @(posedge clk);
          reset_req = 2 + $urandom_range(3);
          wait (reset_req == 0);
          // The first cycle after reset carries a strobe and a start
          afe_phase = 0;
          start_req = 1'b1;
          wait_cycles(3);
          pulse_start();
          wait_idle();
        end
      end

      // Short frames, lost sync, blanking and overrange counting
      "ingest": begin
        ovr_permille = 200;
        for (int r = 0; r < records; r++) begin
          set_record(64, (r % 2 == 1) ? 300 : 16 * $urandom_range(20), 6);
          random_coefficients(16384);
          pulse_start();
          wait_cycles(100 + $urandom_range(200));
          short_permille = 20;
          wait_cycles(50);
          short_permille = 0;
          wait_idle();
          miss_permille = 50;
          pulse_start();
          wait_cycles(400);
          miss_permille = 0;
          wait_idle();
          // A start out of sync counts as lost sync and is ignored
          miss_permille = 1000;
          wait_cycles(8);
          pulse_start();
          wait_cycles(8);
          miss_permille = 0;
          wait_cycles(8);
          set_record(64, 5000, 3);
          pulse_start();
          wait_idle();
          // Starts with the enable off are ignored
          acq_en_next = 1'b0;
          pulse_start();
          wait_cycles(20);
          acq_en_next = 1'b1;
          wait_idle();
        end
      end

      default: begin
        $display("TEST FAILED");
        $fatal(1, "unknown test %s", test_name);
      end
    endcase

    wait_cycles(DRAIN_CYCLES);
    compare_counts();
    if (model.events.size() != 0) fail($sformatf("%0d events never came", model.events.size()));
    if (seen_beats == 0) fail("no sample was checked");

    $display("%s: %0d records, %0d aborts, %0d beats, %0d DDC and %0d DC saturated components",
             test_name, seen_records, seen_aborts, seen_beats, seen_ddc_count, seen_dc_count);
    $display("%s: %0d short frames, %0d lost sync, %0d overrange counts", test_name, seen_short,
             seen_lost, seen_ovr.sum());
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
