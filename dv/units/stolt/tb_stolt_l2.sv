// =============================================================================
// tb_stolt_l2.sv : Stolt testbench in the two-lane layout build
// =============================================================================

module tb_stolt_l2;

  tb_stolt #(
      .NUM_LANES   (2),
      .FFT_MAX_LOG2(9)
  ) u_tb ();

endmodule
