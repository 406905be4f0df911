// =============================================================================
// rdg_top_tests_health.svh : channel health and repair tests
// =============================================================================

localparam bit [11:0] REG_HEALTH_OVR     = 12'h06C;
localparam bit [11:0] REG_HEALTH_DEAD    = 12'h070;
localparam bit [11:0] REG_HEALTH_HOT     = 12'h074;
localparam bit [11:0] REG_HEALTH_IMPULSE = 12'h078;
localparam bit [11:0] REG_HEALTH_FLOOR   = 12'h07C;
localparam bit [11:0] REG_CH_IMPULSE     = 12'h310;
localparam bit [11:0] REG_CH_DEAD        = 12'h314;
localparam bit [11:0] REG_CH_HOT         = 12'h318;

localparam real       ROBUST_TARGET_DB   = 35.0;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
function automatic rdg_health_model::params_t health_params(int unsigned threshold, int unsigned floor,
                                                            int unsigned dead_ratio, int unsigned hot_ratio,
                                                            int unsigned ovr_limit = 32'hFFFF);
  rdg_health_model::params_t params;
  params.threshold  = threshold;
  params.floor      = floor;
  params.dead_ratio = dead_ratio;
  params.hot_ratio  = hot_ratio;
  params.ovr_limit  = ovr_limit;
  return params;
endfunction

// Set by +MODEL_ONLY, which leaves the block idle
bit health_model_only;

task automatic write_health(rdg_health_model::params_t params);
  acq.health = params;
  if (health_model_only) return;
  env.apb.write(REG_HEALTH_OVR, params.ovr_limit);
  env.apb.write(REG_HEALTH_DEAD, params.dead_ratio);
  env.apb.write(REG_HEALTH_HOT, params.hot_ratio);
  env.apb.write(REG_HEALTH_IMPULSE, params.threshold);
  env.apb.write(REG_HEALTH_FLOOR, params.floor);
endtask

// Taps with unit DC gain from the stimulus generator
task automatic write_unit_fir();
  logic [15:0] taps[FIR_TAPS];
  $readmemh("dv/tests/cases/fir_taps.hex", taps);
  if ($isunknown(taps[FIR_TAPS-1])) fail("dv/tests/cases/fir_taps.hex could not be read");
  for (int k = 0; k < FIR_TAPS; k++) begin
    acq.fir_coef[k] = shortint'(taps[k]);
    env.apb.write(12'(REG_FIR_COEF + 4 * k), 32'(taps[k]));
  end
endtask

task automatic health_ring(int len, int slots);
  configure_ring(RING_BASE, stride_for(len), slots, len);
  env.apb.write(REG_IRQ_ENABLE, 32'h1FF);
  write_unit_fir();
endtask

// Channel data of one record, before faults: instant n, channel c
int health_scene[][NUM_CH];

function automatic void smooth_scene(int len, int amplitude);
  real phase[NUM_CH];
  health_scene = new[AFE_PHASES * len];
  foreach (phase[c]) phase[c] = $urandom_range(1000, 0) / 1000.0 * 6.2832;
  foreach (health_scene[n, c]) begin
    real envelope = 0.6 + 0.4 * $sin(6.2832 * n / 97.0 + c);
    health_scene[n][c] = int'(amplitude * envelope * $cos(3.14159265 * n / 2.0 + phase[c])) +
                         $urandom_range(40, 0) - 20;
  end
endfunction

// Scene sample as the ADC delivers it
function automatic logic signed [ADC_W-1:0] scene_sample(int n, int c);
  int value = health_scene[n][c];
  return ADC_W'((value > 8191) ? 8191 : ((value < -8192) ? -8192 : value));
endfunction

// The scene behind a start pulse, with optional overrange bits on every
// channel in ovr_mask and a missing frame strobe at instant lost_at
function automatic void queue_health_scene(bit [63:0] ovr_mask = '0, int lost_at = -1);
  afe_instant_t instant = rdg_afe_drv::quiet();
  instant.start_phase = 0;
  env.afe.push(instant);
  foreach (health_scene[n]) begin
    instant = rdg_afe_drv::quiet();
    foreach (instant.sample[c]) begin
      instant.sample[c] = scene_sample(n, c);
      instant.ovr[c]    = ovr_mask[c];
    end
    instant.strobe = (n != lost_at);
    env.afe.push(instant);
  end
  repeat (2) env.afe.push(rdg_afe_drv::quiet());
endfunction

function automatic void plant_dead(bit [63:0] channels);
  foreach (health_scene[n, c]) if (channels[c]) health_scene[n][c] = $urandom_range(2, 0) - 1;
endfunction

function automatic void plant_hot(bit [63:0] channels, int amplitude);
  foreach (health_scene[n, c]) if (channels[c]) health_scene[n][c] += $urandom_range(2 * amplitude, 0) - amplitude;
endfunction

// Spikes on a fraction (in 1/1000) of the samples from instant first on
function automatic int plant_impulses(int per_mille, int low, int first = 0, int last = -1);
  int count = 0;
  if (last < 0) last = health_scene.size() - 1;
  for (int n = first; n <= last; n++)
    for (int c = 0; c < NUM_CH; c++)
      if ($urandom_range(999, 0) < per_mille) begin
        int size = $urandom_range(8191, low);
        health_scene[n][c] += ($urandom_range(1, 0) != 0) ? size : -size;
        count++;
      end
  return count;
endfunction

// The scene's record after reset in a model of its own
function automatic rdg_acq_model::acq_result_t trial_record(rdg_health_model::params_t params);
  rdg_acq_model               trial = new();
  rdg_acq_model::acq_result_t found[$];
  afe_instant_t               stream[$];
  afe_instant_t               instant = rdg_afe_drv::quiet();
  trial.acq_len   = acq.acq_len;
  trial.acq_blank = acq.acq_blank;
  trial.dc_shift  = acq.dc_shift;
  trial.fir_coef  = acq.fir_coef;
  trial.health    = params;
  repeat (2) stream.push_back(instant);
  instant.start_phase = 0;
  stream.push_back(instant);
  foreach (health_scene[n]) begin
    instant = rdg_afe_drv::quiet();
    foreach (instant.sample[c]) instant.sample[c] = scene_sample(n, c);
    stream.push_back(instant);
  end
  repeat (4) stream.push_back(rdg_afe_drv::quiet());
  trial.run_front(stream, found);
  return found[0];
endfunction

function automatic rdg_health_model::marks_t trial_marks(rdg_health_model::params_t params);
  rdg_acq_model::acq_result_t found = trial_record(params);
  return found.marks;
endfunction

// Acquisitions since reset that were marked (complete, with a header)
function automatic void expected_marks(output int unsigned dead[NUM_CH], output int unsigned hot[NUM_CH]);
  foreach (dead[c]) begin
    dead[c] = 0;
    hot[c]  = 0;
  end
  foreach (results[i])
    if (i < result_slot.size() && result_slot[i] >= 0 && results[i].marks.valid)
      for (int c = 0; c < NUM_CH; c++) begin
        dead[c] += results[i].marks.dead[c];
        hot[c]  += results[i].marks.hot[c];
      end
endfunction

// Every channel of the counter window
task automatic check_health_counters();
  int unsigned dead[NUM_CH];
  int unsigned hot[NUM_CH];
  expected_marks(dead, hot);
  for (int c = 0; c < NUM_CH; c++) begin
    env.apb.write(REG_CH_SEL, 32'(c));
    env.apb.read_check(REG_CH_IMPULSE, (acq.ch_impulse[c] > 65535) ? 32'hFFFF : 32'(acq.ch_impulse[c]), '1, 1'b0,
                       $sformatf("CH_IMPULSE %0d", c));
    env.apb.read_check(REG_CH_DEAD, 32'(dead[c]), '1, 1'b0, $sformatf("CH_DEAD %0d", c));
    env.apb.read_check(REG_CH_HOT, 32'(hot[c]), '1, 1'b0, $sformatf("CH_HOT %0d", c));
  end
endtask

// The marks must name exactly the planted channels, or the case is not reached
task automatic check_marks(int index, bit [63:0] dead, bit [63:0] hot, string what);
  rdg_health_model::marks_t marks;
  if (!BUILD_HEALTH_EN) return;
  if (index >= results.size() || !results[index].marks.valid) begin
    fail($sformatf("%s: acquisition %0d has no marks in the model", what, index));
    return;
  end
  marks = results[index].marks;
  $display("HEALTH %s: dead %h hot %h, %0d above the floor, median %0d, unusable %0b, %0d impulses", what,
           marks.dead, marks.hot, marks.above, marks.median, marks.unusable, total_impulses(index));
  if (marks.dead != dead) fail($sformatf("%s: model marks dead %h, planted %h", what, marks.dead, dead));
  if (marks.hot != hot) fail($sformatf("%s: model marks hot %h, planted %h", what, marks.hot, hot));
endtask

function automatic int total_impulses(int index);
  int sum = 0;
  foreach (results[index].impulses[c]) sum += results[index].impulses[c];
  return sum;
endfunction

// A job on a marked record: repaired migration, or ERR_UNUSABLE
task automatic add_health_job(rdg_job_model::desc_t desc);
  rdg_health_model::marks_t marks;
  int    slot;
  int    code;
  addr_t status_addr = status_addr_of(jobs_queued);
  marks = results[desc.acq_num].marks;
  if (!BUILD_HEALTH_EN || rdg_health_model::usable(marks, desc.ch_mask)) begin
    mig.flagged = BUILD_HEALTH_EN ? (marks.dead | marks.hot) : '0;
    add_job(desc);
    mig.flagged = '0;
    return;
  end
  code = jobs.outcome(acq, desc, slot);
  if (code != int'(ST_DONE)) fail($sformatf("model: job %0d ends with %h before the health rule", jobs_queued, code));
  jobs.end_job(desc, ST_ERR_UNUSABLE);
  jobs.write_desc(env.mem, desc_entry(jobs_queued), desc);
  last_low_exp = rdg_job_model::status_low(ST_ERR_UNUSABLE, 3'd0, 1'b0, desc.acq_num);
  env.sb.expect_word_later(status_addr, last_low_exp);
  env.sb.allow(status_addr + 4, status_addr + 8, "status cycle count");
  jobs_err_exp++;
  jobs_queued++;
endtask

// -----------------------------------------------------------------------------
// Planted faults
// -----------------------------------------------------------------------------
// Three dead, two hot and 1% impulsive samples on a smooth echo: header,
// counters, the record after replacement and the repaired job, bit for bit
task automatic test_health_planted();
  bit [63:0] dead = '0;
  bit [63:0] hot = '0;
  int        spikes;
  rdg_health_model::marks_t trial;
  while ($countones(dead) < 3) dead[$urandom_range(NUM_CH - 1, 0)] = 1'b1;
  while ($countones(hot) < 2) begin
    int c = $urandom_range(NUM_CH - 1, 0);
    if (!dead[c]) hot[c] = 1'b1;
  end
  health_ring(64, 4);
  smooth_scene(64, 1500);
  plant_dead(dead);
  plant_hot(hot, 6000);
  spikes = plant_impulses(10, 5000, 2, health_scene.size() - 3);

  // Floor and ratios from the energies of the scene
  trial = trial_marks(health_params(0, 0, 0, 0));
  write_health(health_params(3100, trial.median / 64, 64, 1024));
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  queue_health_scene();
  predict();
  $display("HEALTH planted: %0d spikes, %0d replaced", spikes, total_impulses(0));
  check_marks(0, dead, hot, "planted");
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();
  check_health_counters();

  setup_jobs(32);
  add_health_job(job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  start_jobs();
  wait_jobs(60_000);
  check_jobs();

  // CNT_CLEAR empties the window
  env.apb.write(REG_CTRL, CTRL_SEQ_EN | CTRL_ACQ_EN | CTRL_CNT_CLEAR);
  for (int c = 0; c < NUM_CH; c++) begin
    if (!dead[c] && !hot[c] && acq.ch_impulse[c] == 0) continue;
    env.apb.write(REG_CH_SEL, 32'(c));
    env.apb.read_check(REG_CH_IMPULSE, 32'h0, '1, 1'b0, $sformatf("CH_IMPULSE %0d after CNT_CLEAR", c));
    env.apb.read_check(REG_CH_DEAD, 32'h0, '1, 1'b0, $sformatf("CH_DEAD %0d after CNT_CLEAR", c));
    env.apb.read_check(REG_CH_HOT, 32'h0, '1, 1'b0, $sformatf("CH_HOT %0d after CNT_CLEAR", c));
  end
endtask

// Masked channels at both edges and two adjacent ones, from CH_MASK and from
// the record's marks together, then the record's marks alone, then a CH_MASK
// of two channels of which one is dead (ERR_UNUSABLE)
task automatic test_health_edges();
  bit [63:0] dead = (64'd1 << 1) | (64'd1 << 31) | (64'd1 << 62);
  bit [63:0] mask = ~((64'd1 << 0) | (64'd1 << 30) | (64'd1 << 63));
  rdg_job_model::desc_t desc;
  rdg_health_model::marks_t trial;
  health_ring(64, 4);
  smooth_scene(64, 3000);
  plant_dead(dead);
  trial = trial_marks(health_params(0, 0, 0, 0));
  write_health(health_params(0, trial.median / 64, 0, 0));
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  repeat (3) queue_health_scene();
  predict();
  check_marks(0, dead, '0, "edges");
  env.afe.drain();
  settle_acquisitions();

  setup_jobs(32);
  desc = job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1);
  desc.ch_mask = mask;
  add_health_job(desc);
  add_health_job(job_desc(1, 1, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  desc = job_desc(2, 2, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1);
  desc.ch_mask = (64'd1 << 1) | (64'd1 << 2);
  add_health_job(desc);
  start_jobs();
  wait_jobs(120_000);
  check_jobs();
  check_health_counters();
endtask

// Every channel overranged after blanking: unusable under an overrange
// limit, then migrated with the limit off
task automatic test_health_overranged();
  health_ring(64, 4);
  acq.acq_blank = 16;
  env.apb.write(REG_ACQ_BLANK, 32'd16);
  smooth_scene(64, 6000);
  write_health(health_params(0, 0, 0, 0, 100));
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  queue_health_scene('1);
  predict();
  env.afe.drain();
  settle_acquisitions();
  if (!results[0].marks.unusable || results[0].marks.hot != '1)
    fail("model: every channel should be hot and the record unusable");

  acq.health_of[0] = acq.health;
  write_health(health_params(0, 0, 0, 0));
  queue_health_scene('1);
  predict();
  env.afe.drain();
  settle_acquisitions();
  if (results[1].marks.flagged != 0) fail("model: the second record should have no flagged channel");

  env.wait_cycles(64);
  check_acq_registers();

  setup_jobs(32);
  add_health_job(job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  add_health_job(job_desc(1, 1, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  start_jobs();
  wait_jobs(120_000);
  check_jobs();
  check_health_counters();
endtask

// Spikes inside the blanking and on its last samples: none is counted or
// replaced there, and the first tested samples use the blanked zeros. A
// second record is dropped on the one-slot ring: its spikes are counted, its
// hot channel is not.
task automatic test_health_blanking();
  int        blank = 40;
  bit [63:0] hot = 64'd1 << $urandom_range(NUM_CH - 1, 0);
  health_ring(64, 1);
  acq.acq_blank = blank;
  env.apb.write(REG_ACQ_BLANK, 32'(blank));
  smooth_scene(64, 1500);
  plant_hot(hot, 6000);
  void'(plant_impulses(100, 5000, 0, blank + 3));
  void'(plant_impulses(10, 5000, blank + 4));
  write_health(health_params(3100, 0, 0, 1024));
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  repeat (2) queue_health_scene();
  predict();
  $display("HEALTH blanking: %0d replaced after %0d blanked samples", total_impulses(0), blank);
  check_marks(0, '0, hot, "blanking");
  if (result_slot.size() != 2 || result_slot[1] != -1 || total_impulses(1) == 0)
    fail("model: the second record should be dropped with replaced samples");
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();
  check_health_counters();
endtask

// Lost sync part way through a record full of spikes: the aborted record
// counts its replacements up to the last sample whose later neighbour
// arrived, gets no marks, and the next record is marked as usual
task automatic test_health_abort();
  health_ring(64, 4);
  smooth_scene(64, 1500);
  void'(plant_impulses(50, 5000));
  write_health(health_params(3100, 0, 0, 1024));
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  queue_health_scene('0, $urandom_range(AFE_PHASES * 64 - 8, 40));
  queue_health_scene();
  predict();
  if (results.size() != 2 || results[0].complete || results[0].marks.valid || !results[1].marks.valid)
    fail("model: the first record should be aborted without marks");
  $display("HEALTH abort: %0d and %0d replaced", total_impulses(0), total_impulses(1));
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();
  check_health_counters();
endtask

// Health registers rewritten in the middle of an acquisition: the record
// keeps the values of its start and the next one takes the new values
task automatic test_health_shadow();
  bit [63:0] hot = 64'd1 << $urandom_range(NUM_CH - 1, 0);
  rdg_health_model::params_t first;
  rdg_health_model::params_t second;
  rdg_health_model::marks_t trial;
  health_ring(64, 4);
  smooth_scene(64, 1500);
  plant_hot(hot, 6000);
  void'(plant_impulses(10, 5000));
  trial = trial_marks(health_params(0, 0, 0, 0));
  first  = health_params(3100, trial.median / 64, 64, 1024, 32'hFFFF);
  second = health_params(0, 0, 0, 0, 20);
  write_health(first);
  acq.health_of[0] = first;
  acq.health       = second;
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  queue_health_scene();
  queue_health_scene(hot);
  predict();
  check_marks(0, '0, hot, "shadow first");
  check_marks(1, '0, hot, "shadow second");

  // Rewrite while the first record is half way through the port
  while (env.afe.backlog() > AFE_PHASES * 64 * 3 / 2) env.wait_cycles(16);
  write_health(second);
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();
  check_health_counters();
  if (total_impulses(1) != 0) fail("model: the second record should have no replacement");
endtask

// One AFE silent and one more element dead: 33 channels below the floor,
// none of the 31 live ones hot, the job ends with ERR_UNUSABLE, and the
// next record migrates
task automatic test_health_unusable();
  bit [63:0] silent = 64'h0000_0000_FFFF_FFFF | (64'd1 << 40);
  rdg_health_model::marks_t trial;
  health_ring(64, 4);
  smooth_scene(64, 3000);
  trial = trial_marks(health_params(0, 0, 0, 0));
  foreach (health_scene[n, c]) if (silent[c]) health_scene[n][c] = 0;
  write_health(health_params(0, trial.median / 64, 64, 1024));
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  queue_health_scene();
  smooth_scene(64, 3000);
  queue_health_scene();
  predict();
  check_marks(0, silent, '0, "unusable");
  if (!results[0].marks.unusable || results[0].marks.above != 31)
    fail("model: 33 silent channels should leave 31 above the floor and an unusable record");
  env.afe.drain();
  settle_acquisitions();

  setup_jobs(32);
  add_health_job(job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  add_health_job(job_desc(1, 1, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  start_jobs();
  wait_jobs(120_000);
  check_jobs();
  check_health_counters();
endtask

// Random channel mask with a few channels cleared, never fewer than two left
function automatic bit [63:0] random_mask();
  bit [63:0] mask = '1;
  repeat ($urandom_range(4, 0)) mask[$urandom_range(NUM_CH - 1, 0)] = 1'b0;
  return mask;
endfunction

// Records with random faults and health registers, each written before its
// own start, then one job each
task automatic test_health_random();
  int records = 3;
  int blank = $urandom_range(1, 0) != 0 ? 0 : $urandom_range(60, 1);
  health_ring(64, 4);
  acq.acq_blank = blank;
  env.apb.write(REG_ACQ_BLANK, 32'(blank));
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  for (int r = 0; r < records; r++) begin
    bit [63:0] dead = '0;
    bit [63:0] hot = '0;
    bit [63:0] overrange = '0;
    rdg_health_model::marks_t trial;
    rdg_health_model::params_t params;
    repeat ($urandom_range(4, 0)) dead[$urandom_range(NUM_CH - 1, 0)] = 1'b1;
    repeat ($urandom_range(3, 0)) hot[$urandom_range(NUM_CH - 1, 0)] = 1'b1;
    repeat ($urandom_range(3, 0)) overrange[$urandom_range(NUM_CH - 1, 0)] = 1'b1;
    smooth_scene(64, $urandom_range(4000, 500));
    plant_dead(dead);
    plant_hot(hot & ~dead, $urandom_range(8000, 2000));
    void'(plant_impulses($urandom_range(20, 0), $urandom_range(6000, 1000)));
    trial = trial_marks(health_params(0, 0, 0, 0));
    params = health_params($urandom_range(1, 0) != 0 ? 0 : $urandom_range(4000, 500),
                           $urandom_range(1, 0) != 0 ? 0 : trial.median / $urandom_range(256, 2),
                           $urandom_range(200, 0), $urandom_range(1, 0) != 0 ? 0 : $urandom_range(2000, 300),
                           $urandom_range(1, 0) != 0 ? 32'hFFFF : $urandom_range(300, 0));
    write_health(params);
    acq.health_of[r] = params;
    queue_health_scene(overrange);
    predict();
    print_marks(r);
    env.afe.drain();
    settle_acquisitions();
  end
  env.wait_cycles(64);
  check_acq_registers();

  setup_jobs(32);
  for (int r = 0; r < records; r++) begin
    rdg_job_model::desc_t desc = job_desc(r, 16'(r), random_angle(), 1'b1, 1'b1, 1'b1, 1'b1);
    desc.ch_mask = random_mask();
    add_health_job(desc);
  end
  start_jobs();
  wait_jobs(150_000);
  check_jobs();
  check_health_counters();
endtask

function automatic void print_marks(int index);
  rdg_health_model::marks_t marks = results[index].marks;
  $display("HEALTH random %0d: dead %h hot %h, %0d above the floor, median %0d, unusable %0b, %0d impulses", index,
           marks.dead, marks.hot, marks.above, marks.median, marks.unusable, total_impulses(index));
endfunction

// -----------------------------------------------------------------------------
// Impulse rule cases
// -----------------------------------------------------------------------------
typedef int scene_t[][NUM_CH];

// Largest same-branch departure D / 2 of the scene from sample first on
function automatic int scene_deviation(int first = 0);
  int worst = 0;
  for (int n = first + 2; n < health_scene.size() - 2; n++)
    for (int c = 0; c < NUM_CH; c++) begin
      int d = 2 * int'(scene_sample(n, c)) + int'(scene_sample(n - 2, c)) + int'(scene_sample(n + 2, c));
      d = (d < 0) ? -d : d;
      worst = (d / 2 > worst) ? d / 2 : worst;
    end
  return worst;
endfunction

// Threshold above the echoes. The margin of 192 includes the step of up to
// 64 in D / 2 that a full-scale spike leaves through the DC tracker.
function automatic int scene_threshold(int first = 0);
  return scene_deviation(first) * 5 / 4 + 192;
endfunction

// A spike that departs from the scene sample by size after clipping, of the
// given sign or a random one (0), turned over where clipping would shorten it
int spikes_added;

function automatic void add_spike(int n, int c, int size, int sign = 0);
  int clean = int'(scene_sample(n, c));
  if (sign == 0) sign = ($urandom_range(1, 0) != 0) ? 1 : -1;
  if (clean + sign * size > 8191 || clean + sign * size < -8192) sign = -sign;
  health_scene[n][c] += sign * size;
  if (n >= acq.acq_blank) spikes_added++;
endfunction

function automatic int spike_size(int low, int high = 8191);
  return $urandom_range(high, (low < high) ? low : high);
endfunction

// Scene of fs/4 echoes with Gaussian envelopes of 12 to 17 samples, three
// per channel, and the instant of each echo peak
function automatic void echo_scene(int len, int amplitude, output int peaks[NUM_CH][3]);
  health_scene = new[AFE_PHASES * len];
  foreach (health_scene[n, c]) health_scene[n][c] = $urandom_range(16, 0) - 8;
  for (int c = 0; c < NUM_CH; c++)
    for (int k = 0; k < 3; k++) begin
      int   center = (k + 1) * AFE_PHASES * len / 4 + $urandom_range(16, 0) - 8;
      real  width = $urandom_range(17, 12);
      real  size = $urandom_range(amplitude, amplitude / 2);
      real  phase = $urandom_range(3, 0) * 3.14159265 / 2.0 + 0.4;
      real  best = 0.0;
      for (int n = center - 60; n <= center + 60; n++) begin
        real value = size * $exp(-0.5 * (n - center) * (n - center) / (width * width)) *
                     $cos(3.14159265 * n / 2.0 + phase);
        health_scene[n][c] += int'(value);
        if (value * value > best) begin
          best = value * value;
          peaks[c][k] = n;
        end
      end
    end
endfunction

// Back to the reset state between two parts of a test
task automatic health_restart();
  env.reset(4);
  acq.reset();
  forget_predictions();
  env.afe.pending.delete();
  env.release_cycle = ctl.cycle;
  env.sb.clear_windows();
  env.sb.forget('0, '1);
endtask

// The queued records of a part, a job on each, then counters and image
task automatic run_impulse_records(int records, int first_index, int max_cycles, int planted[]);
  predict();
  for (int r = 0; r < records; r++)
    $display("HEALTH impulse record %0d: %0d spikes planted after blanking, %0d replaced, %0d flagged", r, planted[r],
             total_impulses(r), results[r].marks.flagged);
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();
  check_health_counters();

  setup_jobs(32);
  for (int r = 0; r < records; r++)
    add_health_job(job_desc(first_index + r, 16'(r), random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  start_jobs();
  wait_jobs(max_cycles);
  check_jobs();
endtask

// Spikes on the first and last two tested samples of the record, alone, in
// pairs and beside a spike on the next sample of their branch, once without
// blanking and once with an odd blanking that holds spikes of its own
task automatic test_health_impulse_edges();
  int len = 64;
  int last = AFE_PHASES * len - 1;
  for (int part = 0; part < 2; part++) begin
    int     blank = (part == 0) ? 0 : 21;
    int     threshold = 0;
    int     planted[] = new[2];
    scene_t scenes[2];
    if (part > 0) health_restart();
    health_ring(len, 4);
    acq.acq_blank = blank;
    env.apb.write(REG_ACQ_BLANK, 32'(blank));

    // Clean scenes and one threshold above both
    foreach (scenes[r]) begin
      smooth_scene(len, 1500);
      scenes[r] = health_scene;
      threshold = (scene_threshold(blank) > threshold) ? scene_threshold(blank) : threshold;
    end

    // Edge patterns by channel, shifted between the records
    foreach (scenes[r]) begin
      health_scene = scenes[r];
      spikes_added = 0;
      for (int c = 0; c < NUM_CH; c++) begin
        int low = threshold + 200;
        case ((c + 3 * r) % 8)
          1: add_spike(blank, c, spike_size(low));
          2: add_spike(blank + 1, c, spike_size(low));
          3: begin
            add_spike(blank, c, spike_size(low));
            add_spike(blank + 1, c, spike_size(low));
          end
          4: add_spike(last, c, spike_size(low));
          5: add_spike(last - 1, c, spike_size(low));
          6: begin
            add_spike(blank, c, spike_size(low));
            add_spike(blank + 2, c, spike_size(low));
          end
          7: begin
            add_spike(blank + 1, c, spike_size(low));
            add_spike(last, c, spike_size(low));
            add_spike(last - 2, c, spike_size(low));
          end
          default: ;
        endcase
        if (blank > 0 && c % 2 == 1) begin
          add_spike(blank - 1, c, spike_size(low));
          add_spike(blank - 2, c, spike_size(low));
        end
      end
      scenes[r] = health_scene;
      planted[r] = spikes_added;
    end

    write_health(health_params(threshold, 0, 0, 0));
    env.apb.write(REG_CTRL, CTRL_ACQ_EN);
    foreach (scenes[r]) begin
      health_scene = scenes[r];
      queue_health_scene();
    end
    $display("HEALTH edges: blanking %0d, threshold %0d", blank, threshold);
    run_impulse_records(2, 4 * part, 150_000, planted);
  end
endtask

// Two spikes on one branch two and four samples apart, of the same and of
// opposite sign, beside an adjacent pair and a run of three
task automatic test_health_impulse_pairs();
  int     len = 64;
  int     threshold = 0;
  int     planted[] = new[3];
  scene_t scenes[3];
  health_ring(len, 4);
  foreach (scenes[r]) begin
    smooth_scene(len, 1500);
    scenes[r] = health_scene;
    threshold = (scene_threshold() > threshold) ? scene_threshold() : threshold;
  end

  // Two patterns per channel, well away from each other and from the ends
  foreach (scenes[r]) begin
    health_scene = scenes[r];
    spikes_added = 0;
    for (int c = 0; c < NUM_CH; c++)
      for (int k = 0; k < 2; k++) begin
        int n = $urandom_range(AFE_PHASES * len / 2 - 20, 12) + k * AFE_PHASES * len / 2;
        int low = threshold + 200;
        int size = spike_size(low);
        case ((c + 5 * r + 3 * k) % 8)
          0: begin
            add_spike(n, c, size, 1);
            add_spike(n + 2, c, spike_size(low), 1);
          end
          1: begin
            add_spike(n, c, size, -1);
            add_spike(n + 2, c, spike_size(low), 1);
          end
          2: begin
            add_spike(n, c, size, 1);
            add_spike(n + 4, c, spike_size(low), 1);
          end
          3: begin
            add_spike(n, c, size, 1);
            add_spike(n + 4, c, spike_size(low), -1);
          end
          4: begin
            add_spike(n, c, spike_size(threshold / 2, threshold));
            add_spike(n + 2, c, size);
          end
          5: begin
            add_spike(n, c, size);
            add_spike(n + 1, c, spike_size(low));
          end
          6: begin
            add_spike(n, c, size);
            add_spike(n + 2, c, spike_size(low));
            add_spike(n + 4, c, spike_size(low));
          end
          default: ;
        endcase
      end
    scenes[r] = health_scene;
    planted[r] = spikes_added;
  end

  write_health(health_params(threshold, 0, 0, 0));
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  foreach (scenes[r]) begin
    health_scene = scenes[r];
    queue_health_scene();
  end
  $display("HEALTH pairs: threshold %0d", threshold);
  run_impulse_records(3, 0, 200_000, planted);
endtask

// Spikes above twice the threshold on echo peaks and one to four samples
// beside them, a few between T and 2T for contrast
task automatic test_health_impulse_large();
  int     len = 64;
  int     threshold = 0;
  int     planted[] = new[2];
  int     peaks[2][NUM_CH][3];
  scene_t scenes[2];
  health_ring(len, 4);
  foreach (scenes[r]) begin
    echo_scene(len, 6000, peaks[r]);
    scenes[r] = health_scene;
    threshold = (scene_threshold() > threshold) ? scene_threshold() : threshold;
  end

  foreach (scenes[r]) begin
    health_scene = scenes[r];
    spikes_added = 0;
    for (int c = 0; c < NUM_CH; c++)
      for (int k = 0; k < 3; k++) begin
        int n = peaks[r][c][k];
        int low = 2 * threshold + 100;
        case ((c + 7 * r + k) % 8)
          0: add_spike(n, c, spike_size(low));
          1: add_spike(n + 1, c, spike_size(low));
          2: add_spike(n - 2, c, spike_size(low));
          3: add_spike(n + 3, c, spike_size(low));
          4: add_spike(n - 4, c, spike_size(low));
          5: begin
            add_spike(n, c, spike_size(low));
            add_spike(n + 2, c, spike_size(low));
          end
          6: add_spike(n + 2, c, spike_size(threshold + 50, 2 * threshold - 50));
          default: ;
        endcase
      end
    scenes[r] = health_scene;
    planted[r] = spikes_added;
  end

  write_health(health_params(threshold, 0, 0, 0));
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  foreach (scenes[r]) begin
    health_scene = scenes[r];
    queue_health_scene();
  end
  $display("HEALTH large: threshold %0d, echo departure %0d", threshold, (threshold - 192) * 4 / 5);
  run_impulse_records(2, 0, 150_000, planted);
endtask

// -----------------------------------------------------------------------------
// Phase-step repair
// -----------------------------------------------------------------------------
// A plane wave crossing the aperture at the given angle, with the carrier
// phase stepping from channel to channel, under a slow common envelope
function automatic void plane_scene(int len, int amplitude, real degrees);
  real pitch = 5033.0 / 16777216.0;
  real adc_rate = 19531.0 * 1024.0;
  real step = pitch * $sin(degrees * 3.14159265 / 180.0) / 1540.0 * adc_rate;
  real phase = $urandom_range(1000, 0) / 1000.0 * 6.2832;
  health_scene = new[AFE_PHASES * len];
  foreach (health_scene[n, c]) begin
    real t = n - c * step;
    real envelope = 0.6 + 0.4 * $sin(6.2832 * t / 97.0);
    health_scene[n][c] = int'(amplitude * envelope * $cos(3.14159265 * t / 2.0 + phase)) +
                         $urandom_range(40, 0) - 20;
  end
endfunction

// Worst pixel error of one image against another, in dB below the peak of
// the second
function automatic real image_distance(rdg_mig_model model, rdg_mig_model reference);
  real peak = 0.0;
  real worst = 0.0;
  foreach (reference.image[i]) begin
    real rr = reference.image[i].re;
    real ri = reference.image[i].im;
    real er = model.image[i].re - rr;
    real ei = model.image[i].im - ri;
    peak  = (rr * rr + ri * ri > peak) ? rr * rr + ri * ri : peak;
    worst = (er * er + ei * ei > worst) ? er * er + ei * ei : worst;
  end
  if (worst == 0.0) return 200.0;
  return 10.0 * $log10(peak / worst);
endfunction

function automatic bit [63:0] channel_set(int channels[$]);
  bit [63:0] set = '0;
  foreach (channels[i]) set[channels[i]] = 1'b1;
  return set;
endfunction

// The model image of the same job with every channel good
function automatic rdg_mig_model unmasked_image(rdg_job_model::desc_t desc, int num);
  rdg_mig_model reference = new();
  cplx16_t      record[NUM_CH][$];
  reference.compound_en = BUILD_COMPOUND_EN;
  reference.sinc_en     = BUILD_SINC_EN;
  desc.ch_mask = '1;
  reference.set_job(desc);
  reference.flagged = '0;
  reference.out_exp = out_exp_reg;
  if (record_of(num, record)) reference.run(record);
  return reference;
endfunction

// Plane waves at four angles, phase steps of 0 to about 175 degrees per
// channel, with masked channels at both ends, adjacent ones, and ones whose
// second neighbour is masked too, the last of them by a dead mark. The
// distance from the unmasked image is printed for the records without one.
task automatic test_health_repair_phase();
  int        len = 64;
  real       degrees[4] = '{0.0, 10.0, -20.0, 30.0};
  bit [63:0] masked[4] = '{channel_set('{0, 63, 20, 21, 40, 42}), channel_set('{0, 1, 62, 63, 30, 32}),
                           channel_set('{1, 62, 10, 11, 12, 50, 52, 54}), channel_set('{0, 63, 25, 26, 44})};
  bit [63:0] dead = 64'd1 << 46;
  rdg_health_model::marks_t trial;
  health_ring(len, 4);
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  foreach (degrees[r]) begin
    plane_scene(len, 3000, degrees[r]);
    if (r == 0) begin
      trial = trial_marks(health_params(0, 0, 0, 0));
      write_health(health_params(0, trial.median / 64, 64, 0));
    end
    if (r == 3) plant_dead(dead);
    queue_health_scene();
  end
  predict();
  for (int r = 0; r < 3; r++) check_marks(r, '0, '0, $sformatf("repair %0d", r));
  check_marks(3, dead, '0, "repair 3");
  env.afe.drain();
  settle_acquisitions();

  setup_jobs(32);
  foreach (degrees[r]) begin
    rdg_job_model::desc_t desc = job_desc(r, 16'(r), 16'(int'($floor(degrees[r] / 360.0 * 65536.0 + 0.5))), 1'b1,
                                          1'b1, 1'b1, 1'b1);
    rdg_mig_model reference;
    desc.ch_mask = ~masked[r];
    add_health_job(desc);
    if (results[r].marks.dead != '0) continue;
    reference = unmasked_image(desc, r);
    $display("HEALTH repair %.0f deg: masked %h, image %.1f dB below peak from the unmasked image", degrees[r],
             ~desc.ch_mask, image_distance(mig, reference));
  end
  start_jobs();
  wait_jobs(200_000);
  check_jobs();
  check_health_counters();
endtask

// -----------------------------------------------------------------------------
// Model cases from the arithmetic document, without the block
// -----------------------------------------------------------------------------
function automatic rdg_mig_model::cint_t cint(longint re, longint im);
  rdg_mig_model::cint_t value;
  value.re = re;
  value.im = im;
  return value;
endfunction

// A constant echo at fs/4, one value for each sample of its period
function automatic void carrier_samples(ref int e[$], input int period[4]);
  e.delete();
  for (int n = 0; n < 256; n++) e.push_back(period[n%4]);
endfunction

// Branch values 20 n after the mixer sign, zero below blank
function automatic void ramp_samples(ref int e[$], input int blank);
  e.delete();
  for (int n = 0; n < 256; n++) e.push_back((n < blank) ? 0 : int'(rdg_health_model::branch_sign(n)) * 20 * n);
endfunction

function automatic bit same(rdg_mig_model::cint_t a, rdg_mig_model::cint_t b);
  return a.re == b.re && a.im == b.im;
endfunction

task automatic test_health_model();
  int e[$];
  int unsigned energies[NUM_CH];
  int above;
  int count;
  rdg_mig_model::cint_t line[];

  // A full-scale echo at fs/4 is constant in each branch: nothing replaced
  carrier_samples(e, '{8191, -5000, -8191, 5000});
  count = rdg_health_model::replace_impulses(e, 0, 64, 1);
  if (count != 0) fail($sformatf("health model: %0d samples of an fs/4 echo replaced", count));

  // A lone spike and a pair two apart on silence are both removed
  e.delete();
  repeat (256) e.push_back(0);
  e[100] = 6000;
  count = rdg_health_model::replace_impulses(e, 0, 64, 1000);
  if (count != 1 || e[100] != 0) fail("health model: lone spike not removed");
  e[100] = 6000;
  e[102] = 6000;
  count = rdg_health_model::replace_impulses(e, 0, 64, 1000);
  if (count != 2 || e[100] != 0 || e[102] != 0) fail("health model: spike pair not removed");

  // Branch values rising by 40 a branch sample: single spikes of either
  // mixer sign take the four-tap value, a pair two apart takes the median
  // and a pair four apart the prediction without the suspect neighbour
  ramp_samples(e, 0);
  e[100] += 3000;
  e[150] -= 3000;
  count = rdg_health_model::replace_impulses(e, 0, 64, 500);
  if (count != 2 || e[100] != 2000 || e[150] != -3000)
    fail($sformatf("health model: ramp spikes gave %0d, %0d after %0d replacements", e[100], e[150], count));
  ramp_samples(e, 0);
  e[120] += 3000;
  e[122] += 3000;
  count = rdg_health_model::replace_impulses(e, 0, 64, 500);
  if (count != 2 || e[120] != 2380 || e[122] != -2425)
    fail($sformatf("health model: pair two apart gave %0d, %0d after %0d", e[120], e[122], count));
  ramp_samples(e, 0);
  e[120] += 3000;
  e[124] -= 4000;
  count = rdg_health_model::replace_impulses(e, 0, 64, 500);
  if (count != 2 || e[120] != 2380 || e[124] != 2485)
    fail($sformatf("health model: pair four apart gave %0d, %0d after %0d", e[120], e[124], count));

  // Spikes on the first two samples after blanking and on the last two of
  // the record, from substituted neighbours
  ramp_samples(e, 42);
  e[42]  += 3000;
  e[43]  -= 2500;
  e[254] += 2500;
  e[255] += 3000;
  count = rdg_health_model::replace_impulses(e, 42, 64, 500);
  if (count != 4 || e[42] != -890 || e[43] != -930 || e[254] != -5050 || e[255] != -5070)
    fail($sformatf("health model: edge spikes gave %0d %0d %0d %0d after %0d", e[42], e[43], e[254], e[255], count));

  // An aborted record tests its last samples as the end of a record
  ramp_samples(e, 0);
  e = e[0:199];
  e[196] -= 3000;
  e[199] += 3000;
  count = rdg_health_model::replace_impulses(e, 0, 64, 500);
  if (count != 2 || e[196] != 3950 || e[199] != -3950)
    fail($sformatf("health model: aborted record gave %0d, %0d after %0d", e[196], e[199], count));

  // The one replacement out of range is limited
  carrier_samples(e, '{8191, 100, -8192, -100});
  e[100] = -8192;
  count = rdg_health_model::replace_impulses(e, 0, 64, 500);
  if (count != 1 || e[100] != 8191) fail($sformatf("health model: limited replacement is %0d", e[100]));

  // Median of the channels at or above the floor, lower middle, ties kept
  foreach (energies[c]) energies[c] = (c < 10) ? 5 : 100 + c % 3;
  if (rdg_health_model::median(energies, 50, above) != 101 || above != 54) fail("health model: median with a floor");
  if (rdg_health_model::median(energies, 1000, above) != 0 || above != 0) fail("health model: median of nothing");

  // Phases and rotations on the axes and diagonals, and one of each off them
  if (rdg_health_model::phase(cint(0, 0)) != 0 || rdg_health_model::phase(cint(0, 1000)) != 1024 ||
      rdg_health_model::phase(cint(-5, 0)) != 2048 || rdg_health_model::phase(cint(0, -1000)) != 3072 ||
      rdg_health_model::phase(cint(3, 4)) != 604 || rdg_health_model::phase(cint(-3, -4)) != 2652 ||
      rdg_health_model::phase(cint(-32768, -32768)) != 2560 || rdg_health_model::phase(cint(32767, -32768)) != 3584)
    fail("health model: CORDIC phase");
  if (!same(rdg_health_model::rotation(cint(1000, 0), 1024), cint(-119391, 1048690747)) ||
      !same(rdg_health_model::rotation(cint(1000, 0), 0), cint(1048650950, 119391)) ||
      !same(rdg_health_model::rotation(cint(1000, 0), 2048), cint(-1048690747, -119391)) ||
      !same(rdg_health_model::rotation(cint(1000, 0), 512), cint(741418110, 741537501)) ||
      !same(rdg_health_model::rotation(cint(-20000, 12345), 1500), cint(64'sd4343961941, -64'sd24258937899)))
    fail("health model: CORDIC rotation");

  // A ramp: each end and each side of a masked pair continues the phase of
  // its two neighbours and keeps the magnitude of the nearer one
  line = new[LAT_SIZE];
  foreach (line[x]) line[x] = cint((x < NUM_CH) ? 500 * x : 0, (x < NUM_CH) ? -7 * x : 0);
  rdg_health_model::repair(line, ~((64'd1 << 0) | (64'd1 << 30) | (64'd1 << 31) | (64'd1 << 63)));
  if (!same(line[0], cint(500, -7)) || !same(line[30], cint(14500, -202)) || !same(line[31], cint(16000, -223)) ||
      !same(line[63], cint(31000, -432)) || !same(line[29], cint(14500, -203)) || !same(line[64], cint(0, 0)))
    fail($sformatf("health model: ramp repair gave %0d %0d %0d %0d", line[0].re, line[30].re, line[31].re,
                   line[63].re));

  // A plane wave of 120 degrees a channel with a zero element at 5: both
  // estimates, one of them, the zero element as either neighbour, and the
  // linear fallback between the nearest good positions
  foreach (line[x]) begin
    real angle = 0.3 + 2.1 * x;
    line[x] = (x < NUM_CH) ? cint(int'(10000.0 * $cos(angle)), int'(10000.0 * $sin(angle))) : cint(0, 0);
  end
  line[5] = cint(0, 0);
  if (!same(line[10], cint(-7705, 6374)) || !same(line[49], cint(-8904, 4552)))
    fail("health model: plane wave stimulus");
  rdg_health_model::repair(line, ~channel_set('{1, 3, 6, 10, 20, 22, 40, 41, 47, 49, 50, 51}));
  if (!same(line[1], cint(3723, -3410)) || !same(line[3], cint(1201, -9927)) || !same(line[6], cint(4722, 1644)) ||
      !same(line[10], cint(-7711, 6367)) || !same(line[20], cint(-1112, -9938)) ||
      !same(line[22], cint(-8117, 5840)) || !same(line[40], cint(-8664, 4993)) ||
      !same(line[41], cint(63, -10000)) || !same(line[47], cint(399, -9992)) || !same(line[49], cint(4073, 5141)) ||
      !same(line[50], cint(-277, 4895)) || !same(line[51], cint(8331, 5530)))
    fail("health model: plane wave repair");
  if (rdg_health_model::reciprocal(3) != 21845 || rdg_health_model::reciprocal(63) != 1040)
    fail("health model: reciprocal table");
endtask

// -----------------------------------------------------------------------------
// Robustness
// -----------------------------------------------------------------------------
logic [15:0] robust_stream[AFE_PHASES * REC_LEN_MAX * NUM_CH + FIR_TAPS];

// Worst pixel error and RMS error of the model image against the clean float
// image, in dB below the peak, after the real gain that fits them best
function automatic void image_error(rdg_mig_model model, real ref_re[], real ref_im[], output real worst_db,
                                    output real rms_db);
  real dot = 0.0;
  real norm = 0.0;
  real gain;
  real peak = 0.0;
  real worst = 0.0;
  real energy = 0.0;
  foreach (ref_re[i]) begin
    dot  += ref_re[i] * model.image[i].re + ref_im[i] * model.image[i].im;
    norm += ref_re[i] * ref_re[i] + ref_im[i] * ref_im[i];
  end
  gain = dot / norm;
  foreach (ref_re[i]) begin
    real er = model.image[i].re - gain * ref_re[i];
    real ei = model.image[i].im - gain * ref_im[i];
    real mag = gain * $sqrt(ref_re[i] * ref_re[i] + ref_im[i] * ref_im[i]);
    peak    = (mag > peak) ? mag : peak;
    mag     = $sqrt(er * er + ei * ei);
    worst   = (mag > worst) ? mag : worst;
    energy += mag * mag;
  end
  worst_db = 20.0 * $log10(peak / worst);
  rms_db   = 20.0 * $log10(peak / $sqrt(energy / ref_re.size()));
endfunction

// Energies of the planted channels and the range of the others, against the median
function automatic void energy_spread(rdg_health_model::marks_t marks, bit [63:0] planted, string name);
  real low = 1.0e9;
  real high = 0.0;
  real median = (marks.median == 0) ? 1.0 : real'(marks.median);
  string text = "";
  for (int c = 0; c < NUM_CH; c++) begin
    real ratio = real'(marks.energy[c]) / median;
    if (planted[c]) text = {text, $sformatf(" %0d:%.3g", c, ratio)};
    else begin
      low  = (ratio < low) ? ratio : low;
      high = (ratio > high) ? ratio : high;
    end
  end
  $display("HEALTH %s: energy over median, planted%s, others %.3f to %.3f", name, text, low, high);
endfunction

// Point or speckle frame with four dead, two hot and 1% impulsive samples,
// generated into build/ at run time. +MODEL_ONLY leaves the block idle and
// measures the model alone. +PLANT=channels, impulses or none plants only
// those faults.
task automatic test_health_robust(string kind, int len);
  string     plant = "all";
  string     name;
  string     path;
  int        file;
  int        angle;
  int        file_len;
  int        size;
  int        threshold;
  int        spikes;
  int        dead_count;
  int        hot_count;
  int        channel;
  string     line;
  bit [63:0] dead = '0;
  bit [63:0] hot = '0;
  real       ref_re[];
  real       ref_im[];
  real       worst_db;
  real       rms_db;
  int samples = AFE_PHASES * len * NUM_CH;

  void'($value$plusargs("PLANT=%s", plant));
  name = $sformatf("health_%s_%0d_%s", kind, len, plant);
  path = {"build/cases/", name};
  if ($system($sformatf("python3 dv/py/gen_health_cases.py %s --scene %s --length %0d --plant %s --out build/cases",
                        name, kind, len, plant)) != 0) begin
    fail({"the stimulus generator failed for ", name});
    return;
  end
  $readmemh({path, "_afe.hex"}, robust_stream, 0, samples + FIR_TAPS - 1);
  file = $fopen({path, "_image.txt"}, "r");
  if (file == 0 || $isunknown(robust_stream[samples+FIR_TAPS-1]) || $fgets(line, file) == 0 ||
      $fscanf(file, "%d %d %d %d %d %d %d", angle, file_len, size, threshold, spikes, dead_count, hot_count) != 7 ||
      file_len != len) begin
    fail({"case ", name, " could not be read"});
    return;
  end
  for (int i = 0; i < dead_count + hot_count; i++) begin
    if ($fscanf(file, "%d", channel) != 1) fail("fault channel could not be parsed");
    if (i < dead_count) dead[channel] = 1'b1;
    else hot[channel] = 1'b1;
  end
  ref_re = new[size * LAT_SIZE];
  ref_im = new[size * LAT_SIZE];
  foreach (ref_re[i])
    if ($fscanf(file, "%f %f", ref_re[i], ref_im[i]) != 2) begin
      fail($sformatf("reference pixel %0d could not be parsed", i));
      $fclose(file);
      return;
    end
  $fclose(file);

  // Scene, taps and registers
  health_scene = new[AFE_PHASES * len];
  foreach (health_scene[n, c]) health_scene[n][c] = int'($signed(robust_stream[n*NUM_CH+c][ADC_W-1:0]));
  configure_ring(RING_BASE, stride_for(len), 2, len);
  env.apb.write(REG_IRQ_ENABLE, 32'h1FF);
  for (int k = 0; k < FIR_TAPS; k++) begin
    acq.fir_coef[k] = shortint'(robust_stream[samples+k]);
    env.apb.write(12'(REG_FIR_COEF + 4 * k), 32'(robust_stream[samples+k]));
  end
  acq.dc_shift = 15;
  env.apb.write(REG_ACQ_DC_SHIFT, 32'd15);
  // Floor above the noise of a dead element, dead below half the median
  // and hot above four times it
  write_health(health_params(threshold, 1024, 128, 1024));

  // Acquisition, marks against the planted channels
  if (health_model_only) begin
    results.delete();
    results.push_back(trial_record(acq.health));
    result_slot.delete();
    result_slot.push_back(acq.start());
    acq.finish(result_slot[0], 1'b1);
  end else begin
    env.apb.write(REG_CTRL, CTRL_ACQ_EN);
    queue_health_scene();
    predict();
    env.afe.drain();
    settle_acquisitions();
  end
  check_marks(0, dead, hot, name);
  $display("HEALTH %s: %0d spikes planted, impulse threshold %0d", name, spikes, threshold);
  energy_spread(results[0].marks, dead | hot, name);

  // Repaired job, and its image against the clean float image
  setup_jobs(32);
  add_health_job(job_desc(0, 0, 16'(angle), 1'b1, 1'b1, 1'b1, 1'b1));
  image_error(mig, ref_re, ref_im, worst_db, rms_db);
  $display("ROBUSTNESS %s: worst pixel error %.1f dB and RMS error %.1f dB below peak, target %.0f dB", name,
           worst_db, rms_db, ROBUST_TARGET_DB);
  if (worst_db < ROBUST_TARGET_DB)
    fail($sformatf("%s: repaired image %.1f dB below peak, target %.0f dB", name, worst_db, ROBUST_TARGET_DB));
  if (health_model_only) return;
  start_jobs();
  wait_jobs(len > 64 ? 400_000 : 60_000);
  check_jobs();
  check_health_counters();
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_health_test(string name);
  int len = 64;
  health_model_only = $test$plusargs("MODEL_ONLY");
  void'($value$plusargs("LEN=%d", len));
  case (name)
    "health_model":           test_health_model();
    "health_planted":         test_health_planted();
    "health_edges":           test_health_edges();
    "health_overranged":      test_health_overranged();
    "health_blanking":        test_health_blanking();
    "health_shadow":          test_health_shadow();
    "health_abort":           test_health_abort();
    "health_unusable":        test_health_unusable();
    "health_random":          test_health_random();
    "health_impulse_edges":   test_health_impulse_edges();
    "health_impulse_pairs":   test_health_impulse_pairs();
    "health_impulse_large":   test_health_impulse_large();
    "health_repair_phase":    test_health_repair_phase();
    "health_robust_points":   test_health_robust("points", len);
    "health_robust_speckle":  test_health_robust("speckle", len);
    default:                  test_not_modelled(name);
  endcase
endtask
