// =============================================================================
// rdg_tb_ctl_if.sv : testbench clock, reset and cycle count
// =============================================================================

interface rdg_tb_ctl_if (
    input logic i_clk
);

  logic   rst_n;
  longint cycle;

  initial cycle = 0;
  always @(posedge i_clk) cycle <= cycle + 1;

endinterface
