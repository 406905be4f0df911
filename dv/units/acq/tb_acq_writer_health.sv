// =============================================================================
// tb_acq_writer_health.sv : acquisition writer with channel health
// =============================================================================

module tb_acq_writer_health;

  tb_acq_writer #(.HEALTH_EN(1'b1)) u_tb ();

endmodule
