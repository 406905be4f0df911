// =============================================================================
// rdg_top_tests_grid.svh : jobs on the 2N source grid
// =============================================================================

typedef struct {
  int        len;
  bit [15:0] angle;
  bit [15:0] demod;
  int        band_lo;
  int        band_hi;
  bit        sinc;
  int        time_offset;
  int        max_cycles;
} grid_job_t;

function automatic grid_job_t grid_job(int len, int band_lo, int band_hi, int max_cycles);
  grid_job_t job;
  job.len         = len;
  job.angle       = random_angle();
  job.demod       = 16'd16384;
  job.band_lo     = band_lo;
  job.band_hi     = band_hi;
  job.sinc        = 1'($urandom_range(1, 0));
  job.time_offset = 0;
  job.max_cycles  = max_cycles;
  void'($value$plusargs("ANGLE=%d", job.angle));
  void'($value$plusargs("SINC=%d", job.sinc));
  return job;
endfunction

// One angle end to end on a record of its own: M1, M2, M3, B-mode and
// complex image, status and saturation counters, all bit-exact
task automatic run_grid_job(grid_job_t job);
  rdg_job_model::desc_t desc;
  record_acquisitions(job.len, 1, 2);
  setup_jobs(32);
  desc             = job_desc(0, 0, job.angle, 1'b1, 1'b1, 1'b1, 1'b1);
  desc.demod       = job.demod;
  desc.band_lo     = 11'(job.band_lo);
  desc.band_hi     = 11'(job.band_hi);
  desc.sinc        = job.sinc;
  desc.time_offset = 16'(job.time_offset);
  $display("grid job: L %0d, angle %0d, DEMOD %0d, band %0d..%0d, %s, TIME_OFFSET %0d", job.len,
           $signed(job.angle), job.demod, job.band_lo, job.band_hi, job.sinc ? "sinc" : "linear",
           job.time_offset);
  if (jobs.check(desc) != ST_DONE) fail($sformatf("the test built a descriptor that fails its checks (%s)",
                                                   jobs.check(desc).name()));
  add_job(desc);
  start_jobs();
  wait_jobs(job.max_cycles);
  check_jobs();
endtask

// Bins of the job that leave the band window or are evanescent, per column
task automatic grid_census(output int off_band, output int dead_columns);
  off_band     = 0;
  dead_columns = 0;
  for (int q = 0; q < LAT_SIZE; q++) begin
    int m = (q < LAT_SIZE / 2) ? q : q - LAT_SIZE;
    int valid = 0;
    for (int k = 0; k < mig.size_n; k++) begin
      case (mig.bin_state(k, m))
        0:       valid++;
        2:       off_band++;
        default: ;
      endcase
    end
    if (valid == 0) dead_columns++;
  end
  $display("grid census: %0d bins off the band window, %0d columns with no valid bin", off_band, dead_columns);
endtask

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
task automatic test_grid_size(int len);
  grid_job_t job = grid_job(len, -32, 31, 60_000 + 400 * len);
  run_grid_job(job);
endtask

// Review case 18: 1,536 pass-2 lines, beyond the 1,024 exponents of one bank
task automatic test_grid_1024();
  grid_job_t job = grid_job(1024, -768, 767, 900_000);
  run_grid_job(job);
endtask

task automatic test_grid_time_offset();
  grid_job_t job = grid_job(128, -128, 127, 150_000);
  job.time_offset = 248;
  void'($value$plusargs("TIME_OFFSET=%d", job.time_offset));
  run_grid_job(job);
endtask

// Steepest angle with a window of 64 bins, so most source bins leave it
task automatic test_grid_steep_angle();
  int off_band;
  int dead_columns;
  grid_job_t job = grid_job(128, -32, 31, 150_000);
  job.angle = $urandom_range(1, 0) != 0 ? 16'sd5461 : -16'sd5461;
  run_grid_job(job);
  grid_census(off_band, dead_columns);
  if (off_band == 0) fail("no source bin left the band window");
endtask

// A window low in the band (absolute bins 32 to 63 of the 2N grid at
// DEMOD 4096) leaves the lowest output rows evanescent, and every kx column
// whose smallest source frequency lies above the window entirely without a
// valid bin
task automatic test_grid_evanescent();
  int off_band;
  int dead_columns;
  grid_job_t job = grid_job(128, -32, -1, 150_000);
  job.demod = 16'd4096;
  job.angle = 16'd0;
  run_grid_job(job);
  grid_census(off_band, dead_columns);
  if (dead_columns == 0) fail("no column was entirely without a valid bin");
endtask

task automatic run_grid_test(string name);
  case (name)
    "grid_64":          test_grid_size(64);
    "grid_128":         test_grid_size(128);
    "grid_256":         test_grid_size(256);
    "grid_512":         test_grid_size(512);
    "grid_1024":        test_grid_1024();
    "grid_time_offset": test_grid_time_offset();
    "grid_steep_angle": test_grid_steep_angle();
    "grid_evanescent":  test_grid_evanescent();
    default:            run_more_test(name);
  endcase
endtask
