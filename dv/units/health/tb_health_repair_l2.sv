// =============================================================================
// tb_health_repair_l2.sv : pass-2 channel repair with two lanes
// =============================================================================

module tb_health_repair_l2;

  tb_health_repair #(.NUM_LANES(2)) u_tb ();

endmodule
