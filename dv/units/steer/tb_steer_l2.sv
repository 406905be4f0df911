// =============================================================================
// tb_steer_l2.sv : steering testbench in the two-lane layout build
// =============================================================================

module tb_steer_l2;

  tb_steer #(.NUM_LANES(2)) u_tb ();

endmodule
