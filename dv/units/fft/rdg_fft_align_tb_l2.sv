// =============================================================================
// rdg_fft_align_tb_l2.sv : input aligner testbench, two lanes
// =============================================================================

module rdg_fft_align_tb_l2;

  rdg_fft_align_tb #(.NUM_LANES(2)) u_tb ();

endmodule
