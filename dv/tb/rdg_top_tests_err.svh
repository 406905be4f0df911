// =============================================================================
// rdg_top_tests_err.svh : bus errors, aborts, resets and register fields
// =============================================================================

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
    default:                  test_not_modelled(name);
  endcase
endtask
