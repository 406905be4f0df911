// =============================================================================
// rdg_tb_pkg.sv : top-level testbench classes
// =============================================================================

package rdg_tb_pkg;

  import rdg_pkg::*;

  // Failed concurrent assertions of the checkers, which the model testbench
  // leaves out
  /* verilator lint_off UNDRIVEN */
  int assert_fails;
  /* verilator lint_on UNDRIVEN */

  `include "rdg_scoreboard.svh"
  `include "rdg_axi_mem.svh"
  `include "rdg_apb_drv.svh"
  `include "rdg_afe_drv.svh"
  `include "rdg_axi_requester.svh"
  `include "rdg_bus_monitor.svh"
  `include "rdg_job_item.svh"
  `include "rdg_rand_round.svh"
  `include "rdg_tb_cov.svh"
  `include "rdg_tb_env.svh"

endpackage
