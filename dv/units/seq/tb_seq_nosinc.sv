// =============================================================================
// tb_seq_nosinc.sv : sequencer testbench of a build without SINC_EN
// =============================================================================

`timescale 1ns / 1ps

module tb_seq_nosinc;

  tb_seq #(
      .SINC_EN(1'b0)
  ) u_tb ();

endmodule
