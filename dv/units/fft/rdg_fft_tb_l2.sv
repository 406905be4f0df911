// =============================================================================
// rdg_fft_tb_l2.sv : FFT engine testbench, two-lane 512-point build
// =============================================================================

module rdg_fft_tb_l2;

  rdg_fft_tb #(
      .NUM_LANES   (2),
      .FFT_MAX_LOG2(9)
  ) u_tb ();

endmodule
