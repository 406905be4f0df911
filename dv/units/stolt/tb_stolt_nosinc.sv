// =============================================================================
// tb_stolt_nosinc.sv : Stolt testbench in the build without the sinc
// =============================================================================

module tb_stolt_nosinc;

  tb_stolt #(
      .SINC_EN(1'b0)
  ) u_tb ();

endmodule
