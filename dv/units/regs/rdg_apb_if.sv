// =============================================================================
// rdg_apb_if.sv : APB4 bus signals for the register testbench
// =============================================================================

interface rdg_apb_if
  import rdg_pkg::*;
(
    // The clock is read through the virtual interface only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic                    rst_n;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_ADDR_W-1:0] paddr;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [             2:0] pprot;
  logic                    pready;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pslverr;

endinterface
