// =============================================================================
// RM_IHPSG13_1P_8192x32_c4.sv : simulation model of the 8192x32 one-port SRAM macro
// =============================================================================

module RM_IHPSG13_1P_8192x32_c4 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [12:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT
);

  rdg_sram_1p_model #(
      .WIDTH (32),
      .ADDR_W(13)
  ) u_core (
      .i_clk    (A_CLK),
      .i_men    (A_MEN),
      .i_wen    (A_WEN),
      .i_ren    (A_REN),
      .i_addr   (A_ADDR),
      .i_din    (A_DIN),
      .i_bm     ('1),
      .i_dly    (A_DLY),
      .i_bist_en(1'b0),
      .o_dout   (A_DOUT)
  );

endmodule
