// =============================================================================
// rdg_top_tests_err.svh : bus errors, aborts, resets and register fields
// =============================================================================

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
// Plusarg +RESP=decerr selects DECERR, SLVERR otherwise
function automatic bit [1:0] error_resp();
  string name = "slverr";
  void'($value$plusargs("RESP=%s", name));
  return (name == "decerr") ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
endfunction

function automatic string resp_name(bit [1:0] resp);
  return (resp == AXI_RESP_DECERR) ? "DECERR" : "SLVERR";
endfunction

// Sequencer running on an empty ring, one record in the ring
task automatic start_idle_sequencer();
  record_acquisitions(64, 1, 4);
  setup_jobs(32);
  start_jobs();
endtask

// A job whose number is the next acquisition's, with its record taken first
task automatic next_record();
  if (jobs_queued > 0) more_acquisitions(1);
endtask

// Queues a job that ends with code in pass; its buffers are left unchecked
task automatic queue_ending_job(rdg_job_model::desc_t desc, status_code_e code);
  int index = jobs_queued;
  add_job(desc, 1'b0, 1'b0);
  last_low_exp[7:0] = 8'(code);
  jobs_done_exp--;
  jobs_err_exp++;
  env.sb.forget(status_addr_of(index), status_addr_of(index) + 1);
  env.sb.expect_byte(status_addr_of(index), 8'(code));
  for (int b = 0; b < 5; b++)
    env.sb.allow(addr_t'(desc.buf_addr[b]), addr_t'(desc.buf_addr[b]) + BUF_BYTES, "buffers of a job that ends early");
endtask

// Runs the queued jobs and checks the last status word's code and pass
task automatic finish_ending_job(status_code_e code, int pass, string what);
  bit [31:0] last;
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued % jobs.desc_count));
  wait_jobs(60_000);
  env.apb.read(REG_LAST_STATUS_LO, last);
  $display("ENDING JOB %s: status %h", what, last);
  if (last[7:0] != 8'(code) || int'(last[10:8]) != pass || last[31:16] != last_low_exp[31:16])
    fail($sformatf("%s: status %h, expected code %h in pass %0d", what, last, code, pass));
  last_low_exp = last;
  check_jobs(1'b0);
endtask

// One job with an error response on the 512 bytes from base
task automatic run_bus_error_job(rdg_job_model::desc_t desc, addr_t base, bit on_read, bit [1:0] resp, int pass,
                                 string what);
  status_code_e code = (resp == AXI_RESP_DECERR) ? ST_ERR_DECERR : ST_ERR_SLVERR;
  longint       errors_before = on_read ? env.mem.rd_err_bursts : env.mem.wr_err_bursts;
  env.mem.add_error(base, base + 512, resp, on_read, !on_read);
  queue_ending_job(desc, code);
  finish_ending_job(code, pass, {resp_name(resp), " on ", what});
  if ((on_read ? env.mem.rd_err_bursts : env.mem.wr_err_bursts) == errors_before)
    fail($sformatf("%s: no burst got the error response, so the case was not reached", what));
  env.mem.clear_errors();
endtask

// A clean one-angle job after the failed ones, bit-exact
task automatic run_clean_job();
  next_record();
  add_job(job_desc(jobs_queued, 16'(jobs_queued), random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued % jobs.desc_count));
  wait_jobs(60_000);
  check_jobs(1'b0);
endtask

// -----------------------------------------------------------------------------
// Error responses on the tiled DMA in every pass
// -----------------------------------------------------------------------------
// At L = 64 and a band of 64 bins M1 fills the first 16 KiB of scratch A and
// M3 its first 32 KiB, so an error above 16 KiB hits only M3.
task automatic test_job_err_dma();
  localparam addr_t M3_ONLY = 40'h4800;
  bit [1:0] resp = error_resp();
  start_idle_sequencer();
  for (int k = 0; k < 7; k++) begin
    rdg_job_model::desc_t desc;
    addr_t scratch_a;
    addr_t scratch_b;
    next_record();
    desc      = job_desc(jobs_queued, 16'(jobs_queued), random_angle(), 1'b1, 1'b1, 1'b1, 1'b1);
    scratch_a = addr_t'(desc.buf_addr[0]);
    scratch_b = addr_t'(desc.buf_addr[1]);
    case (k)
      0: run_bus_error_job(desc, acq.element_addr(result_slot[jobs_queued], 16, 16), 1'b1, resp, 1,
                           "the record read of pass 1");
      1: run_bus_error_job(desc, scratch_a + 40'h800, 1'b0, resp, 1, "the M1 write of pass 1");
      2: run_bus_error_job(desc, scratch_a + 40'h800, 1'b1, resp, 2, "the M1 read of pass 2");
      3: run_bus_error_job(desc, scratch_b + 40'h800, 1'b0, resp, 2, "the M2 write of pass 2");
      4: run_bus_error_job(desc, scratch_b + 40'h800, 1'b1, resp, 3, "the M2 read of pass 3");
      5: run_bus_error_job(desc, scratch_a + M3_ONLY, 1'b0, resp, 3, "the M3 write of pass 3");
      default: run_bus_error_job(desc, scratch_a + M3_ONLY, 1'b1, resp, 4, "the M3 read of pass 4");
    endcase
  end
  run_clean_job();
endtask

// -----------------------------------------------------------------------------
// Error responses on the compounder and the image writes
// -----------------------------------------------------------------------------
task automatic test_job_err_comp();
  bit [1:0] resp = error_resp();
  rdg_job_model::desc_t desc;
  addr_t accum;
  start_idle_sequencer();

  // Accumulator write of a first angle
  desc = job_desc(0, 0, random_angle(), 1'b1, 1'b0, 1'b0, 1'b0);
  run_bus_error_job(desc, addr_t'(desc.buf_addr[2]) + 40'h800, 1'b0, resp, 4, "the accumulator write");

  // Accumulator read of a last angle, after a clean first angle
  next_record();
  desc  = job_desc(1, 1, random_angle(), 1'b1, 1'b0, 1'b0, 1'b0);
  accum = addr_t'(desc.buf_addr[2]);
  add_job(desc);
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued));
  wait_jobs(60_000);
  check_jobs(1'b0);
  next_record();
  desc = job_desc(2, 2, random_angle(), 1'b0, 1'b1, 1'b1, 1'b1);
  desc.buf_addr[2] = 64'(accum);
  env.sb.forget(accum, accum + BUF_BYTES);
  run_bus_error_job(desc, accum + 40'h800, 1'b1, resp, 4, "the accumulator read");

  // B-mode write of a last angle, after a clean first angle
  next_record();
  desc  = job_desc(3, 3, random_angle(), 1'b1, 1'b0, 1'b0, 1'b0);
  accum = addr_t'(desc.buf_addr[2]);
  add_job(desc);
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued));
  wait_jobs(60_000);
  check_jobs(1'b0);
  next_record();
  desc = job_desc(4, 4, random_angle(), 1'b0, 1'b1, 1'b1, 1'b0);
  desc.buf_addr[2] = 64'(accum);
  env.sb.forget(accum, accum + BUF_BYTES);
  run_bus_error_job(desc, addr_t'(desc.buf_addr[3]) + 40'h800, 1'b0, resp, 4, "the B-mode image write");

  // Complex image write of a one-angle frame
  next_record();
  desc = job_desc(5, 5, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1);
  run_bus_error_job(desc, addr_t'(desc.buf_addr[4]) + 40'h800, 1'b0, resp, 4, "the complex image write");
  run_clean_job();
endtask

// Accumulator clipping: after a clean first angle the accumulator in memory
// is set 100 below the top of the 32-bit range in the real parts and 100
// above the bottom in the imaginary parts, so the last angle clips most sums
// and the complex image, with CPLX_SHIFT 0, clips in turn. Images, status and
// CNT_COMP_SAT and CNT_DET_SAT follow the model.
task automatic test_job_comp_clip();
  rdg_job_model::desc_t desc;
  addr_t accum;
  record_acquisitions(64, 2, 4);
  setup_jobs(32);
  desc  = job_desc(0, 0, random_angle(), 1'b1, 1'b0, 1'b0, 1'b0);
  accum = addr_t'(desc.buf_addr[2]);
  add_job(desc);
  start_jobs();
  wait_jobs(60_000);
  check_jobs();
  mig.preset_accum(env.mem, accum, 64'sd2147483547, -64'sd2147483548);
  desc = job_desc(1, 1, random_angle(), 1'b0, 1'b1, 1'b1, 1'b1);
  desc.buf_addr[2] = 64'(accum);
  add_job(desc);
  $display("COMP CLIP: %0d accumulator and %0d detection clips in the model", mig.comp_sat, mig.det_sat);
  if (mig.comp_sat == 0) fail("model: no accumulator sum clips, so the case was not reached");
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued));
  wait_jobs(60_000);
  check_jobs();
endtask

// Complex image write of a one-angle frame, which the compounder issues in
// the default build and the image writer in the build without it
task automatic test_job_err_image();
  bit [1:0] resp = error_resp();
  rdg_job_model::desc_t desc;
  start_idle_sequencer();
  desc = job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b0, 1'b1);
  run_bus_error_job(desc, addr_t'(desc.buf_addr[4]) + 40'h800, 1'b0, resp, 4, "the complex image write");
  run_clean_job();
endtask

// -----------------------------------------------------------------------------
// Error responses on the sequencer's own traffic
// -----------------------------------------------------------------------------
// An error on the fetch of descriptor 1 and, after a restart, on the status
// write of a rejected descriptor 2. Each is final, stops the sequencer and is
// not retried, and a restart runs the next descriptor.
task automatic test_job_err_seq();
  bit [1:0]  resp = error_resp();
  bit [31:0] value;
  rdg_job_model::desc_t desc;
  record_acquisitions(64, 3, 4);
  setup_jobs(32);

  // Fetch of descriptor 1
  add_job(job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0));
  env.mem.add_error(desc_entry(1), desc_entry(1) + addr_t'(DESC_BYTES), resp, 1'b1, 1'b0);
  add_job(job_desc(1, 1, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0));
  jobs_done_exp--;
  start_jobs();
  wait_jobs(60_000);
  env.wait_cycles(2000);
  env.apb.read_check(REG_FATAL_STATUS, 32'h0001_0000 | 32'(ST_FATAL_FETCH), '1, 1'b0, "FATAL_STATUS after the fetch");
  env.apb.read_check(REG_DESC_HEAD, 32'd1, '1, 1'b0, "DESC_HEAD after the failed fetch");
  env.apb.read_check(REG_STATUS, 32'h2, 32'h3, 1'b0, "STATUS stopped and idle");
  env.apb.read(REG_IRQ_STATUS, value);
  if (!value[IRQ_SEQ_STOP]) fail("SEQ_STOP not raised after the failed fetch");
  if (env.mem.reads_in(desc_entry(1), desc_entry(1) + addr_t'(DESC_BYTES)) != 1)
    fail("descriptor 1 was fetched again after its error");
  env.mem.clear_errors();
  env.apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_SEQ_STOP));
  jobs_done_exp++;
  env.apb.write(REG_CTRL, CTRL_SEQ_EN | CTRL_ACQ_EN | CTRL_SEQ_RESTART);
  wait_jobs(60_000);
  check_jobs();

  // Status write of descriptor 2, which fails its checks
  desc = job_desc(2, 2, random_angle(), 1'b1, 1'b1, 1'b0, 1'b0);
  desc.sound_speed = 16'd2001;
  add_job(desc);
  env.mem.add_error(desc_entry(2) + 96, desc_entry(2) + 128, resp, 1'b0, 1'b1);
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued));
  wait_jobs(20_000);
  env.wait_cycles(2000);
  env.apb.read_check(REG_FATAL_STATUS, 32'h0002_0000 | 32'(ST_FATAL_STATUS), '1, 1'b0,
                     "FATAL_STATUS after the status write");
  env.apb.read_check(REG_STATUS, 32'h2, 32'h2, 1'b0, "STATUS stopped");
  env.apb.read(REG_IRQ_STATUS, value);
  if (!value[IRQ_SEQ_STOP]) fail("SEQ_STOP not raised after the failed status write");
  if (env.mem.writes_in(desc_entry(2), desc_entry(2) + addr_t'(DESC_BYTES)) != 1)
    fail("the status of descriptor 2 was written again after its error");
  env.mem.clear_errors();

  // Restart: a later descriptor runs
  more_acquisitions(1);
  add_job(job_desc(3, 3, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued));
  env.apb.write(REG_CTRL, CTRL_SEQ_EN | CTRL_ACQ_EN | CTRL_SEQ_RESTART);
  wait_jobs(60_000);
  check_jobs();
endtask

// -----------------------------------------------------------------------------
// Error responses on the acquisition writer
// -----------------------------------------------------------------------------
// Data burst or first header burst of record 0, then a clean record 1
task automatic run_acq_error(bit on_header);
  bit [1:0] resp = error_resp();
  addr_t    hit;
  configure_ring(RING_BASE, stride_for(64), 2, 64);
  write_fir(1'b1);
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  hit = on_header ? acq.slot_addr(0) : acq.element_addr(0, 40, 32);
  env.mem.add_error(hit, hit + 512, resp, 1'b0, 1'b1);
  bus_error[0] = 1'b1;
  queue_acquisition(1, 4000);
  predict();
  env.afe.drain();
  settle_acquisitions();
  env.sb.forget(acq.slot_addr(0), acq.slot_limit(0));
  env.wait_cycles(64);
  check_acq_registers();
  if (env.mem.wr_err_bursts != 1) fail($sformatf("%0d bursts got the error response, expected 1", env.mem.wr_err_bursts));
  env.mem.clear_errors();
  queue_acquisition(3, 4000);
  predict();
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();
endtask

// Marks of records with error responses: SLVERR on a data burst of record 0
// stops it before its end, so it gets no header and no marks. SLVERR on the
// first header burst of record 1 comes after its marks are complete, so they
// count. Record 2 is clean. CH_DEAD and CH_HOT of every channel must hold the
// marks of records 1 and 2 only.
task automatic test_health_bus_error();
  bit [63:0]   dead = '0;
  bit [63:0]   hot = '0;
  int unsigned dead_count[NUM_CH];
  int unsigned hot_count[NUM_CH];
  rdg_health_model::marks_t trial;
  while ($countones(dead) < 2) dead[$urandom_range(NUM_CH - 1, 0)] = 1'b1;
  while ($countones(hot) < 2) begin
    int c = $urandom_range(NUM_CH - 1, 0);
    if (!dead[c]) hot[c] = 1'b1;
  end
  health_ring(64, 4);
  smooth_scene(64, 1500);
  plant_dead(dead);
  plant_hot(hot, 6000);
  trial = trial_marks(health_params(0, 0, 0, 0));
  write_health(health_params(0, trial.median / 64, 64, 1024));
  env.mem.add_error(acq.element_addr(0, 16, 16), acq.element_addr(0, 16, 16) + 512, AXI_RESP_SLVERR, 1'b0, 1'b1);
  env.mem.add_error(acq.slot_addr(1), acq.slot_addr(1) + 512, AXI_RESP_SLVERR, 1'b0, 1'b1);
  bus_error[0] = 1'b1;
  bus_error[1] = 1'b1;
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  repeat (3) begin
    queue_health_scene();
    repeat (2) env.afe.push(rdg_afe_drv::quiet());
  end
  predict();
  if (result_slot.size() != 3 || result_slot[0] != 0 || result_slot[1] != 1 || result_slot[2] != 2)
    fail("model: the three records did not take slots 0, 1 and 2");
  for (int r = 0; r < 3; r++) check_marks(r, dead, hot, $sformatf("record %0d", r));
  env.afe.drain();
  settle_acquisitions();
  env.sb.forget(acq.slot_addr(0), acq.slot_limit(0));
  env.wait_cycles(64);
  if (env.mem.wr_err_bursts != 2)
    fail($sformatf("%0d bursts got the error response, expected 2", env.mem.wr_err_bursts));
  env.mem.clear_errors();
  check_acq_registers();
  for (int c = 0; c < NUM_CH; c++) begin
    dead_count[c] = results[1].marks.dead[c] + results[2].marks.dead[c];
    hot_count[c]  = results[1].marks.hot[c] + results[2].marks.hot[c];
    env.apb.write(REG_CH_SEL, 32'(c));
    env.apb.read_check(REG_CH_DEAD, 32'(dead_count[c]), '1, 1'b0, $sformatf("CH_DEAD %0d", c));
    env.apb.read_check(REG_CH_HOT, 32'(hot_count[c]), '1, 1'b0, $sformatf("CH_HOT %0d", c));
  end
endtask

// -----------------------------------------------------------------------------
// Abort and reset in every pass
// -----------------------------------------------------------------------------
// Polls STATUS until the running job is in the given pass
task automatic wait_for_pass(int pass);
  bit [31:0] status;
  int waited = 0;
  do begin
    env.wait_cycles(4);
    waited += 4;
    env.apb.read(REG_STATUS, status);
  end while (int'(status[6:4]) != pass && waited < 40_000);
  if (int'(status[6:4]) != pass) fail($sformatf("pass %0d was never seen in STATUS", pass));
endtask

// ABORT early in each pass: ERR_ABORT with that pass, then a clean job
task automatic test_job_abort_passes();
  start_idle_sequencer();
  for (int pass = 1; pass <= 4; pass++) begin
    bit [31:0] last;
    next_record();
    queue_ending_job(job_desc(jobs_queued, 16'(jobs_queued), random_angle(), 1'b1, 1'b1, 1'b1, 1'b1),
                     ST_ERR_ABORT);
    env.apb.write(REG_DESC_TAIL, 32'(jobs_queued));
    wait_for_pass(pass);
    env.apb.write(REG_CTRL, CTRL_SEQ_EN | CTRL_ACQ_EN | CTRL_ABORT);
    wait_jobs(20_000);
    env.apb.read(REG_LAST_STATUS_LO, last);
    $display("ABORT in pass %0d: status %h", pass, last);
    if (last[7:0] != 8'(ST_ERR_ABORT) || int'(last[10:8]) != pass || last[31:16] != last_low_exp[31:16])
      fail($sformatf("abort in pass %0d: status %h", pass, last));
    last_low_exp = last;
    check_jobs(1'b0);
  end
  run_clean_job();
endtask

// -----------------------------------------------------------------------------
// Abort in pass 3 with read bursts outstanding on several IDs
// -----------------------------------------------------------------------------
// The tiled DMA reads on IDs 2 to 7 and pass 3 reads M2 in scratch B, so the
// ports show when pass 3 runs and which of its bursts are open. A burst is
// open from its AR handshake to its last R beat.
localparam int DMA_RD_ID_LOW = 2;
localparam int DMA_RD_ID_HIGH = 7;
localparam int ABORT_MIN_IDS = 3;

typedef struct {
  int  id;
  bit  pass3;
} open_burst_t;

open_burst_t reads_open[$];
int          pass3_bursts;
int          pass3_overtaken;
int          open_ids_at_abort;
int          open_at_abort[DMA_RD_ID_HIGH+1];
int          open_at_status;
bit          abort_written;
bit          status_issued;

// Bursts of pass 3 open on each DMA ID, and the number of IDs with one
function automatic int pass3_open_ids(output int open[DMA_RD_ID_HIGH+1]);
  int ids = 0;
  foreach (open[i]) open[i] = 0;
  foreach (reads_open[i]) if (reads_open[i].pass3) open[reads_open[i].id]++;
  foreach (open[i]) if (open[i] > 0) ids++;
  return ids;
endfunction

// Samples every edge. The abort write and the status request are taken
// against the bursts open before the edge's own handshakes.
task automatic watch_pass3_ids(addr_t scratch_b, addr_t status_line);
  reads_open.delete();
  pass3_bursts    = 0;
  pass3_overtaken = 0;
  abort_written   = 1'b0;
  status_issued   = 1'b0;
  forever begin
    @(posedge clk);
    if (!abort_written && apb.psel && apb.penable && apb.pready && apb.pwrite && apb.paddr == REG_CTRL &&
        apb.pstrb[1] && apb.pwdata[8]) begin
      open_ids_at_abort = pass3_open_ids(open_at_abort);
      abort_written     = 1'b1;
    end
    if (!status_issued && axi.awvalid && axi.awready && axi.awid == WR_ID_STATUS &&
        addr_t'(axi.awaddr) == status_line) begin
      open_at_status = 0;
      foreach (reads_open[i]) if (reads_open[i].id >= DMA_RD_ID_LOW) open_at_status++;
      status_issued = 1'b1;
    end
    if (axi.arvalid && axi.arready && int'(axi.arid) >= DMA_RD_ID_LOW) begin
      open_burst_t burst;
      addr_t addr = addr_t'(axi.araddr);
      burst.id    = int'(axi.arid);
      burst.pass3 = addr >= scratch_b && addr < scratch_b + BUF_BYTES;
      reads_open.push_back(burst);
      if (burst.pass3) pass3_bursts++;
    end
    if (axi.rvalid && axi.rready && axi.rlast && int'(axi.rid) >= DMA_RD_ID_LOW) begin
      int found = -1;
      foreach (reads_open[i]) if (found < 0 && reads_open[i].id == int'(axi.rid)) found = i;
      if (found < 0) begin
        fail($sformatf("last R beat on ID %0d with no burst open", axi.rid));
      end else begin
        if (found > 0 && reads_open[found].pass3) pass3_overtaken++;
        reads_open.delete(found);
      end
    end
  end
endtask

// ABORT written once pass 3 has issued a random number of its 64 bursts,
// three IDs are open and a burst has overtaken an older one of another ID,
// under a fixed 32-cycle read latency and random ready. The job ends ERR_ABORT in pass 3 after every
// open burst has returned, and a clean job follows on the same memory.
task automatic test_job_abort_reorder();
  rdg_job_model::desc_t desc;
  bit [31:0] last;
  addr_t     scratch_b;
  int        open[DMA_RD_ID_HIGH+1];
  int        waited = 0;
  int        aborted_bursts;
  int        clean_bursts;
  int        abort_after = $urandom_range(40, 8);
  string     open_text = "";
  env.mem.set_throughput_mode();
  env.mem.aw_ready_pct = $urandom_range(90, 50);
  env.mem.w_ready_pct  = $urandom_range(90, 50);
  env.mem.ar_ready_pct = $urandom_range(90, 50);
  $display("ABORT REORDER: ready AW %0d%%, W %0d%%, AR %0d%%, read latency %0d cycles", env.mem.aw_ready_pct,
           env.mem.w_ready_pct, env.mem.ar_ready_pct, env.mem.rd_lat_min);
  start_idle_sequencer();
  desc      = job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1);
  scratch_b = addr_t'(desc.buf_addr[1]);
  queue_ending_job(desc, ST_ERR_ABORT);
  fork
    watch_pass3_ids(scratch_b, desc_entry(0) + addr_t'(DESC_BYTES - 32));
  join_none
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued));
  while (!(pass3_bursts >= abort_after && pass3_overtaken > 0 && pass3_open_ids(open) >= ABORT_MIN_IDS) &&
         waited < 40_000) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= 40_000) fail("pass 3 never had three IDs open after a reordered burst");
  env.apb.write(REG_CTRL, CTRL_SEQ_EN | CTRL_ACQ_EN | CTRL_ABORT);
  foreach (open_at_abort[i]) if (i >= DMA_RD_ID_LOW) open_text = {open_text, $sformatf(" %0d", open_at_abort[i])};
  $display("ABORT REORDER: ABORT written after %0d pass-3 bursts, %0d overtaken; open on IDs 2 to 7:%s",
           pass3_bursts, pass3_overtaken, open_text);
  if (!abort_written) fail("the ABORT write was not seen on the APB port");
  else if (open_ids_at_abort < 2)
    fail($sformatf("only %0d IDs had pass-3 bursts open when ABORT was written", open_ids_at_abort));
  wait_jobs(20_000);
  env.apb.read(REG_LAST_STATUS_LO, last);
  $display("ABORT REORDER: status %h", last);
  if (last[7:0] != 8'(ST_ERR_ABORT) || int'(last[10:8]) != 3 || last[31:16] != last_low_exp[31:16])
    fail($sformatf("abort in pass 3: status %h, expected ERR_ABORT in pass 3", last));
  if (!status_issued) fail("the status write of the aborted job was not seen");
  else if (open_at_status != 0)
    fail($sformatf("the status write was issued with %0d DMA read bursts still open", open_at_status));
  last_low_exp = last;
  check_jobs(1'b0);
  aborted_bursts = env.mem.reads_in(scratch_b, scratch_b + BUF_BYTES);

  // A clean job on the same memory settings, bit-exact
  run_clean_job();
  clean_bursts = env.mem.reads_in(buffer_base(1, 1), buffer_base(1, 1) + BUF_BYTES);
  $display("ABORT REORDER: %0d pass-3 read bursts of the aborted job, %0d of the clean job", aborted_bursts,
           clean_bursts);
  if (aborted_bursts >= clean_bursts) fail("the abort did not cut the pass-3 reads short");
endtask

// ABORT swept over the cycles around the descriptor check. Each job names a
// record that is never taken, so once running it waits and an abort ends it
// with ERR_ABORT and PASS 0. The abort is written d cycles after the last
// beat of the job's descriptor fetch at the port, d = 0 to 23. An abort
// before the job is running has no effect, and a second abort 600 cycles
// later ends the job. The sweep must see both outcomes, so it crosses the
// cycle in which the sequencer takes the check result.
task automatic test_job_abort_check();
  localparam int DELAYS = 24;
  bit [31:0] errs;
  bit [31:0] last;
  int        early = 0;
  int        taken = 0;
  record_acquisitions(64, 0, 2);
  setup_jobs(32);
  env.apb.write(REG_CTRL, CTRL_SEQ_EN | CTRL_ACQ_EN);
  for (int d = 0; d < DELAYS; d++) begin
    rdg_job_model::desc_t desc = job_desc(d, 16'(d), random_angle(), 1'b1, 1'b1, 1'b1, 1'b0);
    addr_t entry = desc_entry(d);
    addr_t status_addr = entry + addr_t'(DESC_STATUS_OFS);
    jobs.write_desc(env.mem, entry, desc);
    jobs.end_job(desc, ST_ERR_ABORT);
    last_low_exp = rdg_job_model::status_low(ST_ERR_ABORT, 3'd0, 1'b0, desc.acq_num);
    env.sb.expect_word_later(status_addr, last_low_exp);
    env.sb.allow(status_addr + 4, status_addr + 8, "status cycle count");
    jobs_err_exp++;
    jobs_queued++;
    env.apb.write(REG_DESC_TAIL, 32'(jobs_queued));
    do @(posedge clk); while (!(axi.rvalid && axi.rready && axi.rlast && axi.rid == RD_ID_DESC));
    repeat (d) @(posedge clk);
    env.apb.write(REG_CTRL, CTRL_SEQ_EN | CTRL_ACQ_EN | CTRL_ABORT);
    env.wait_cycles(600);
    env.apb.read(REG_CNT_JOBS_ERR, errs);
    if (int'(errs) == jobs_err_exp) begin
      taken++;
    end else begin
      early++;
      env.apb.write(REG_CTRL, CTRL_SEQ_EN | CTRL_ACQ_EN | CTRL_ABORT);
    end
    wait_jobs(2000);
    env.apb.read(REG_LAST_STATUS_LO, last);
    if (last != last_low_exp) fail($sformatf("abort %0d cycles after the fetch: status %h, expected %h", d, last,
                                             last_low_exp));
  end
  $display("ABORT CHECK: %0d aborts without effect before the job ran, %0d taken", early, taken);
  if (early == 0 || taken == 0) fail("the sweep did not cross the cycle in which the job starts");
  check_jobs();
endtask

// Reset early in each pass, with an APB read and an AFE start pulse in the
// first cycle after it. ACQ_EN is 0 after reset, so the pulse starts
// nothing. Then a clean record and job.
task automatic test_job_reset_passes();
  build_reg_table();
  for (int pass = 1; pass <= 4; pass++) begin
    record_acquisitions(64, 1, 4);
    setup_jobs(32);
    add_job(job_desc(4 * pass, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1), 1'b1, 1'b0);
    env.sb.allow(buffer_base(4 * pass, 0), buffer_base(4 * pass, 5), "buffers of the job cut by reset");
    env.sb.allow(status_addr_of(0), status_addr_of(0) + 8, "status of the job cut by reset");
    start_jobs();
    wait_for_pass(pass);
    env.assert_reset();
    env.release_reset(3, 1'b1);
    fork
      begin
        @(posedge clk);
        if (afe.acq_start !== 1'b1 || apb.psel !== 1'b1)
          fail($sformatf("start pulse %b and PSEL %b in the first cycle after reset", afe.acq_start, apb.psel));
      end
    join_none
    env.apb.read_check(REG_STATUS, 32'h0, '1, 1'b0, $sformatf("STATUS in the first cycle after reset in pass %0d", pass));
    env.wait_cycles(64);
    env.apb.read_check(REG_ACQ_NEXT_NUM, 32'h0, '1, 1'b0, "ACQ_NEXT_NUM after the start pulse");
    check_reset_values($sformatf("after reset in pass %0d", pass));

    // Start again from an empty slot table
    acq.reset();
    forget_predictions();
    env.afe.pending.delete();
    env.release_cycle = ctl.cycle;
    env.sb.clear_windows();
    env.sb.forget('0, '1);
  end
  record_acquisitions(64, 1, 4);
  setup_jobs(32);
  add_job(job_desc(20, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  start_jobs();
  wait_jobs(60_000);
  check_jobs();
endtask

// -----------------------------------------------------------------------------
// Status codes of pairing, frames and geometry
// -----------------------------------------------------------------------------
localparam bit [11:0] REG_ARRAY_PITCH = 12'h064;

// Pitch times ADC rate at 2^14 and 2^18 times the sound speed of 1,540 m/s
// lies between these pitches at the reset ADC rate
localparam int PITCH_LOW_OUT  = 1291;
localparam int PITCH_LOW_IN   = 1292;
localparam int PITCH_HIGH_IN  = 20669;
localparam int PITCH_HIGH_OUT = 20670;

// Runs one queued job on its own and checks the counters and status
task automatic run_one_job();
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued % jobs.desc_count));
  wait_jobs(60_000);
  check_jobs();
endtask

task automatic queue_with_pitch(rdg_job_model::desc_t desc, int pitch, status_code_e code, string what);
  jobs.pitch = pitch;
  env.apb.write(REG_ARRAY_PITCH, 32'(pitch));
  if (jobs.check(desc) != code)
    fail($sformatf("%s: the model gives %s, the test aims at %s", what, jobs.check(desc).name(), code.name()));
  add_job(desc);
  run_one_job();
endtask

task automatic test_job_status_codes();
  rdg_job_model::desc_t desc;
  record_acquisitions(64, 4, 4);
  setup_jobs(32);
  start_jobs();

  // No open frame, then a record of another length, then a later angle of
  // the failed frame; each still pairs with and releases its record
  add_job(job_desc(0, 0, random_angle(), 1'b0, 1'b1, 1'b1, 1'b0));
  if (last_low_exp[7:0] != 8'(ST_ERR_FRAME)) fail("model: job 0 should end with ERR_FRAME");
  run_one_job();
  desc = job_desc(1, 1, random_angle(), 1'b1, 1'b0, 1'b0, 1'b0);
  desc.rec_len = 11'd128;
  desc.band_lo = -11'sd64;
  desc.band_hi = 11'sd63;
  add_job(desc);
  if (last_low_exp[7:0] != 8'(ST_ERR_REC_LEN)) fail("model: job 1 should end with ERR_REC_LEN");
  run_one_job();
  add_job(job_desc(2, 2, random_angle(), 1'b0, 1'b1, 1'b1, 1'b0));
  if (last_low_exp[7:0] != 8'(ST_ERR_FRAME)) fail("model: job 2 should end with ERR_FRAME");
  run_one_job();

  // Geometry just outside and just inside both limits; inside, a later
  // check (DEMOD) names the error, so the job does not migrate
  desc = job_desc(3, 3, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0);
  queue_with_pitch(desc, PITCH_LOW_OUT, ST_ERR_GEOMETRY, "pitch below the lower limit");
  desc = job_desc(4, 3, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0);
  desc.demod = 16'd0;
  queue_with_pitch(desc, PITCH_LOW_IN, ST_ERR_DEMOD, "pitch at the lower limit");
  desc = job_desc(5, 3, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0);
  queue_with_pitch(desc, PITCH_HIGH_OUT, ST_ERR_GEOMETRY, "pitch at the upper limit");
  desc = job_desc(6, 3, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0);
  desc.demod = 16'd32768;
  queue_with_pitch(desc, PITCH_HIGH_IN, ST_ERR_DEMOD, "pitch below the upper limit");

  // The reset pitch again, and a record that migrates; slot 3 is stale
  jobs.pitch = 5033;
  env.apb.write(REG_ARRAY_PITCH, 32'd5033);
  more_acquisitions(1);
  add_job(job_desc(7, 4, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  run_one_job();
endtask

// -----------------------------------------------------------------------------
// Register fields: read-only, write-one-to-clear, pulses and shadows
// -----------------------------------------------------------------------------
localparam bit [11:0] REG_DET_GAIN   = 12'h080;
localparam bit [11:0] REG_DET_RANGE  = 12'h084;
localparam bit [11:0] REG_CPLX_SHIFT = 12'h088;

task automatic test_reg_fields();
  bit [31:0] value;
  bit [31:0] irq_now;
  build_reg_table();
  check_reset_values("after reset");

  // Read-only registers refuse every write, with or without strobes
  foreach (reg_table[i]) begin
    if (!reg_table[i].read_only) continue;
    env.apb.write(reg_table[i].addr, $urandom, 4'hF, 1'b1);
    env.apb.write(reg_table[i].addr, $urandom, 4'h0, 1'b1);
    env.apb.read_check(reg_table[i].addr, reg_table[i].reset, '1, 1'b0, {reg_table[i].name, " after writes"});
  end

  // Every field stores all ones and all zeros, and unlisted bits read 0.
  // RING_SLOTS refuses all ones as above 16 slots, and DESC_TAIL every value
  // while DESC_COUNT is back at 0.
  foreach (reg_table[i]) begin
    if (reg_table[i].read_only || reg_table[i].rw_mask == 0 || reg_table[i].addr == REG_CTRL) continue;
    if (reg_table[i].addr == REG_RING_SLOTS || reg_table[i].addr == REG_DESC_TAIL) begin
      env.apb.write(reg_table[i].addr, 32'hFFFF_FFFF, 4'hF, 1'b1);
      env.apb.read_check(reg_table[i].addr, 32'h0, '1, 1'b0, {reg_table[i].name, " after all ones"});
      if (reg_table[i].addr == REG_RING_SLOTS) begin
        env.apb.write(REG_RING_SLOTS, 32'd16);
        env.apb.read_check(REG_RING_SLOTS, 32'd16, '1, 1'b0, "RING_SLOTS 16");
        env.apb.write(REG_RING_SLOTS, 32'h0);
      end
      continue;
    end
    env.apb.write(reg_table[i].addr, 32'hFFFF_FFFF);
    env.apb.read_check(reg_table[i].addr, reg_table[i].rw_mask, '1, 1'b0, {reg_table[i].name, " all ones"});
    env.apb.write(reg_table[i].addr, 32'h0);
    env.apb.read_check(reg_table[i].addr, 32'h0, '1, 1'b0, {reg_table[i].name, " all zeros"});
    env.apb.write(reg_table[i].addr, reg_table[i].reset);
  end
  env.apb.write(REG_CTRL, 32'hFFFF_FFFF);
  env.apb.read_check(REG_CTRL, 32'h3, '1, 1'b0, "CTRL after all ones, pulses read 0");
  env.apb.write(REG_CTRL, 32'h0);
  env.apb.read_check(REG_CTRL, 32'h0, '1, 1'b0, "CTRL after zeros");
  env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  check_reset_values("after every field was written back");

  // Three acquisitions into two slots: ACQ_DONE and ACQ_DROP
  configure_ring(RING_BASE, stride_for(64), 2, 64);
  write_fir(1'b1);
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  queue_separated(3);
  predict();
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();
  env.apb.read(REG_IRQ_STATUS, irq_now);
  if (!irq_now[IRQ_ACQ_DONE] || !irq_now[IRQ_ACQ_DROP])
    fail($sformatf("IRQ_STATUS %h lacks ACQ_DONE or ACQ_DROP", irq_now));

  // W1C: zeros and ones under an off strobe leave the bits, a one clears its bit only
  env.apb.write(REG_IRQ_STATUS, 32'h0);
  env.apb.read_check(REG_IRQ_STATUS, irq_now, '1, 1'b0, "IRQ_STATUS after writing zeros");
  env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'b1110);
  env.apb.read_check(REG_IRQ_STATUS, irq_now, '1, 1'b0, "IRQ_STATUS after ones with byte 0 off");
  env.apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_ACQ_DONE));
  irq_now[IRQ_ACQ_DONE] = 1'b0;
  env.apb.read_check(REG_IRQ_STATUS, irq_now, '1, 1'b0, "IRQ_STATUS after clearing ACQ_DONE");

  // o_irq follows the enabled bits
  env.apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_ACQ_DONE));
  env.wait_cycles(3);
  if (irq !== 1'b0) fail("o_irq high with only a cleared source enabled");
  env.apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_ACQ_DROP));
  env.wait_cycles(3);
  if (irq !== 1'b1) fail("o_irq low with a pending source enabled");
  env.apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_ACQ_DROP));
  env.wait_cycles(3);
  if (irq !== 1'b0) fail("o_irq high after its source was cleared");
  irq_now[IRQ_ACQ_DROP] = 1'b0;
  env.apb.read_check(REG_IRQ_STATUS, irq_now, '1, 1'b0, "IRQ_STATUS after clearing ACQ_DROP");
  acq.irq = NUM_IRQ'(irq_now);

  // CNT_CLEAR is blocked by an off strobe on its byte and leaves byte 0 alone
  env.apb.write(REG_CTRL, CTRL_ACQ_EN | CTRL_CNT_CLEAR, 4'b1101);
  env.apb.read_check(REG_CNT_ACQ_DONE, 32'd2, '1, 1'b0, "CNT_ACQ_DONE after a CNT_CLEAR with its strobe off");
  env.apb.write(REG_CTRL, CTRL_CNT_CLEAR, 4'b0010);
  env.apb.read_check(REG_CNT_ACQ_DONE, 32'd0, '1, 1'b0, "CNT_ACQ_DONE after CNT_CLEAR");
  env.apb.read_check(REG_CNT_ACQ_DROP, 32'd0, '1, 1'b0, "CNT_ACQ_DROP after CNT_CLEAR");
  env.apb.read_check(REG_CTRL, CTRL_ACQ_EN, '1, 1'b0, "CTRL after a pulse on byte 1 alone");
  acq.cnt_done = 0;
  acq.cnt_drop = 0;
  for (int c = 0; c < NUM_CH; c++) begin
    acq.ch_ovr[c]     = 0;
    acq.ch_dc_sat[c]  = 0;
    acq.ch_ddc_sat[c] = 0;
  end
  acq.cnt_dc_sat  = 0;
  acq.cnt_ddc_sat = 0;

  // Frame shadows: detection and output registers rewritten while the first
  // angle of a frame runs; the last angle must still use the old values
  setup_jobs(32);
  begin
    rdg_job_model::desc_t desc = job_desc(0, 0, random_angle(), 1'b1, 1'b0, 1'b0, 1'b0);
    add_job(desc);
    desc = job_desc(1, 1, random_angle(), 1'b0, 1'b1, 1'b1, 1'b1);
    desc.buf_addr[2] = 64'(buffer_base(0, 2));
    add_job(desc);
  end
  start_jobs();
  do env.apb.read(REG_STATUS, value); while (value[6:4] == 3'd0);
  env.apb.write(REG_DET_GAIN, 32'h0123);
  env.apb.write(REG_DET_RANGE, 32'h0456);
  env.apb.write(REG_CPLX_SHIFT, 32'd7);
  env.apb.write(REG_OUT_EXP, 32'(out_exp_reg + 3) & 32'hFF);
  env.apb.read_check(REG_DET_GAIN, 32'h0123, '1, 1'b0, "DET_GAIN live value");
  env.apb.read_check(REG_DET_RANGE, 32'h0456, '1, 1'b0, "DET_RANGE live value");
  env.apb.read_check(REG_CPLX_SHIFT, 32'd7, '1, 1'b0, "CPLX_SHIFT live value");
  env.apb.read_check(REG_OUT_EXP, 32'(out_exp_reg + 3) & 32'hFF, '1, 1'b0, "OUT_EXP live value");
  wait_jobs(120_000);
  check_jobs();

  // W1C on byte 1: the ring is empty after the last job, so DESC_EMPTY is
  // set. Its byte's strobe must be on and its bit 1 to clear it, and byte 0
  // stays with its strobe off.
  env.apb.read(REG_IRQ_STATUS, irq_now);
  if (!irq_now[IRQ_DESC_EMPTY]) fail($sformatf("IRQ_STATUS %h lacks DESC_EMPTY after the ring ran empty", irq_now));
  env.apb.write(REG_IRQ_STATUS, 32'(1 << IRQ_DESC_EMPTY), 4'b1101);
  env.apb.read_check(REG_IRQ_STATUS, irq_now, '1, 1'b0, "IRQ_STATUS after a one on DESC_EMPTY with byte 1 off");
  env.apb.write(REG_IRQ_STATUS, ~32'(1 << IRQ_DESC_EMPTY), 4'b0010);
  env.apb.read_check(REG_IRQ_STATUS, irq_now, '1, 1'b0, "IRQ_STATUS after zeros on DESC_EMPTY with byte 1 on");
  env.apb.write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'b0010);
  irq_now[IRQ_DESC_EMPTY] = 1'b0;
  env.apb.read_check(REG_IRQ_STATUS, irq_now, '1, 1'b0, "IRQ_STATUS after ones with byte 1 alone on");

  // Acquisition shadows: live values change during a record and are put
  // back before the next start, so the record is exact only if the shadows
  // held. Reads return the live values.
  env.apb.write(REG_IRQ_STATUS, 32'h1FF);
  acq.irq = '0;
  queue_separated(1);
  predict();
  while (env.afe.backlog() > AFE_PHASES * 64 / 2) env.wait_cycles(16);
  env.apb.write(REG_ACQ_LEN, 32'd128);
  env.apb.write(REG_ACQ_BLANK, 32'd40);
  env.apb.write(REG_ACQ_DC_SHIFT, 32'd3);
  env.apb.write(REG_FIR_COEF + 12'd12, 32'h1234);
  env.apb.read_check(REG_ACQ_LEN, 32'd128, '1, 1'b0, "ACQ_LEN live value");
  env.apb.read_check(REG_ACQ_BLANK, 32'd40, '1, 1'b0, "ACQ_BLANK live value");
  env.apb.read_check(REG_ACQ_DC_SHIFT, 32'd3, '1, 1'b0, "ACQ_DC_SHIFT live value");
  env.apb.read_check(REG_FIR_COEF + 12'd12, 32'h1234, '1, 1'b0, "FIR_COEF3 live value");
  env.afe.drain();
  env.apb.write(REG_ACQ_LEN, 32'd64);
  env.apb.write(REG_ACQ_BLANK, 32'd0);
  env.apb.write(REG_ACQ_DC_SHIFT, 32'd8);
  env.apb.write(REG_FIR_COEF + 12'd12, 32'(unsigned'(acq.fir_coef[3])) & 32'hFFFF);
  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();
endtask

// -----------------------------------------------------------------------------
// Refused ring and descriptor writes
// -----------------------------------------------------------------------------
localparam bit [31:0] STATUS_RING_LOCKED = 32'h0000_0008;

// RING_SLOTS above 16 is refused, and 16 slots fill in ring order
task automatic test_reg_ring_slots();
  bit [31:0] status;
  env.apb.write(REG_RING_SLOTS, 32'd16);
  env.apb.write(REG_RING_SLOTS, 32'd17, 4'hF, 1'b1);
  env.apb.write(REG_RING_SLOTS, 32'h31, 4'hF, 1'b1);
  env.apb.read_check(REG_RING_SLOTS, 32'd16, '1, 1'b0, "RING_SLOTS after writes of 17 and 0x31");
  env.apb.read(REG_STATUS, status);
  if (status & STATUS_RING_LOCKED) fail($sformatf("STATUS %h shows RING_LOCKED with the ring idle", status));
  configure_ring(RING_BASE, stride_for(64), 16, 64);
  write_fir(1'b1);
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  queue_separated(6);
  predict();
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();
  env.apb.read_check(REG_SLOT_STATE, 32'h0000_0AAA, '1, 1'b0, "SLOT_STATE after six acquisitions");
endtask

// DESC_TAIL at or above DESC_COUNT is refused and fetches nothing. The
// descriptor ring moves only while it is idle, and a new size restarts it.
task automatic test_reg_desc_tail();
  rdg_job_model::desc_t desc;
  bit [31:0] status;
  env.apb.write(REG_DESC_TAIL, 32'd0, 4'hF, 1'b1);
  setup_jobs(8);
  env.apb.write(REG_CTRL, CTRL_SEQ_EN);
  env.apb.write(REG_DESC_TAIL, 32'd8, 4'hF, 1'b1);
  env.apb.write(REG_DESC_TAIL, 32'h1FFF, 4'hF, 1'b1);
  env.wait_cycles(64);
  env.apb.read_check(REG_DESC_TAIL, 32'd0, '1, 1'b0, "DESC_TAIL after refused writes");
  env.apb.read_check(REG_DESC_HEAD, 32'd0, '1, 1'b0, "DESC_HEAD after refused writes");
  env.apb.read(REG_STATUS, status);
  if (status[0]) fail("SEQ_BUSY after refused tail writes");
  if (env.mem.rd_bursts != 0) fail($sformatf("%0d read bursts after refused tail writes", env.mem.rd_bursts));

  // Three descriptors that fail their checks run once the tail is 3
  for (int k = 0; k < 3; k++) begin
    desc = job_desc(k, 16'(k), random_angle(), 1'b1, 1'b1, 1'b1, 1'b0);
    desc.sound_speed = 16'd2001;
    add_job(desc);
  end
  env.apb.write(REG_DESC_TAIL, 32'd3);
  wait_jobs(20_000);
  check_jobs();
  if (env.mem.reads_in(DESC_BASE, DESC_BASE + addr_t'(8 * DESC_BYTES)) != 3)
    fail($sformatf("%0d descriptor fetches, expected 3", env.mem.reads_in(DESC_BASE, DESC_BASE + addr_t'(8 * DESC_BYTES))));

  // Two queued with SEQ_EN 0: the ring is not idle, so it cannot move
  env.apb.write(REG_CTRL, 32'h0);
  for (int k = 3; k < 5; k++) begin
    desc = job_desc(k, 16'(k), random_angle(), 1'b1, 1'b1, 1'b1, 1'b0);
    desc.demod = 16'd0;
    add_job(desc);
  end
  env.apb.write(REG_DESC_TAIL, 32'd5);
  env.apb.write(REG_DESC_COUNT, 32'd16, 4'hF, 1'b1);
  env.apb.write(REG_DESC_BASE_LO, DESC_BASE[31:0] + 32'h1000, 4'hF, 1'b1);
  env.apb.read_check(REG_DESC_COUNT, 32'd8, '1, 1'b0, "DESC_COUNT after a write with two queued");
  env.apb.read_check(REG_DESC_BASE_LO, DESC_BASE[31:0], '1, 1'b0, "DESC_BASE_LO after a write with two queued");
  env.apb.read_check(REG_DESC_HEAD, 32'd3, '1, 1'b0, "DESC_HEAD with two queued");
  env.apb.write(REG_CTRL, CTRL_SEQ_EN);
  wait_jobs(20_000);
  check_jobs();

  // Idle: the present size keeps head and tail, a new size restarts at 0
  env.apb.write(REG_DESC_COUNT, 32'd8);
  env.apb.read_check(REG_DESC_HEAD, 32'd5, '1, 1'b0, "DESC_HEAD after a write of the present size");
  env.apb.write(REG_DESC_COUNT, 32'd16);
  env.apb.read_check(REG_DESC_HEAD, 32'd0, '1, 1'b0, "DESC_HEAD after a new size");
  env.apb.read_check(REG_DESC_TAIL, 32'd0, '1, 1'b0, "DESC_TAIL after a new size");
endtask

// Ring writes while a slot is FILLED, and while an accepted start has not
// begun its acquisition, are refused. The ring changes once every slot is
// FREE again.
task automatic test_reg_ring_lock();
  rdg_job_model::desc_t desc;
  longint    pulse_cycle = -1;
  longint    write_cycle = -1;
  longint    strobe_cycle = -1;
  configure_ring(RING_BASE, stride_for(64), 2, 64);
  write_fir(1'b1);
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  more_acquisitions(1);
  env.apb.write(REG_CTRL, 32'h0);
  env.apb.write(REG_RING_SLOTS, 32'd3, 4'hF, 1'b1);
  env.apb.write(REG_RING_BASE_LO, RING_BASE[31:0] + 32'h10_0000, 4'hF, 1'b1);
  env.apb.read_check(REG_RING_SLOTS, 32'd2, '1, 1'b0, "RING_SLOTS with slot 0 FILLED");
  env.apb.read_check(REG_RING_BASE_LO, RING_BASE[31:0], '1, 1'b0, "RING_BASE_LO with slot 0 FILLED");
  env.apb.read_check(REG_STATUS, STATUS_RING_LOCKED, STATUS_RING_LOCKED, 1'b0, "RING_LOCKED with slot 0 FILLED");
  env.apb.read_check(REG_SLOT_STATE, 32'h2, '1, 1'b0, "SLOT_STATE with slot 0 FILLED");

  // The next acquisition still goes to slot 1
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  more_acquisitions(1);
  env.wait_cycles(64);
  check_acq_registers();
  env.apb.read_check(REG_SLOT_STATE, 32'hA, '1, 1'b0, "SLOT_STATE after the second acquisition");

  // A job of the second record with no open frame releases both slots
  setup_jobs(8);
  desc = job_desc(0, 16'd1, random_angle(), 1'b0, 1'b1, 1'b1, 1'b0);
  add_job(desc);
  start_jobs();
  wait_jobs(20_000);
  check_jobs();
  env.apb.write(REG_IRQ_STATUS, 32'h1FF);
  acq.irq = '0;
  env.apb.write(REG_CTRL, CTRL_SEQ_EN);
  env.apb.read_check(REG_STATUS, 32'h0, STATUS_RING_LOCKED, 1'b0, "RING_LOCKED with every slot FREE");
  env.apb.write(REG_RING_SLOTS, 32'd3);
  env.apb.read_check(REG_RING_SLOTS, 32'd3, '1, 1'b0, "RING_SLOTS with every slot FREE");
  acq.change_ring_slots(3);

  // A start accepted in phase 1, ACQ_EN cleared in the access phase before
  // the next frame strobe, then a ring write: the write is refused and the
  // acquisition fills slot 0 of the new ring
  env.apb.write(REG_CTRL, CTRL_SEQ_EN | CTRL_ACQ_EN);
  queue_acquisition(1, 4000);
  predict();
  fork
    begin
      wait (afe.acq_start === 1'b1);
      pulse_cycle = ctl.cycle;
      forever begin
        @(posedge clk);
        if (write_cycle < 0 && apb.psel && apb.penable && apb.pwrite && apb.paddr == REG_CTRL) write_cycle = ctl.cycle;
        if (strobe_cycle < 0 && afe.frame) strobe_cycle = ctl.cycle;
        if (write_cycle >= 0 && strobe_cycle >= 0) break;
      end
    end
  join_none
  wait (afe.acq_start === 1'b1);
  env.apb.write(REG_CTRL, CTRL_SEQ_EN);
  env.apb.write(REG_RING_SLOTS, 32'd2, 4'hF, 1'b1);
  wait (write_cycle >= 0 && strobe_cycle >= 0);
  $display("RING LOCK: start pulse at cycle %0d, ACQ_EN cleared in the access phase at %0d, next frame strobe at %0d",
           pulse_cycle, write_cycle, strobe_cycle);
  if (write_cycle > strobe_cycle) fail("ACQ_EN was not cleared before the next frame strobe");
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  env.apb.read_check(REG_RING_SLOTS, 32'd3, '1, 1'b0, "RING_SLOTS after the write during a pending start");
  check_acq_registers();
endtask

// -----------------------------------------------------------------------------
// Counter saturation
// -----------------------------------------------------------------------------
// Twenty-two records of 1,024 samples with every sample of every channel
// overranged: 90,112 counts per channel, so every CH_OVR stops at 65,535.
// The samples alternate between the two ends of the ADC range and the DC
// loop shift is 0, so the estimate is the previous sample and every sample
// after the first is a DC saturation, which takes every CH_DC_SAT to 65,535
// as well. Each sample is up to 255 LSB short of full scale, and an impulse
// threshold of 1 replaces about three in four samples, which takes every
// CH_IMPULSE to 65,535. Two records fill the ring and the rest are dropped, so little is
// written.
task automatic test_acq_counter_saturation();
  localparam int RECORDS = 22;
  localparam int LEN     = 1024;
  afe_instant_t instant;
  int           n_total = 0;
  configure_ring(RING_BASE, stride_for(LEN), 2, LEN);
  write_fir(1'b1);
  env.apb.write(REG_ACQ_DC_SHIFT, 32'd0);
  acq.dc_shift = 0;
  if (BUILD_HEALTH_EN) write_health(health_params(1, 0, 0, 0));
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  for (int r = 0; r < RECORDS; r++) begin
    instant = rdg_afe_drv::quiet();
    instant.start_phase = 0;
    env.afe.push(instant);
    for (int n = 0; n < AFE_PHASES * LEN; n++) begin
      instant = rdg_afe_drv::quiet();
      foreach (instant.ovr[c]) begin
        instant.ovr[c]    = 1'b1;
        instant.sample[c] = (n_total % 2 == 0) ? ADC_W'(8191 - $urandom_range(255, 0))
                                               : ADC_W'(-8192 + $urandom_range(255, 0));
      end
      n_total++;
      env.afe.push(instant);
    end
    repeat (2) env.afe.push(rdg_afe_drv::quiet());
  end
  predict();
  if (acq.ch_ovr[0] != RECORDS * AFE_PHASES * LEN) fail("model: the overrange count is not the planned one");
  foreach (acq.ch_dc_sat[c]) begin
    if (acq.ch_dc_sat[c] < 65535) fail($sformatf("model: only %0d DC saturations on channel %0d", acq.ch_dc_sat[c], c));
    if (BUILD_HEALTH_EN && acq.ch_impulse[c] < 65535)
      fail($sformatf("model: only %0d impulses replaced on channel %0d", acq.ch_impulse[c], c));
  end
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  env.apb.read_check(REG_CNT_ACQ_DONE, 32'(acq.cnt_done), '1, 1'b0, "CNT_ACQ_DONE");
  env.apb.read_check(REG_CNT_ACQ_DROP, 32'(acq.cnt_drop), '1, 1'b0, "CNT_ACQ_DROP");
  env.apb.read_check(REG_CNT_DC_SAT, 32'(acq.cnt_dc_sat), '1, 1'b0, "CNT_DC_SAT");
  env.apb.read_check(REG_CNT_DDC_SAT, 32'(acq.cnt_ddc_sat), '1, 1'b0, "CNT_DDC_SAT");
  for (int c = 0; c < NUM_CH; c++) begin
    env.apb.write(REG_CH_SEL, 32'(c));
    env.apb.read_check(REG_CH_OVR, 32'hFFFF, '1, 1'b0, $sformatf("CH_OVR %0d at saturation", c));
    env.apb.read_check(REG_CH_DC_SAT, 32'hFFFF, '1, 1'b0, $sformatf("CH_DC_SAT %0d at saturation", c));
    if (BUILD_HEALTH_EN)
      env.apb.read_check(REG_CH_IMPULSE, 32'hFFFF, '1, 1'b0, $sformatf("CH_IMPULSE %0d at saturation", c));
    env.apb.read_check(REG_CH_DDC_SAT, (acq.ch_ddc_sat[c] > 65535) ? 32'hFFFF : 32'(acq.ch_ddc_sat[c]), '1, 1'b0,
                       $sformatf("CH_DDC_SAT %0d", c));
  end
  env.apb.write(REG_CTRL, CTRL_ACQ_EN | CTRL_CNT_CLEAR);
  env.apb.write(REG_CH_SEL, 32'd5);
  env.apb.read_check(REG_CH_OVR, 32'h0, '1, 1'b0, "CH_OVR 5 after CNT_CLEAR");
  env.apb.read_check(REG_CH_DC_SAT, 32'h0, '1, 1'b0, "CH_DC_SAT 5 after CNT_CLEAR");
  env.apb.read_check(REG_CH_IMPULSE, 32'h0, '1, 1'b0, "CH_IMPULSE 5 after CNT_CLEAR");
  env.apb.read_check(REG_CNT_DC_SAT, 32'h0, '1, 1'b0, "CNT_DC_SAT after CNT_CLEAR");
endtask

// -----------------------------------------------------------------------------
// Dispatch of the tests in this file, the limit tests and the review cases
// -----------------------------------------------------------------------------
task automatic run_more_test(string name);
  case (name)
    "health_limits":          test_health_limits();
    "job_angle_20":           test_job_angle_20();
    "job_pass_cycles":        test_job_pass_cycles();
    "job_writer_slverr_data": run_job_writer_error(1'b0);
    "job_writer_slverr_hdr":  run_job_writer_error(1'b1);
    "job_err_dma":            test_job_err_dma();
    "job_err_comp":           test_job_err_comp();
    "job_err_image":          test_job_err_image();
    "job_comp_clip":          test_job_comp_clip();
    "job_err_seq":            test_job_err_seq();
    "acq_err_data":           run_acq_error(1'b0);
    "acq_err_header":         run_acq_error(1'b1);
    "health_bus_error":       test_health_bus_error();
    "reg_ring_slots":         test_reg_ring_slots();
    "reg_desc_tail":          test_reg_desc_tail();
    "reg_ring_lock":          test_reg_ring_lock();
    "job_abort_passes":       test_job_abort_passes();
    "job_abort_reorder":      test_job_abort_reorder();
    "job_abort_check":        test_job_abort_check();
    "job_reset_passes":       test_job_reset_passes();
    "job_status_codes":       test_job_status_codes();
    "reg_fields":             test_reg_fields();
    "acq_counter_saturation": test_acq_counter_saturation();
    default:                  run_corner_test(name);
  endcase
endtask
