// =============================================================================
// rdg_top_tests_review.svh : design review cases at the top level
// =============================================================================

localparam bit [15:0] ANGLE_20_DEG = 16'sd3641;

// -----------------------------------------------------------------------------
// Review case 2: steered jobs at 20 degrees
// -----------------------------------------------------------------------------
// AFE stream of a stimulus case behind a start instant
task automatic push_case_stream(string case_name);
  localparam int SAMPLES = AFE_PHASES * 64 * NUM_CH;
  logic [ADC_W-1:0] stream[SAMPLES];
  afe_instant_t     instant;
  $readmemh({"dv/tests/cases/", case_name, "_afe.hex"}, stream);
  if ($isunknown(stream[SAMPLES-1])) begin
    fail($sformatf("case %s could not be read", case_name));
    return;
  end
  instant = rdg_afe_drv::quiet();
  instant.start_phase = 0;
  env.afe.push(instant);
  for (int n = 0; n < AFE_PHASES * 64; n++) begin
    instant = rdg_afe_drv::quiet();
    for (int ch = 0; ch < NUM_CH; ch++) instant.sample[ch] = stream[n*NUM_CH+ch];
    env.afe.push(instant);
  end
  repeat (2) env.afe.push(rdg_afe_drv::quiet());
endtask

// Point targets insonified at +20 and -20 degrees, each migrated at its own
// angle, the first with linear interpolation and the second with the sinc
task automatic test_job_angle_20();
  rdg_job_model::desc_t desc;
  configure_ring(RING_BASE, stride_for(64), 4, 64);
  write_unit_fir();
  env.apb.write(REG_IRQ_ENABLE, 32'h1FF);
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  push_case_stream("points_20");
  push_case_stream("points_m20");
  predict();
  env.afe.drain();
  settle_acquisitions();
  setup_jobs(32);
  desc = job_desc(0, 0, ANGLE_20_DEG, 1'b1, 1'b1, 1'b1, 1'b1);
  desc.sinc = 1'b0;
  add_job(desc);
  desc = job_desc(1, 1, -ANGLE_20_DEG, 1'b1, 1'b1, 1'b1, 1'b1);
  desc.sinc = 1'b1;
  add_job(desc);
  start_jobs();
  wait_jobs(80_000);
  check_jobs();
endtask

// -----------------------------------------------------------------------------
// Review case 3: cycles of each pass
// -----------------------------------------------------------------------------
longint pass3_first_ar;
longint pass3_last_r;

// First read burst of scratch B and the last DMA read beat before the next
// read of scratch A, which pass 4 issues only after every pass-3 write
task automatic watch_pass3_reads(addr_t scratch_a, addr_t scratch_b);
  bit in_pass3 = 1'b0;
  pass3_first_ar = -1;
  pass3_last_r   = -1;
  forever begin
    @(posedge clk);
    if (axi.arvalid && axi.arready && axi.arid >= 2) begin
      addr_t addr = addr_t'(axi.araddr);
      if (addr >= scratch_b && addr < scratch_b + BUF_BYTES && pass3_first_ar < 0) begin
        pass3_first_ar = ctl.cycle;
        in_pass3       = 1'b1;
      end
      if (addr >= scratch_a && addr < scratch_a + BUF_BYTES && in_pass3) in_pass3 = 1'b0;
    end
    if (in_pass3 && axi.rvalid && axi.rready && axi.rlast && axi.rid >= 2) pass3_last_r = ctl.cycle;
  end
endtask

// One angle in the throughput mode of the memory. STATUS is read back to back
// to find the cycle in which each pass starts. +LEN and +BAND set the record
// length and band window.
task automatic test_job_pass_cycles();
  rdg_job_model::desc_t desc;
  int        len = 64;
  int        band;
  longint    pass_start[6];
  longint    released = -1;
  bit [31:0] status;
  bit [31:0] job_cycles;
  int        size;
  void'($value$plusargs("LEN=%d", len));
  size = rdg_job_model::axial_size(len);
  band = (size >= 256) ? 3 * size / 2 : size;
  void'($value$plusargs("BAND=%d", band));
  env.mem.set_throughput_mode();
  record_acquisitions(len, 1, 2);
  setup_jobs(32);
  desc = job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0);
  desc.band_lo = 11'(-band / 2);
  desc.band_hi = 11'(band / 2 - 1);
  if (jobs.check(desc) != ST_DONE) fail($sformatf("the test built a descriptor that fails its checks (%s)",
                                                   jobs.check(desc).name()));
  add_job(desc);
  fork
    watch_pass3_reads(buffer_base(0, 0), buffer_base(0, 1));
  join_none
  foreach (pass_start[p]) pass_start[p] = -1;
  start_jobs();
  do begin
    env.apb.read(REG_STATUS, status);
    if (status[0] && pass_start[status[6:4]] < 0) pass_start[status[6:4]] = ctl.cycle;
    if (status[0] && released < 0) released = ctl.cycle;
  end while ((status[0] || released < 0) && ctl.cycle < env.max_cycles - 1000);
  pass_start[5] = ctl.cycle;
  wait_jobs(10_000);
  check_jobs();
  env.apb.read(REG_JOB_CYCLES, job_cycles);
  $display("PASS CYCLES 64 x %0d, band %0d bins: JOB_CYCLES %0d", len, band, job_cycles);
  for (int p = 1; p <= 4; p++) begin
    if (pass_start[p] < 0 || pass_start[p+1] < 0) begin
      fail($sformatf("pass %0d was not seen in STATUS", p));
      continue;
    end
    $display("PASS CYCLES pass %0d: %0d cycles", p, pass_start[p+1] - pass_start[p]);
  end
  $display("PASS CYCLES pass 3 reads of M2: %0d cycles from the first request to the last beat",
           pass3_last_r - pass3_first_ar);
  if (pass3_first_ar < 0 || pass3_last_r < 0) fail("the pass-3 reads of M2 were not seen");

  // The paired read of pass 3 is bound to 2,048 cycles a strip at N = 512 and
  // a band of 768 bins, plus 256 cycles of start-up
  if (size == 512 && band == 768 && pass3_last_r - pass3_first_ar > 8 * 2048 + 256)
    fail($sformatf("pass-3 reads took %0d cycles, budget %0d", pass3_last_r - pass3_first_ar, 8 * 2048 + 256));
endtask

// -----------------------------------------------------------------------------
// Review case 6: writer errors while a job runs
// -----------------------------------------------------------------------------
// SLVERR on a data burst or the first header burst of a record written while
// a job migrates the record before it. The running job ends DONE and exact,
// the job that takes the damaged record ends with ERR_DAMAGED, and a clean
// record after it migrates.
task automatic run_job_writer_error(bit on_header);
  addr_t     hit;
  bit [31:0] status;
  bit [31:0] done;
  int        waited = 0;
  longint    error_cycle = -1;
  record_acquisitions(64, 1, 4);
  setup_jobs(32);
  add_job(job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  start_jobs();
  do begin
    env.wait_cycles(8);
    waited += 8;
    env.apb.read(REG_STATUS, status);
  end while (status[6:4] == 3'd0 && waited < 10_000);

  // Record 1 goes into slot 1 while job 0 runs
  hit = on_header ? acq.slot_addr(1) : acq.element_addr(1, 16, 16);
  env.mem.add_error(hit, hit + 512, AXI_RESP_SLVERR, 1'b0, 1'b1);
  bus_error[1] = 1'b1;
  queue_acquisition($urandom_range(AFE_PHASES - 1, 0), 4000);
  predict();
  if (!on_header) env.sb.forget(acq.slot_addr(1), acq.slot_addr(1) + addr_t'(SLOT_HDR_BYTES));
  fork
    begin
      wait (env.mem.wr_err_bursts > 0);
      error_cycle = ctl.cycle;
    end
  join_none
  env.afe.drain();
  settle_acquisitions();

  // The bursts that were issued were checked as they were written
  env.sb.forget(acq.slot_addr(1), acq.slot_limit(1));
  env.apb.read(REG_CNT_JOBS_DONE, done);
  if (error_cycle < 0) fail("no write burst of record 1 got an error response");
  else if (done != 0) fail("job 0 ended before the writer's error, so the case was not reached");
  else $display("WRITER ERROR: SLVERR on the %s of record 1 at cycle %0d while job 0 was in pass %0d or later",
                on_header ? "header" : "data", error_cycle, status[6:4]);
  env.mem.clear_errors();
  wait_jobs(60_000);
  check_jobs();
  if (acq.state[1] != SLOT_DAMAGED) fail("model: slot 1 is not DAMAGED");

  // The damaged record ends its job within the end bound, which the bus
  // monitor checks on every status write, and the next record migrates
  add_job(job_desc(1, 1, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued));
  wait_jobs(20_000);
  check_jobs();
  more_acquisitions(1);
  add_job(job_desc(2, 2, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued));
  wait_jobs(60_000);
  check_jobs();
  env.apb.read_check(REG_CNT_ACQ_DMG, 32'(acq.cnt_damaged), '1, 1'b0, "CNT_ACQ_DAMAGED");
endtask
