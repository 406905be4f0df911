// =============================================================================
// tb_dma_l2.sv : tiled DMA testbench in the two-lane build
// =============================================================================

module tb_dma_l2;

  tb_dma #(.NUM_LANES(2)) u_tb ();

endmodule
