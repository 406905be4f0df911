// =============================================================================
// tb_engine_l2.sv : engine routing test of the two-lane build
// =============================================================================

module tb_engine_l2;

  tb_engine #(
      .NUM_LANES   (2),
      .FFT_MAX_LOG2(9)
  ) u_tb ();

endmodule
