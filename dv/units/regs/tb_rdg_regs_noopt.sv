// =============================================================================
// tb_rdg_regs_noopt.sv : register file testbench, build without options
// =============================================================================

module tb_rdg_regs_noopt;

  tb_rdg_regs #(
      .HEALTH_EN  (1'b0),
      .SINC_EN    (1'b0),
      .COMPOUND_EN(1'b0)
  ) u_tb ();

endmodule
