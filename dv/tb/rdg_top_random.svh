// =============================================================================
// rdg_top_random.svh : constrained-random top-level test
// =============================================================================

// The test runs in rounds. Each round queues a few acquisitions and jobs and
// ends when every job has ended and every slot has settled, so the model's
// slot table matches the block's at each round start. Outcomes that depend on
// timing are avoided by construction: acquisitions are dropped only in rounds
// whose jobs start after the acquisitions, and in rounds that overlap
// acquisitions and jobs every job takes the next record in order.

// Plusargs: +ROUNDS=n, +GRID_2N (band rule of the 2N grid), +NEW_FIELDS (SINC
// and TIME_OFFSET), +GEOMETRY_CHECK (ERR_GEOMETRY), +TOP_OF_MEMORY (buffers
// that end at 2^40), +JUNK_UNUSED (any address in unused buffers),
// +NO_OUTPUT (last angles with neither image), +PASS4_FAULTS (error
// responses on the compounder's reads and writes), +MAX_LOG2=n (largest record
// length drawn), +FORCE_MEM=n and +FORCE_CONTROL=n (the memory fault and
// control action of every round, by their position in rdg_round).

// -----------------------------------------------------------------------------
// Test state
// -----------------------------------------------------------------------------
localparam addr_t REGION_BYTES = 40'h00_0100_0000;

rdg_job_item   item;
int            rand_rounds = 8;
int            rand_record_len;
int            rand_max_log2;
bit            rand_grid_2n;
bit            rand_new_fields;
bit            rand_geometry_check;
bit            rand_top_of_memory;
bit            rand_junk_unused;
bit            rand_no_output;
bit            rand_pass4_faults;
int            force_mem = -1;
int            force_control = -1;
int            rand_desc_count;
addr_t         rand_ring_base;
addr_t         rand_ring_stride;
int            rand_ring_slots;
int            irq_enable;

// Frame state of the generator
bit            gen_frame_open;
int            gen_frame_left;
addr_t         gen_accum_addr;
bit [31:0]     gen_accum_size;
int            gen_accum_region;

// Geometry registers, and whether they fail the geometry check
int            geo_pitch = 5033;
int            geo_rate  = 19531;
bit            geo_bad;

// Round bookkeeping
int            round_first_job;
bit            round_inexact;
bit            round_fatal;
int            region_used[$];
longint        acq_count_base[5];
longint        sat_count_base;

// Expected status of each job of the round, and whether it is exact
typedef struct {
  rdg_job_model::desc_t desc;
  int                   item_fault;
  int                   placement;
  int                   code;
  bit                   exact;
  bit                   migrated;
} rand_job_t;

rand_job_t     round_jobs[$];

// -----------------------------------------------------------------------------
// Set-up
// -----------------------------------------------------------------------------
function automatic int draw_record_len(int max_log2);
  int len;
  int max_len = 1 << max_log2;
  randcase
    60: len = 64;
    20: len = $urandom_range(128, 80);
    12: len = $urandom_range(256, 144);
    6:  len = $urandom_range(512, 272);
    2:  len = $urandom_range(1024, 528);
  endcase
  len = len & ~15;
  return (len > max_len) ? max_len : len;
endfunction

function automatic int draw_region();
  int region;
  do region = $urandom_range(65535, 1);
  while (region inside {region_used} || region == gen_accum_region);
  region_used.push_back(region);
  return region;
endfunction

task automatic rand_configure();
  addr_t desc_base;
  rand_record_len = draw_record_len(rand_max_log2);
  rand_ring_slots = $urandom_range(MAX_SLOTS, 2);
  rand_ring_stride = addr_t'(SLOT_HDR_BYTES + 256 * rand_record_len + 1024 * $urandom_range(3, 0));
  rand_ring_base = addr_t'($urandom_range(2048, 0)) * 1024;
  rand_desc_count = $urandom_range(16, 8);
  desc_base = 40'h00_0080_0000 + addr_t'($urandom_range(16384, 0)) * 128;
  configure_ring(rand_ring_base, rand_ring_stride, rand_ring_slots, rand_record_len);
  write_fir(1'b1);
  irq_enable = $urandom_range(511, 0);
  env.apb.write(REG_IRQ_ENABLE, 32'(irq_enable));
  env.apb.write(REG_CTRL, CTRL_SEQ_EN | CTRL_ACQ_EN);
  setup_jobs(rand_desc_count);
  jobs.desc_base = desc_base;
  env.apb.write(REG_DESC_BASE_LO, desc_base[31:0]);
  env.apb.write(REG_DESC_BASE_HI, 32'(desc_base[39:32]));
  geo_pitch = 5033;
  geo_rate  = 19531;
  geo_bad   = 1'b0;
  gen_frame_open   = 1'b0;
  gen_accum_region = 0;
  foreach (acq_count_base[i]) acq_count_base[i] = 0;
  sat_count_base = 0;
  $display("RANDOM: L %0d, ring of %0d slots at %h stride %h, %0d descriptors at %h", rand_record_len,
           rand_ring_slots, rand_ring_base, rand_ring_stride, rand_desc_count, desc_base);
endtask

// -----------------------------------------------------------------------------
// Acquisitions
// -----------------------------------------------------------------------------
// One acquisition from a random scene, with its AFE fault
function automatic void queue_scene(rdg_scene scene);
  afe_instant_t instant = rdg_afe_drv::quiet();
  int instants = AFE_PHASES * acq.acq_len;
  instant.start_phase = scene.start_phase;
  env.afe.push(instant);
  for (int n = 0; n < instants; n++) begin
    instant = rdg_afe_drv::quiet();
    foreach (instant.sample[ch]) instant.sample[ch] = ADC_W'(scene.sample[n][ch]);
    if (n >= scene.fault_at && n < scene.fault_at + scene.fault_length) begin
      case (scene.fault)
        rdg_scene::AFE_STROBE_STOP: instant.strobe = 1'b0;
        rdg_scene::AFE_OVERRANGE:
        foreach (instant.ovr[ch]) begin
          instant.ovr[ch] = scene.ovr_channels[ch];
          if (scene.ovr_channels[ch]) instant.sample[ch] = (n % 2 == 0) ? 14'sd8191 : -14'sd8192;
        end
        default: ;
      endcase
    end
    if (n == scene.fault_at) begin
      case (scene.fault)
        rdg_scene::AFE_SHORT_FRAME: instant.frame_cycles = scene.fault_phase;
        rdg_scene::AFE_LOST_SYNC:   instant.strobe = 1'b0;
        rdg_scene::AFE_RESTART:     instant.start_phase = scene.fault_phase;
        default: ;
      endcase
    end
    env.afe.push(instant);
  end

  // A restart begins a second record, which is played out in full
  if (scene.fault == rdg_scene::AFE_RESTART)
    for (int n = 0; n < instants; n++) env.afe.push(rdg_afe_drv::noise(2000));
  repeat (2) env.afe.push(rdg_afe_drv::quiet());
endfunction

// Every slot of the round settles in the block as in the model
task automatic settle_round(int first_result);
  bit [31:0] value;
  int waited = 0;
  bit filling;
  do begin
    env.wait_cycles(64);
    waited += 64;
    env.apb.read(REG_SLOT_STATE, value);
    filling = 1'b0;
    for (int s = 0; s < acq.ring_slots; s++) if (value[2*s+:2] == SLOT_FILLING) filling = 1'b1;
  end while (filling && waited < 64 * AFE_PHASES * acq.acq_len + 20_000);
  if (filling) fail($sformatf("a slot is still FILLING %0d cycles into the round", waited));
  for (int n = first_result; n < result_slot.size(); n++) begin
    int slot = result_slot[n];
    if (slot < 0) continue;
    if (results[n].complete && !bus_error[slot]) check_slot_written(slot);
    env.sb.forget(acq.slot_addr(slot), acq.slot_limit(slot));
  end
endtask

// -----------------------------------------------------------------------------
// Jobs
// -----------------------------------------------------------------------------
function automatic rdg_job_model::desc_t item_desc(rdg_job_item job_item, bit [15:0] num);
  rdg_job_model::desc_t desc;
  desc.acq_num     = num;
  desc.first       = job_item.first;
  desc.last        = job_item.last;
  desc.bmode_en    = job_item.bmode_en;
  desc.cplx_en     = job_item.cplx_en;
  desc.angle       = job_item.angle;
  desc.sound_speed = job_item.sound_speed;
  desc.rec_len     = 11'(job_item.rec_len);
  desc.demod       = job_item.demod;
  desc.band_lo     = 11'(job_item.band_lo);
  desc.band_hi     = 11'(job_item.band_hi);
  desc.ch_mask     = job_item.ch_mask;
  for (int b = 0; b < 5; b++) begin
    desc.buf_addr[b] = job_item.buf_addr[b];
    desc.buf_size[b] = job_item.buf_size[b];
  end
  return desc;
endfunction

// Next job of the frame generator: frames of 1 to 32 angles, now and then
// an angle without FIRST outside a frame or a FIRST that abandons one
function automatic void next_frame_position(output bit first, output bit last);
  int pick = $urandom_range(99, 0);
  if (!gen_frame_open && pick < 3) begin
    first = 1'b0;
    last  = 1'($urandom_range(1, 0));
    return;
  end
  if (gen_frame_open && pick < 6) gen_frame_open = 1'b0;
  if (!gen_frame_open) begin
    randcase
      30: gen_frame_left = 1;
      50: gen_frame_left = $urandom_range(4, 2);
      15: gen_frame_left = $urandom_range(8, 5);
      5:  gen_frame_left = $urandom_range(MAX_ANGLES, 9);
    endcase
    first = 1'b1;
    gen_frame_open = 1'b1;
  end else begin
    first = 1'b0;
  end
  gen_frame_left--;
  last = (gen_frame_left <= 0);
  if (last) gen_frame_open = 1'b0;
endfunction

// Under Verilator the bucket of every dist is fixed before the solver runs,
// so a draw whose buckets conflict fails and is repeated
localparam int DRAW_TRIES = 50;

function automatic bit draw_item();
  for (int i = 0; i < DRAW_TRIES; i++) if (item.randomize()) return 1'b1;
  return 1'b0;
endfunction

// Draws, models and writes one job
task automatic rand_add_job(int number, bit legal_only, bit exact = 1'b1);
  rand_job_t entry;
  int        region;
  bit        first;
  bit        last;
  addr_t     status_line;

  next_frame_position(first, last);
  region = draw_region();
  item.fft_max_log2 = BUILD_FFT_MAX_LOG2;
  item.compound_en  = BUILD_COMPOUND_EN;
  item.record_len   = rand_record_len;
  item.fault_pct    = legal_only ? 0 : 20;
  item.grid_2n      = rand_grid_2n;
  item.new_fields   = rand_new_fields;
  item.allow_top    = rand_top_of_memory;
  item.junk_unused  = rand_junk_unused;
  item.allow_no_output = rand_no_output;
  item.first        = first;
  item.last         = last;
  item.region_base  = addr_t'(region) * REGION_BYTES;
  item.desc_base    = jobs.desc_base;
  item.desc_bytes   = addr_t'(DESC_BYTES * jobs.desc_count);
  item.ring_base    = acq.ring_base;
  item.ring_bytes   = acq.ring_stride * addr_t'(acq.ring_slots);
  if (!draw_item()) begin
    fail("the job item could not be randomized");
    return;
  end

  // Angles after the first share the frame's accumulator
  if (item.used[2]) begin
    if (first) begin
      gen_accum_addr   = addr_t'(item.buf_addr[2]);
      gen_accum_size   = item.buf_size[2];
      gen_accum_region = region;
    end else begin
      item.buf_addr[2] = 64'(gen_accum_addr);
      item.buf_size[2] = gen_accum_size;
    end
  end

  entry.desc       = item_desc(item, 16'(number));
  entry.item_fault = int'(item.fault);
  entry.placement  = int'(item.placement);
  if (geo_bad && jobs.check(entry.desc) inside {ST_DONE, ST_ERR_DEMOD, ST_ERR_BAND, ST_ERR_MASK, ST_ERR_ALIGN,
                                                  ST_ERR_SMALL, ST_ERR_OVERLAP})
    add_geometry_job(entry.desc);
  else add_job(entry.desc, 1'b1, exact);
  entry.code     = int'(last_low_exp[7:0]);
  entry.exact    = exact;
  entry.migrated = (entry.code == int'(ST_DONE));
  round_jobs.push_back(entry);

  // Fields that the model does not carry yet
  if (rand_new_fields) begin
    addr_t desc_addr = desc_entry(jobs_queued - 1);
    env.mem.poke32(desc_addr, env.mem.peek32(desc_addr) | (32'(item.sinc) << 20));
    env.mem.poke32(desc_addr + 'h18, 32'(unsigned'(item.time_offset)));
  end

  // Declared buffers are the only places the job may write
  status_line = desc_entry(jobs_queued - 1) + addr_t'(DESC_STATUS_OFS - 16);
  env.mon.allow(int'(WR_ID_STATUS), status_line, status_line + 32, "status");
  for (int b = 0; b < 5; b++) begin
    if (!item.used[b]) continue;
    env.mon.allow(b < 2 ? int'(WR_ID_DMA) : int'(WR_ID_COMP), addr_t'(entry.desc.buf_addr[b]),
                  41'(entry.desc.buf_addr[b][AXI_ADDR_W-1:0]) + 41'(entry.desc.buf_size[b]), $sformatf("buffer %0d", b));
  end
  if ($test$plusargs("VERBOSE"))
    $display("RANDOM: job %0d number %0d code %02h: %s", jobs_queued - 1, number, entry.code, item.describe());
endtask

// A job that fails the geometry check, which comes after the speed check
task automatic add_geometry_job(rdg_job_model::desc_t desc);
  addr_t status_addr = status_addr_of(jobs_queued);
  jobs.write_desc(env.mem, desc_entry(jobs_queued), desc);
  jobs.end_job(desc, ST_ERR_GEOMETRY);
  last_low_exp = rdg_job_model::status_low(ST_ERR_GEOMETRY, 3'd0, 1'b0, desc.acq_num);
  env.sb.expect_word_later(status_addr, last_low_exp);
  env.sb.allow(status_addr + 4, status_addr + 8, "status cycle count");
  jobs_err_exp++;
  jobs_queued++;
endtask

// Geometry registers between rounds: in range, or with +GEOMETRY_CHECK now
// and then out of range for every sound speed
task automatic draw_geometry();
  int low;
  int high;
  int pick = $urandom_range(99, 0);
  if (pick < (rand_geometry_check ? 60 : 80)) return;
  if (pick < (rand_geometry_check ? 75 : 100)) begin
    geo_rate  = $urandom_range(40000, 8000);
    low       = ((1 << 14) * 2000 + geo_rate - 1) / geo_rate;
    high      = ((1 << 18) * 1000 - 1) / geo_rate;
    geo_pitch = $urandom_range(high > 65535 ? 65535 : high, low);
    geo_bad   = 1'b0;
  end else if ($urandom_range(1, 0)) begin
    geo_rate  = $urandom_range(65535, 1);
    geo_pitch = $urandom_range(((1 << 14) * 1000 - 1) / geo_rate, 1);
    geo_bad   = 1'b1;
  end else begin
    geo_rate  = $urandom_range(65535, 8001);
    geo_pitch = ((1 << 18) * 2000 + geo_rate - 1) / geo_rate;
    geo_bad   = 1'b1;
  end
  $display("RANDOM: ARRAY_PITCH %0d, ADC_RATE %0d%s", geo_pitch, geo_rate, geo_bad ? ", out of range" : "");
  env.apb.write(12'h064, 32'(geo_pitch));
  env.apb.write(12'h068, 32'(geo_rate));
  mig.pitch = geo_pitch;
  mig.rate  = geo_rate;
endtask

// End of a buffer for the scoreboard, whose addresses stop at 2^40 - 1
function automatic addr_t buffer_limit(rdg_job_model::desc_t desc, int b);
  bit [AXI_ADDR_W:0] limit = 41'(desc.buf_addr[b][AXI_ADDR_W-1:0]) + 41'(desc.buf_size[b]);
  return limit[AXI_ADDR_W] ? '1 : addr_t'(limit);
endfunction

// Number that no slot holds and that the counter has passed
function automatic int junk_number();
  int lowest = acq.next_num;
  for (int s = 0; s < acq.ring_slots; s++)
    if (acq.state[s] != SLOT_FREE && rdg_job_model::older(16'(acq.number[s]), 16'(lowest))) lowest = acq.number[s];
  return (lowest - 1 - $urandom_range(200, 0)) & 16'hFFFF;
endfunction

// -----------------------------------------------------------------------------
// Memory faults on a job's traffic
// -----------------------------------------------------------------------------
// Picks the burst by client on the last job of the round and returns the
// pass that sees the error, or 0 when the job does not use that client
function automatic int job_mem_fault(rdg_round cfg, rand_job_t job, output addr_t base, output bit on_read);
  rdg_job_model::desc_t desc = job.desc;
  bit bmode = BUILD_COMPOUND_EN && desc.last && desc.bmode_en;
  bit cplx  = desc.cplx_en && (desc.last || !BUILD_COMPOUND_EN);
  bit client_used[rdg_round::MEM_IMAGE_WRITE+1];
  client_used[rdg_round::MEM_COMP_READ]   = BUILD_COMPOUND_EN && !desc.first;
  client_used[rdg_round::MEM_COMP_WRITE]  = BUILD_COMPOUND_EN && !desc.last;
  client_used[rdg_round::MEM_IMAGE_WRITE] = bmode || cplx;
  on_read = 1'b0;
  base    = addr_t'(desc.buf_addr[1]);
  if (cfg.mem_fault == rdg_round::MEM_DMA_READ) begin
    on_read = 1'b1;
    return 3;
  end
  if (!(cfg.mem_fault inside {rdg_round::MEM_COMP_READ, rdg_round::MEM_COMP_WRITE, rdg_round::MEM_IMAGE_WRITE}))
    return 2;

  // A pass-4 client that the job does not use gives way to one that it does
  for (int k = 0; k < 3; k++) begin
    int client = int'(rdg_round::MEM_COMP_READ) + (int'(cfg.mem_fault) - int'(rdg_round::MEM_COMP_READ) + k) % 3;
    if (!client_used[client]) continue;
    case (client)
      rdg_round::MEM_COMP_READ: begin
        base    = addr_t'(desc.buf_addr[2]);
        on_read = 1'b1;
      end
      rdg_round::MEM_COMP_WRITE: base = addr_t'(desc.buf_addr[2]);
      default: base = addr_t'(bmode ? desc.buf_addr[3] : desc.buf_addr[4]);
    endcase
    return 4;
  end
  return 2;
endfunction

// -----------------------------------------------------------------------------
// Round
// -----------------------------------------------------------------------------
// Returns once job index of the round runs, or has already ended
task automatic wait_running(int index, int max_cycles);
  bit [31:0] status;
  bit [31:0] done;
  bit [31:0] errs;
  int ended = jobs_done_exp + jobs_err_exp - round_jobs.size() + index + 1;
  int waited = 0;
  do begin
    env.wait_cycles(4);
    waited += 4;
    env.apb.read(REG_STATUS, status);
    env.apb.read(REG_CNT_JOBS_DONE, done);
    env.apb.read(REG_CNT_JOBS_ERR, errs);
  end while (!(status[0] && status[31:16] == round_jobs[index].desc.acq_num) && int'(done + errs) < ended &&
             waited < max_cycles);
endtask

task automatic shadow_writes(bit acquisition);
  bit [11:0] regs[$];
  bit [31:0] saved[$];
  if (acquisition) regs = '{REG_ACQ_LEN, REG_ACQ_BLANK, REG_ACQ_DC_SHIFT, 12'(REG_FIR_COEF + 4 * $urandom_range(31, 0))};
  else regs = '{12'h080, 12'h084, 12'h088, REG_OUT_EXP};
  foreach (regs[i]) begin
    bit [31:0] value;
    env.apb.read(regs[i], value);
    saved.push_back(value);
    env.apb.write(regs[i], $urandom);
  end
  foreach (regs[i]) env.apb.write(regs[i], saved[i]);
endtask

task automatic rand_round(int round);
  rdg_round     cfg = new();
  rdg_scene     scene;
  int           first_result = results.size();
  int           numbers[$];
  int           next;
  int           fault_job = -1;
  int           fault_pass = 0;
  addr_t        fault_base;
  bit           fault_read;
  bit [1:0]     resp;
  int           wait_budget;
  bit [31:0]    value;
  longint       push_cycle;
  int           spare_slots;
  bit           drawn;

  cfg.free_slots = acq.ring_slots - acq.used;
  cfg.max_jobs   = jobs.desc_count - 1 < 6 ? jobs.desc_count - 1 : 6;
  cfg.pass4_faults = rand_pass4_faults;
  cfg.force_mem    = force_mem;
  cfg.force_control = force_control;
  drawn = 1'b0;
  for (int i = 0; i < DRAW_TRIES && !drawn; i++)
    drawn = cfg.randomize();
  if (!drawn) begin
    fail("the round could not be randomized");
    return;
  end
  resp = cfg.decerr ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
  if (cfg.acquisitions == 0 && cfg.mem_fault inside {rdg_round::MEM_ACQ_DATA, rdg_round::MEM_ACQ_HEADER})
    cfg.mem_fault = rdg_round::MEM_NONE;
  if (cfg.jobs == 0 && cfg.mem_fault > rdg_round::MEM_ACQ_HEADER) cfg.mem_fault = rdg_round::MEM_NONE;
  $display("RANDOM: round %0d, %0d acquisitions, %0d jobs, overlap %0b, full ring %0b, %s, %s", round,
           cfg.acquisitions, cfg.jobs, cfg.overlap, cfg.full_ring, cfg.control.name(), cfg.mem_fault.name());
  cov.sample_round(int'(cfg.control), cfg.full_ring ? 2 : int'(cfg.overlap));

  env.mem.aw_ready_pct = cfg.aw_ready_pct;
  env.mem.w_ready_pct  = cfg.w_ready_pct;
  env.mem.ar_ready_pct = cfg.ar_ready_pct;
  env.mem.r_gap_pct    = cfg.r_gap_pct;
  env.mem.rd_lat_min   = cfg.rd_lat_min;
  env.mem.rd_lat_max   = cfg.rd_lat_max;
  env.mem.b_lat_min    = cfg.b_lat_min;
  env.mem.b_lat_max    = cfg.b_lat_max;
  env.mem.clear_errors();
  env.sb.clear_windows();
  env.mon.clear();
  draw_geometry();
  env.mon.allow(int'(WR_ID_ACQ), acq.ring_base, acq.ring_base + acq.ring_stride * addr_t'(acq.ring_slots), "ring");
  if (gen_frame_open && gen_accum_region != 0) region_used = '{gen_accum_region};
  else region_used.delete();
  round_jobs.delete();
  round_inexact = 1'b0;
  round_fatal   = 1'b0;
  round_first_job = jobs_queued;
  foreach (bus_error[s]) bus_error[s] = 1'b0;

  // Acquisitions, with an error on the first one's bursts
  if (cfg.mem_fault inside {rdg_round::MEM_ACQ_DATA, rdg_round::MEM_ACQ_HEADER} && acq.state[acq.newest] == SLOT_FREE) begin
    int slot = acq.newest;
    addr_t hit = (cfg.mem_fault == rdg_round::MEM_ACQ_HEADER) ? acq.slot_addr(slot)
                                                                : acq.element_addr(slot, 16 * $urandom_range(3, 0), 16 * $urandom_range(acq.acq_len / 16 - 1, 0));
    env.mem.add_error(hit, hit + 512, resp, 1'b0, 1'b1);
    bus_error[slot] = 1'b1;
    cov.sample_mem(int'(cfg.mem_fault), int'(resp));
  end
  // A restart takes a second slot, which must be free when acquisitions and
  // jobs overlap, or the drop would depend on when the jobs release slots
  push_cycle = ctl.cycle;
  spare_slots = cfg.free_slots - cfg.acquisitions;
  for (int a = 0; a < cfg.acquisitions; a++) begin
    scene = new();
    scene.instants   = AFE_PHASES * acq.acq_len;
    scene.no_restart = cfg.overlap && spare_slots <= 0;
    scene.clean_only = cfg.control == rdg_round::CTRL_ACQ_WRITES && a == 0;
    drawn = 1'b0;
    for (int i = 0; i < DRAW_TRIES && !drawn; i++)
      drawn = scene.randomize();
    if (!drawn) begin
      fail("the scene could not be randomized");
      return;
    end
    cov.sample_afe(int'(scene.fault), scene.start_phase, int'(scene.kind));
    if (scene.fault == rdg_scene::AFE_RESTART) spare_slots--;
    if ($test$plusargs("VERBOSE"))
      $display("RANDOM: scene %s, %s at instant %0d, start phase %0d", scene.kind.name(), scene.fault.name(),
               scene.fault_at, scene.start_phase);
    queue_scene(scene);
  end
  for (int i = 0; i < acq.ring_slots; i++) begin
    int s = (acq.oldest + i) % acq.ring_slots;
    if (acq.state[s] == SLOT_FILLED || acq.state[s] == SLOT_DAMAGED) numbers.push_back(acq.number[s]);
  end
  predict();
  for (int n = first_result; n < results.size(); n++) begin
    int slot = result_slot[n];
    bit good = results[n].complete && results[n].flags == 0 && !(slot >= 0 && bus_error[slot]);
    if (slot >= 0 && bus_error[slot] && cfg.mem_fault == rdg_round::MEM_ACQ_DATA)
      env.sb.forget(acq.slot_addr(slot), acq.slot_addr(slot) + addr_t'(SLOT_HDR_BYTES));
    acq.finish(slot, good);
    numbers.push_back(n);
    if ($test$plusargs("VERBOSE"))
      $display("RANDOM: record %0d in slot %0d, complete %0b, flags %b", n, slot, results[n].complete, results[n].flags);
  end
  if (!cfg.overlap) begin
    env.afe.drain();
    settle_round(first_result);
  end

  // Jobs take the records left from earlier rounds, then the round's own,
  // in order. Jobs of a round that overlaps acquisitions all pass their
  // checks, so that no record is released as stale while it is filling.
  if (cfg.mem_fault == rdg_round::MEM_FETCH || cfg.mem_fault == rdg_round::MEM_STATUS)
    fault_job = $urandom_range(cfg.jobs - 1, 0);
  next = 0;
  for (int j = 0; j < cfg.jobs; j++) begin
    int number;
    bit legal = cfg.overlap || cfg.control == rdg_round::CTRL_ABORT;
    if (!cfg.overlap && j < cfg.stale_jobs && next + 1 < numbers.size()) next++;
    if (next < numbers.size()) number = numbers[next++];
    else number = junk_number();

    // A fatal error closes the frame: before the job whose fetch fails,
    // after the job whose status write fails
    if (j == fault_job && cfg.mem_fault == rdg_round::MEM_FETCH) jobs.frame_open = 1'b0;
    rand_add_job(number, legal || j == cfg.jobs - 1, 1'b1);
    if (j == fault_job && cfg.mem_fault == rdg_round::MEM_STATUS) jobs.frame_open = 1'b0;
  end

  // Memory fault on the traffic of one job
  if (fault_job >= 0) begin
    fault_base = desc_entry(round_first_job + fault_job);
    if (cfg.mem_fault == rdg_round::MEM_FETCH) env.mem.add_error(fault_base, fault_base + 128, resp, 1'b1, 1'b0);
    else env.mem.add_error(fault_base + 96, fault_base + 128, resp, 1'b0, 1'b1);
    round_fatal = 1'b1;
    cov.sample_mem(int'(cfg.mem_fault), int'(resp));
  end else if (round_jobs.size() > 0 && round_jobs[$].migrated && cfg.control == rdg_round::CTRL_ABORT) begin
    fault_job  = round_jobs.size() - 1;
    fault_pass = -1;
    prepare_cut_job(fault_job, fault_pass, resp);
  end else if (cfg.mem_fault > rdg_round::MEM_ACQ_HEADER && round_jobs[$].migrated) begin
    fault_job  = round_jobs.size() - 1;
    fault_pass = job_mem_fault(cfg, round_jobs[fault_job], fault_base, fault_read);
    cov.sample_mem(fault_pass == 2 ? int'(rdg_round::MEM_DMA_WRITE) : int'(cfg.mem_fault), int'(resp));
    prepare_cut_job(fault_job, fault_pass, resp);
  end

  // Start, with the round's control action beside it
  if (cfg.jobs > 0) env.apb.write(REG_DESC_TAIL, 32'(jobs_queued % jobs.desc_count));
  wait_budget = 20_000 + 60_000 * cfg.jobs * (rand_record_len > 64 ? rand_record_len / 64 : 1);
  case (cfg.control)
    rdg_round::CTRL_RESET: begin
      env.wait_cycles(cfg.control_delay);
      rand_reset();
      return;
    end
    rdg_round::CTRL_ACQ_WRITES: if (cfg.acquisitions > 0) begin
      int waited = 0;
      do begin
        env.wait_cycles(4);
        waited += 4;
        env.apb.read(REG_STATUS, value);
      end while (!value[2] && waited < 20_000);

      // Only while the first record is well inside its window
      if (ctl.cycle - push_cycle < longint'(AFE_PHASES * AFE_PHASES * acq.acq_len / 2)) shadow_writes(1'b1);
    end
    rdg_round::CTRL_FRAME_WRITES: begin
      int target = -1;
      foreach (round_jobs[j]) begin
        if (round_jobs[j].desc.first) target = -1;
        else if (target < 0) target = j;
      end
      if (target >= 0) begin
        wait_running(target, wait_budget);
        shadow_writes(1'b0);
      end
    end
    rdg_round::CTRL_ABORT: if (fault_pass < 0) begin
      wait_running(fault_job, wait_budget);
      env.wait_cycles(40 + cfg.control_delay / 4);
      env.apb.write(REG_CTRL, CTRL_SEQ_EN | CTRL_ACQ_EN | CTRL_ABORT);
    end
    default: ;
  endcase

  // The error range is set once the job runs, because the angles before it
  // share its accumulator
  if (fault_pass > 0) begin
    wait_running(fault_job, wait_budget);
    env.mem.add_error(fault_base, fault_base + 1024, resp, fault_read, !fault_read);
  end

  // Fatal errors stop the sequencer until a restart
  if (round_fatal) begin
    int waited = 0;
    bit [31:0] fatal;
    do begin
      env.wait_cycles(64);
      waited += 64;
      env.apb.read(REG_STATUS, value);
    end while (!value[1] && waited < wait_budget);
    env.apb.read(REG_FATAL_STATUS, fatal);
    if (fatal != {3'd0, 13'((round_first_job + fault_job) % jobs.desc_count), 8'd0,
                  cfg.mem_fault == rdg_round::MEM_FETCH ? 8'(ST_FATAL_FETCH) : 8'(ST_FATAL_STATUS)})
      fail($sformatf("FATAL_STATUS %h after an error on job %0d", fatal, round_first_job + fault_job));
    env.mem.clear_errors();
    env.apb.write(REG_CTRL, CTRL_SEQ_EN | CTRL_ACQ_EN | CTRL_SEQ_RESTART);
  end

  // Outcomes that the model leaves open: a job cut by an error or abort
  if (fault_job >= 0 && !round_fatal) finish_cut_job(fault_job, fault_pass);

  env.afe.drain();
  settle_round(first_result);
  wait_jobs(wait_budget);
  check_round();
endtask

// A job cut by a memory error or an abort: its status code is known, its
// PASS and SAT bits only for an error, and its buffers are partly written
function automatic void prepare_cut_job(int index, int pass, bit [1:0] resp);
  rand_job_t job = round_jobs[index];
  addr_t     status_addr = status_addr_of(round_first_job + index);
  env.sb.forget(status_addr, status_addr + 4);
  if (pass >= 0) begin
    bit [7:0] code = (resp == AXI_RESP_DECERR) ? 8'(ST_ERR_DECERR) : 8'(ST_ERR_SLVERR);
    env.sb.expect_byte(status_addr, code);
    env.sb.expect_byte(status_addr + 2, 8'(job.desc.acq_num));
    env.sb.expect_byte(status_addr + 3, 8'(job.desc.acq_num >> 8));
    env.sb.allow(status_addr + 1, status_addr + 2, "status SAT of the failed job");
    jobs_done_exp--;
    jobs_err_exp++;
    round_jobs[index].code = int'(code);
  end else begin
    env.sb.allow(status_addr, status_addr + 4, "status of the aborted job");
  end
  round_jobs[index].exact = 1'b0;
  round_inexact = 1'b1;
  for (int b = 0; b < 5; b++)
    env.sb.allow(addr_t'(job.desc.buf_addr[b]), buffer_limit(job.desc, b), "buffers of the cut job");
endfunction

task automatic finish_cut_job(int index, int pass);
  rand_job_t job = round_jobs[index];
  bit [31:0] last;

  // Wait for its end and read the outcome
  wait_jobs(400_000);
  env.apb.read(REG_LAST_STATUS_LO, last);
  if (pass > 0 && (last[7:0] != round_jobs[index].code || last[10:8] != 3'(pass)))
    fail($sformatf("status %h of the job with an error in pass %0d", last, pass));
  if (pass < 0) begin
    if (last[7:0] == 8'(ST_ERR_ABORT)) begin
      jobs_done_exp--;
      jobs_err_exp++;
      round_jobs[index].code = int'(ST_ERR_ABORT);
    end else if (last[7:0] != 8'(ST_DONE)) begin
      fail($sformatf("status %h of the aborted job", last));
    end
  end
  if (last[31:16] != job.desc.acq_num) fail($sformatf("status %h of the cut job names another record", last));
  last_low_exp = last;
  if (round_jobs[index].code != int'(ST_DONE)) begin
    for (int b = 0; b < 5; b++) env.sb.forget(addr_t'(job.desc.buf_addr[b]), buffer_limit(job.desc, b));
    if (!job.desc.last) jobs.frame_failed = 1'b1;
  end
endtask

// Registers, counters and interrupt at the end of a round
task automatic check_round();
  bit [31:0] irq_status;
  bit [31:0] counts[6];
  bit [8:0]  irq_exp = '0;
  longint    sat_now = 0;
  int        round_done = 0;
  int        round_err = 0;

  env.wait_cycles(64);
  foreach (round_jobs[j]) begin
    if (round_jobs[j].code == int'(ST_DONE)) round_done++;
    else round_err++;
    cov.sample_job(round_jobs[j].code, rdg_job_model::axial_size(int'(round_jobs[j].desc.rec_len)),
                   round_jobs[j].desc.first, round_jobs[j].desc.last, round_jobs[j].placement,
                   round_jobs[j].desc.bmode_en, round_jobs[j].desc.cplx_en, int'(round_jobs[j].desc.angle));
  end
  void'(env.sb.check_complete('0, '1, "round outputs"));
  env.apb.read_check(REG_CNT_JOBS_DONE, 32'(jobs_done_exp), '1, 1'b0, "CNT_JOBS_DONE");
  env.apb.read_check(REG_CNT_JOBS_ERR, 32'(jobs_err_exp), '1, 1'b0, "CNT_JOBS_ERR");
  if (round_jobs.size() > 0) env.apb.read_check(REG_LAST_STATUS_LO, last_low_exp, '1, 1'b0, "LAST_STATUS_LO");
  env.apb.read_check(REG_CNT_SLOT_STALE, 32'(jobs.cnt_stale), '1, 1'b0, "CNT_SLOT_STALE");
  env.apb.read_check(REG_SLOT_STATE, 32'(acq.slot_state_word()), '1, 1'b0, "SLOT_STATE");
  env.apb.read_check(REG_DESC_HEAD, 32'(jobs_queued % jobs.desc_count), '1, 1'b0, "DESC_HEAD");
  env.apb.read_check(REG_STATUS, 32'h0, 32'h7, 1'b0, "STATUS idle");

  // Saturation counters of the job units, taken as read after a cut job
  for (int u = 0; u < 6; u++) begin
    env.apb.read(REG_CNT_FFT_SAT + 12'(4 * u), counts[u]);
    if (!round_inexact && counts[u] != 32'(sat_exp[u]))
      fail($sformatf("saturation counter %0d of the job units: %0d, expected %0d", u, counts[u], sat_exp[u]));
    sat_exp[u] = longint'(counts[u]);
    sat_now += longint'(counts[u]);
  end

  // Acquisition registers
  env.apb.read_check(REG_ACQ_NEXT_NUM, 32'(acq.next_num), '1, 1'b0, "ACQ_NEXT_NUM");
  env.apb.read_check(REG_CNT_ACQ_DONE, 32'(acq.cnt_done), '1, 1'b0, "CNT_ACQ_DONE");
  env.apb.read_check(REG_CNT_ACQ_DROP, 32'(acq.cnt_drop), '1, 1'b0, "CNT_ACQ_DROP");
  env.apb.read_check(REG_CNT_ACQ_DMG, 32'(acq.cnt_damaged), '1, 1'b0, "CNT_ACQ_DAMAGED");
  env.apb.read_check(REG_CNT_SHORT, 32'(acq.cnt_short_frame), '1, 1'b0, "CNT_SHORT_FRAME");
  env.apb.read_check(REG_CNT_LOST, 32'(acq.cnt_lost_sync), '1, 1'b0, "CNT_LOST_SYNC");
  env.apb.read_check(REG_CNT_DC_SAT, 32'(acq.cnt_dc_sat), '1, 1'b0, "CNT_DC_SAT");
  env.apb.read_check(REG_CNT_DDC_SAT, 32'(acq.cnt_ddc_sat), '1, 1'b0, "CNT_DDC_SAT");
  for (int n = 0; n < 4; n++) begin
    int ch = $urandom_range(NUM_CH - 1, 0);
    env.apb.write(REG_CH_SEL, 32'(ch));
    env.apb.read_check(REG_CH_OVR, 32'(acq.ch_ovr[ch] > 65535 ? 65535 : acq.ch_ovr[ch]), '1, 1'b0,
                       $sformatf("CH_OVR %0d", ch));
    env.apb.read_check(REG_CH_DDC_SAT, 32'(acq.ch_ddc_sat[ch]), '1, 1'b0, $sformatf("CH_DDC_SAT %0d", ch));
    env.apb.read_check(REG_CH_DC_SAT, 32'(acq.ch_dc_sat[ch]), '1, 1'b0, $sformatf("CH_DC_SAT %0d", ch));
  end

  // Interrupt sources raised in this round
  irq_exp[IRQ_JOB_DONE]    = round_done > 0;
  irq_exp[IRQ_JOB_ERR]     = round_err > 0;
  irq_exp[IRQ_ACQ_DONE]    = longint'(acq.cnt_done) > acq_count_base[0];
  irq_exp[IRQ_ACQ_DROP]    = longint'(acq.cnt_drop) > acq_count_base[1];
  irq_exp[IRQ_ACQ_DAMAGED] = longint'(acq.cnt_damaged) > acq_count_base[2];
  irq_exp[IRQ_AFE_SYNC]    = longint'(acq.cnt_short_frame + acq.cnt_lost_sync) > acq_count_base[3];
  irq_exp[IRQ_SAT]         = longint'(acq.cnt_dc_sat + acq.cnt_ddc_sat) > acq_count_base[4] || sat_now > sat_count_base;
  irq_exp[IRQ_SEQ_STOP]    = round_fatal;
  irq_exp[IRQ_DESC_EMPTY]  = round_jobs.size() > 0;
  env.apb.read(REG_IRQ_STATUS, irq_status);
  if (irq_status[8:0] != irq_exp) fail($sformatf("IRQ_STATUS %h, expected %h", irq_status, irq_exp));
  if (irq !== |(irq_status[8:0] & 9'(irq_enable))) fail($sformatf("o_irq %b with IRQ_STATUS %h", irq, irq_status));
  env.apb.write(REG_IRQ_STATUS, 32'h1FF);
  irq_enable = $urandom_range(511, 0);
  env.apb.write(REG_IRQ_ENABLE, 32'(irq_enable));
  env.wait_cycles(4);
  if (irq !== 1'b0) fail("o_irq high after every source was cleared");
  acq_count_base = '{acq.cnt_done, acq.cnt_drop, acq.cnt_damaged, acq.cnt_short_frame + acq.cnt_lost_sync,
                     acq.cnt_dc_sat + acq.cnt_ddc_sat};
  sat_count_base = sat_now;

  // Expectations of this round are done with
  env.sb.forget('0, '1);
  env.sb.clear_windows();
endtask

// Reset in mid-traffic: an APB read and an AFE start pulse in the first
// cycle after it, then the whole set-up again
task automatic rand_reset();
  env.assert_reset();
  env.afe.pending.delete();
  env.release_reset($urandom_range(8, 1), 1'b1);
  env.apb.read_check(REG_STATUS, 32'h0, '1, 1'b0, "STATUS in the first cycle after reset");
  env.wait_cycles(16);
  env.apb.read_check(REG_ACQ_NEXT_NUM, 32'h0, '1, 1'b0, "ACQ_NEXT_NUM after a start pulse refused by ACQ_EN");
  env.apb.read_check(REG_IRQ_STATUS, 32'h0, '1, 1'b0, "IRQ_STATUS after reset");
  acq.reset();
  forget_predictions();
  env.release_cycle = ctl.cycle;
  env.sb.clear_windows();
  env.sb.forget('0, '1);
  env.mem.clear_errors();
  round_jobs.delete();
  rand_configure();

  // The front-end counters of the model start again from the new stream
  predict();
endtask

// -----------------------------------------------------------------------------
// Test
// -----------------------------------------------------------------------------
task automatic test_random();
  void'($value$plusargs("ROUNDS=%d", rand_rounds));
  rand_max_log2 = BUILD_FFT_MAX_LOG2;
  void'($value$plusargs("MAX_LOG2=%d", rand_max_log2));
  if (rand_max_log2 > BUILD_FFT_MAX_LOG2) rand_max_log2 = BUILD_FFT_MAX_LOG2;
  rand_grid_2n        = $test$plusargs("GRID_2N");
  rand_new_fields     = $test$plusargs("NEW_FIELDS");
  rand_geometry_check = $test$plusargs("GEOMETRY_CHECK");
  rand_top_of_memory  = $test$plusargs("TOP_OF_MEMORY");
  rand_junk_unused    = $test$plusargs("JUNK_UNUSED");
  rand_no_output      = $test$plusargs("NO_OUTPUT");
  rand_pass4_faults   = $test$plusargs("PASS4_FAULTS");
  void'($value$plusargs("FORCE_MEM=%d", force_mem));
  void'($value$plusargs("FORCE_CONTROL=%d", force_control));
  item = new();
  env.mon.windows_on = 1'b1;
  rand_configure();
  for (int round = 0; round < rand_rounds; round++) rand_round(round);
  round_jobs.delete();
  round_inexact = 1'b1;
  round_fatal   = 1'b0;
  check_round();
  $display("RANDOM: %0d jobs, %0d done and %0d with an error", jobs_queued, jobs_done_exp, jobs_err_exp);

  // Under Verilator get_coverage() returns 0, and coverage is read from its data file
  $display("COVERAGE: jobs %0.1f%%, AFE %0.1f%%, memory faults %0.1f%%, rounds %0.1f%%, ports %0.1f%%",
           cov.cg_job.get_coverage(), cov.cg_afe.get_coverage(), cov.cg_mem.get_coverage(),
           cov.cg_round.get_coverage(), cov.cg_ports.get_coverage());
endtask
