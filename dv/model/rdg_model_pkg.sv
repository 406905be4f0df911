// =============================================================================
// rdg_model_pkg.sv : transaction-level reference model
// =============================================================================

package rdg_model_pkg;

  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  `include "rdg_acq_model.svh"
  `include "rdg_job_model.svh"
  `include "rdg_mig_model.svh"
  `include "rdg_health_model.svh"

endpackage
