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
    "job_err_seq":            test_job_err_seq();
    "acq_err_data":           run_acq_error(1'b0);
    "acq_err_header":         run_acq_error(1'b1);
    "job_abort_passes":       test_job_abort_passes();
    "job_reset_passes":       test_job_reset_passes();
    default:                  test_not_modelled(name);
  endcase
endtask
