// =============================================================================
// tb_rdg_regs_layout.sv : register file testbench, layout build
// =============================================================================

module tb_rdg_regs_layout;

  tb_rdg_regs #(
      .NUM_LANES   (2),
      .FFT_MAX_LOG2(9)
  ) u_tb ();

endmodule
