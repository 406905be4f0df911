// =============================================================================
// tb_img_out_l2.sv : output unit testbench, two lanes
// =============================================================================

module tb_img_out_l2;

  tb_comp #(
      .NUM_LANES(2),
      .IMG_OUT  (1'b1)
  ) u_tb ();

endmodule
