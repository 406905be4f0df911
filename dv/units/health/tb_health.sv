// =============================================================================
// tb_health.sv : all channel health testbenches in one run
// =============================================================================

module tb_health;

  tb_health_impulse #(.STANDALONE(1'b0)) u_impulse ();
  tb_health_stats #(.STANDALONE(1'b0)) u_stats ();
  tb_health_repair #(.STANDALONE(1'b0)) u_repair ();

  initial begin
    wait (u_impulse.done && u_stats.done && u_repair.done);
    if (u_impulse.passed && u_stats.passed && u_repair.passed) $display("TEST PASSED");
    else
      $display(
          "TEST FAILED: impulse %0b, median %0b, repair %0b",
          u_impulse.passed,
          u_stats.passed,
          u_repair.passed
      );
    $finish;
  end

endmodule
