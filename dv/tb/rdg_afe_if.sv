// =============================================================================
// rdg_afe_if.sv : AFE deserializer port bundle for the testbench
// =============================================================================

// Driven and sampled by testbench classes through virtual interfaces
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
interface rdg_afe_if
  import rdg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n
);

  logic [AFE_LANES-1:0][ADC_W-1:0] data;
  logic [AFE_LANES-1:0]            ovr;
  logic                            frame;
  logic                            acq_start;

endinterface
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
