// =============================================================================
// tb_comp_l2.sv : compounder testbench in the two-lane build
// =============================================================================

module tb_comp_l2;

  tb_comp #(.NUM_LANES(2)) u_tb ();

endmodule
