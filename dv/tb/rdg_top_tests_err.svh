// =============================================================================
// rdg_top_tests_err.svh : bus errors, aborts, resets and register fields
// =============================================================================

// -----------------------------------------------------------------------------
// Dispatch of the tests in this file, the limit tests and the review cases
// -----------------------------------------------------------------------------
task automatic run_more_test(string name);
  case (name)
    "health_limits": test_health_limits();
    default:         test_not_modelled(name);
  endcase
endtask
