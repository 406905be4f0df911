// =============================================================================
// rdg_top_tests_corner.svh : record edges, adjacent records and W stalls
// =============================================================================

localparam int        EDGE_SPIKE      = 7000;
localparam int        EDGE_THRESHOLD  = 1200;
localparam int        EDGE_NOISE      = 3;
localparam int        EDGE_BOUND      = 60;
localparam int        EDGE_BLANK      = 21;
localparam int        OVR_LIMIT       = 256;
localparam int        OVR_WORD        = 72;
localparam int        W_STALL_PERIOD  = 1197;
localparam int        W_STALL_LOW     = 490;
// Shortest W stall with a beat waiting that the stall test must reach
localparam int        W_STALL_WATCH   = 300;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
// Largest part of any element of a record as the model gives it
function automatic int record_peak(cplx16_t record[NUM_CH][$], int len);
  int peak = 0;
  for (int c = 0; c < NUM_CH; c++)
    for (int m = 0; m < len; m++) begin
      int re = int'(record[c][m].re);
      int im = int'(record[c][m].im);
      peak = (re > peak) ? re : ((-re > peak) ? -re : peak);
      peak = (im > peak) ? im : ((-im > peak) ? -im : peak);
    end
  return peak;
endfunction

// Largest part of any element of a slot as it lies in memory, and where
function automatic int stored_peak(int slot, output int channel, output int sample);
  int peak = -1;
  channel = 0;
  sample  = 0;
  for (int c = 0; c < NUM_CH; c++)
    for (int m = 0; m < acq.acq_len; m++) begin
      bit [31:0] word = env.mem.peek32(acq.element_addr(slot, c, m));
      int        re = int'($signed(word[15:0]));
      int        im = int'($signed(word[31:16]));
      int        part = (re < 0) ? -re : re;
      part = (im > part) ? im : ((-im > part) ? -im : part);
      if (part > peak) begin
        peak    = part;
        channel = c;
        sample  = m;
      end
    end
  return peak;
endfunction

function automatic void noise_scene(int len, int amplitude);
  health_scene = new[AFE_PHASES * len];
  foreach (health_scene[n, c]) health_scene[n][c] = $urandom_range(2 * amplitude, 0) - amplitude;
endfunction

// -----------------------------------------------------------------------------
// Impulses at the start of the record
// -----------------------------------------------------------------------------
// Two spikes of one branch, 4 ADC samples apart, on the second and fourth
// tested sample of a channel (even and odd branch, both signs), on noise of
// +-3 LSB. They are the only samples a threshold of 1200 may replace, and the
// repaired record stays within the bound of the same noise without them.
task automatic test_health_impulse_start();
  int len = 64;
  for (int part = 0; part < 2; part++) begin
    int        blank = (part == 0) ? 0 : EDGE_BLANK;
    int        planted[2][NUM_CH];
    int        total[NUM_CH];
    scene_t    scenes[2];
    bit [63:0] used = '0;
    if (part > 0) health_restart();
    health_ring(len, 4);
    acq.acq_blank = blank;
    env.apb.write(REG_ACQ_BLANK, 32'(blank));
    // Slowest DC tracking, so a spike moves the DC estimate by less than 1 LSB
    acq.dc_shift = 15;
    env.apb.write(REG_ACQ_DC_SHIFT, 32'd15);
    write_health(health_params(EDGE_THRESHOLD, 0, 0, 0));
    foreach (total[c]) total[c] = 0;

    // Noise, and the bound of the model record without spikes
    foreach (scenes[r]) begin
      rdg_acq_model::acq_result_t clean;
      int                         peak;
      noise_scene(len, EDGE_NOISE);
      clean = trial_record(acq.health);
      peak  = record_peak(clean.record, len);
      $display("HEALTH start: record %0d without spikes peaks at %0d", r, peak);
      if (peak >= EDGE_BOUND) fail($sformatf("stimulus: the clean record peaks at %0d, bound %0d", peak, EDGE_BOUND));
      scenes[r] = health_scene;
    end

    // Pairs on samples B + 2 and B + 6 and on B + 3 and B + 7, a positive and
    // a negative pair of each on four channels of their own
    foreach (planted[r, c]) planted[r][c] = 0;
    for (int k = 0; k < 4; k++) begin
      int c;
      int first = blank + 2 + k % 2;
      int sign = (k < 2) ? 1 : -1;
      do c = $urandom_range(NUM_CH - 1, 0); while (used[c]);
      used[c] = 1'b1;
      for (int r = 0; r < 2; r++) begin
        int record_sign = (r == 0) ? sign : -sign;
        scenes[r][first][c]     += record_sign * EDGE_SPIKE;
        scenes[r][first + 4][c] += record_sign * EDGE_SPIKE;
        planted[r][c] = 2;
        total[c] += 2;
      end
      $display("HEALTH start: blanking %0d, channel %0d spikes of %0d on samples %0d and %0d", blank, c,
               sign * EDGE_SPIKE, first, first + 4);
    end

    env.apb.write(REG_CTRL, CTRL_ACQ_EN);
    foreach (scenes[r]) begin
      health_scene = scenes[r];
      queue_health_scene();
    end
    predict();
    for (int r = 0; r < 2; r++)
      for (int c = 0; c < NUM_CH; c++)
        if (BUILD_HEALTH_EN && results[r].impulses[c] != planted[r][c])
          fail($sformatf("model: record %0d channel %0d replaces %0d samples, %0d planted", r, c,
                         results[r].impulses[c], planted[r][c]));
    env.afe.drain();
    settle_acquisitions();
    env.wait_cycles(64);
    check_acq_registers();
    check_health_counters();

    // The stored records and the counters against the stimulus alone
    for (int r = 0; r < 2; r++) begin
      int channel;
      int sample;
      int peak = stored_peak(result_slot[r], channel, sample);
      $display("HEALTH start: blanking %0d, stored record %0d peaks at %0d (channel %0d, sample %0d)", blank, r,
               peak, channel, sample);
      if (BUILD_HEALTH_EN && peak >= EDGE_BOUND)
        fail($sformatf("blanking %0d: record %0d reads %0d at channel %0d sample %0d, bound %0d", blank, r, peak,
                       channel, sample, EDGE_BOUND));
    end
    for (int c = 0; c < NUM_CH; c++) begin
      int expected = BUILD_HEALTH_EN ? total[c] : 0;
      env.apb.write(REG_CH_SEL, 32'(c));
      env.apb.read_check(REG_CH_IMPULSE, 32'(expected), '1, 1'b0,
                         $sformatf("CH_IMPULSE %0d against the planted spikes, blanking %0d", c, blank));
    end
  end
endtask

// -----------------------------------------------------------------------------
// Overrange counts of adjacent records
// -----------------------------------------------------------------------------
// Instants of noise with every overrange bit set, the first one carrying a
// start pulse in the given phase (-1 for none)
function automatic void queue_overranged(int count, int start_phase = -1);
  for (int n = 0; n < count; n++) begin
    afe_instant_t instant = rdg_afe_drv::noise(EDGE_NOISE);
    foreach (instant.ovr[c]) instant.ovr[c] = 1'b1;
    if (n == 0) instant.start_phase = start_phase;
    env.afe.push(instant);
  end
endfunction

// Header words 4, 5, 7 and 72 to 103 of every complete record with a header,
// against the specification: 4 L overranged samples for every channel and,
// under a limit of exactly that many, no hot channel
task automatic check_ovr_headers(string what);
  for (int r = 0; r < results.size(); r++) begin
    addr_t     base;
    bit [31:0] word;
    int        slot = result_slot[r];
    int        count = AFE_PHASES * results[r].len;
    if (slot < 0 || !results[r].complete) continue;
    base = acq.slot_addr(slot);
    for (int w = 0; w < NUM_CH / 2; w++) begin
      word = env.mem.peek32(base + addr_t'(4 * (OVR_WORD + w)));
      if (word != {16'(count), 16'(count)})
        fail($sformatf("%s: record %0d header word %0d reads %h, %0d overranged samples on channels %0d and %0d",
                       what, r, OVR_WORD + w, word, count, 2 * w, 2 * w + 1));
    end
    if (!BUILD_HEALTH_EN) continue;
    if (env.mem.peek32(base + 16) != 0 || env.mem.peek32(base + 20) != 0)
      fail($sformatf("%s: record %0d hot mask %h_%h under HEALTH_OVR %0d", what, r, env.mem.peek32(base + 20),
                     env.mem.peek32(base + 16), OVR_LIMIT));
    word = env.mem.peek32(base + 28);
    if (word[14:8] != 0) fail($sformatf("%s: record %0d header word 7 reads %h, no channel flagged", what, r, word));
  end
endtask

task automatic check_ch_ovr(string what);
  for (int c = 0; c < NUM_CH; c++) begin
    env.apb.write(REG_CH_SEL, 32'(c));
    env.apb.read_check(REG_CH_OVR, 32'(acq.ch_ovr[c]), '1, 1'b0, $sformatf("%s: CH_OVR %0d", what, c));
  end
endtask

task automatic ovr_setup(int slots);
  health_ring(64, slots);
  write_health(health_params(0, 0, 0, 0, OVR_LIMIT));
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
endtask

// A start pulse in the cycle after the last slot of a record, so the next
// record begins 5 cycles after it, the least gap allowed
task automatic test_acq_ovr_gap();
  int len = 64;
  ovr_setup(4);
  queue_overranged(1, 0);
  queue_overranged(AFE_PHASES * len);
  queue_overranged(1, 0);
  queue_overranged(AFE_PHASES * len);
  queue_overranged(2);
  predict();
  if (results.size() != 2 || !results[0].complete || !results[1].complete ||
      results[1].begin_cycle - results[0].begin_cycle != 16 * len + 4)
    fail("model: two complete records 5 cycles apart were expected");
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();
  check_ch_ovr("gap");
  check_ovr_headers("gap");
  check_health_counters();
endtask

// A start pulse inside a record in each phase of the frame: the record ends
// restarted, and the next one begins 1 to 4 cycles later and runs complete
task automatic test_acq_ovr_restart();
  int len = 64;
  int phases[4] = '{1, 2, 3, 0};
  ovr_setup(8);
  foreach (phases[i]) begin
    int cut = $urandom_range(AFE_PHASES * len - 2, 8);
    queue_overranged(1, 0);
    queue_overranged(cut);
    queue_overranged(AFE_PHASES * len + 1, phases[i]);
    queue_overranged(2);
  end
  predict();
  if (results.size() != 8) fail($sformatf("model: %0d records, 8 expected", results.size()));
  for (int r = 0; r < results.size(); r++)
    if (results[r].complete != (r % 2 == 1)) fail($sformatf("model: record %0d complete %0b", r, results[r].complete));
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();
  check_ch_ovr("restart");
  check_ovr_headers("restart");
  check_health_counters();
endtask

// -----------------------------------------------------------------------------
// Write data stalls during a job
// -----------------------------------------------------------------------------
bit w_redraw;
bit w_watch;
int w_stall_longest;

// Longest run of cycles with WVALID high and WREADY low
task automatic watch_w_stalls();
  int run = 0;
  w_stall_longest = 0;
  while (w_watch) begin
    @(posedge clk);
    run = (axi.wvalid && !axi.wready) ? run + 1 : 0;
    w_stall_longest = (run > w_stall_longest) ? run : w_stall_longest;
  end
endtask

// WREADY at a random 10 to 50 %, drawn again every 1,000 cycles
task automatic redraw_w_ready();
  while (w_redraw) begin
    env.mem.w_ready_pct = $urandom_range(50, 10);
    env.wait_cycles(1000);
  end
endtask

// One job of 64 samples at 0 degrees, every ready and valid of the memory
// high but WREADY, which is held low 490 of every 1,197 cycles (stall) or
// is high at random (random). The record is taken before the pattern starts.
task automatic test_job_w_stall(string pattern);
  rdg_job_model::desc_t desc;
  env.mem.set_fast_mode();
  record_acquisitions(64, 1, 4);
  setup_jobs(32);
  desc = job_desc(0, 0, 16'd0, 1'b1, 1'b1, 1'b1, 1'b1);
  desc.demod   = 16'd16384;
  desc.band_lo = -11'sd32;
  desc.band_hi = 11'sd31;
  add_job(desc);
  w_watch = 1'b1;
  fork
    watch_w_stalls();
  join_none
  if (pattern == "stall") begin
    env.mem.set_w_stall(W_STALL_PERIOD, W_STALL_LOW);
  end else begin
    w_redraw = 1'b1;
    fork
      redraw_w_ready();
    join_none
  end
  start_jobs();
  wait_jobs(400_000);
  w_redraw = 1'b0;
  w_watch  = 1'b0;
  $display("W stall: the longest held a beat for %0d cycles", w_stall_longest);
  if (pattern == "stall" && w_stall_longest < W_STALL_WATCH)
    fail($sformatf("the longest W stall with a beat waiting lasted %0d cycles, at least %0d expected", w_stall_longest,
                   W_STALL_WATCH));
  env.mem.set_w_stall(0, 0);
  env.mem.w_ready_pct = 100;
  check_jobs();
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_corner_test(string name);
  case (name)
    "health_impulse_start": test_health_impulse_start();
    "acq_ovr_gap":          test_acq_ovr_gap();
    "acq_ovr_restart":      test_acq_ovr_restart();
    "job_w_stall":          test_job_w_stall("stall");
    "job_w_random":         test_job_w_stall("random");
    default:                test_not_modelled(name);
  endcase
endtask
