// =============================================================================
// rdg_tb_ctl_if.sv : testbench clock, reset and cycle count
// =============================================================================

interface rdg_tb_ctl_if (
    input logic i_clk
);

  // Driven by the test top; the model testbench only needs the type
  /* verilator lint_off UNUSEDSIGNAL */
  logic   rst_n;
  /* verilator lint_on UNUSEDSIGNAL */
  longint cycle;

  initial cycle = 0;
  always @(posedge i_clk) cycle <= cycle + 1;

endinterface
