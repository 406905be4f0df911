// =============================================================================
// RM_IHPSG13_2P_64x32_c2.sv : simulation model of the 64x32 two-port SRAM macro
// =============================================================================

module RM_IHPSG13_2P_64x32_c2 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 5:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 5:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT
);

  rdg_sram_2p_model #(
      .WIDTH (32),
      .ADDR_W(6)
  ) u_core (
      .i_clk_a    (A_CLK),
      .i_men_a    (A_MEN),
      .i_wen_a    (A_WEN),
      .i_ren_a    (A_REN),
      .i_addr_a   (A_ADDR),
      .i_din_a    (A_DIN),
      .i_bm_a     ('1),
      .i_dly_a    (A_DLY),
      .i_bist_en_a(1'b0),
      .o_dout_a   (A_DOUT),
      .i_clk_b    (B_CLK),
      .i_men_b    (B_MEN),
      .i_wen_b    (B_WEN),
      .i_ren_b    (B_REN),
      .i_addr_b   (B_ADDR),
      .i_din_b    (B_DIN),
      .i_bm_b     ('1),
      .i_dly_b    (B_DLY),
      .i_bist_en_b(1'b0),
      .o_dout_b   (B_DOUT)
  );

endmodule
