// =============================================================================
// rdg_tb_pkg.sv : top-level testbench classes
// =============================================================================

package rdg_tb_pkg;

  import rdg_pkg::*;

  // Failed concurrent assertions of the checkers
  int assert_fails;

  `include "rdg_scoreboard.svh"
  `include "rdg_axi_mem.svh"
  `include "rdg_apb_drv.svh"
  `include "rdg_afe_drv.svh"
  `include "rdg_axi_requester.svh"
  `include "rdg_tb_env.svh"

endpackage
