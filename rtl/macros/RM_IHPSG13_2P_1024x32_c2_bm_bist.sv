// =============================================================================
// RM_IHPSG13_2P_1024x32_c2_bm_bist.sv : simulation model of the 1024x32 two-port SRAM macro
// =============================================================================

module RM_IHPSG13_2P_1024x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 9:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    // BIST pins are tied off by the wrappers and not modelled beyond the enable
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 9:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 9:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 9:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
    /* verilator lint_on UNUSEDSIGNAL */
);

  rdg_sram_2p_model #(
      .WIDTH (32),
      .ADDR_W(10)
  ) u_core (
      .i_clk_a    (A_CLK),
      .i_men_a    (A_MEN),
      .i_wen_a    (A_WEN),
      .i_ren_a    (A_REN),
      .i_addr_a   (A_ADDR),
      .i_din_a    (A_DIN),
      .i_bm_a     (A_BM),
      .i_dly_a    (A_DLY),
      .i_bist_en_a(A_BIST_EN),
      .o_dout_a   (A_DOUT),
      .i_clk_b    (B_CLK),
      .i_men_b    (B_MEN),
      .i_wen_b    (B_WEN),
      .i_ren_b    (B_REN),
      .i_addr_b   (B_ADDR),
      .i_din_b    (B_DIN),
      .i_bm_b     (B_BM),
      .i_dly_b    (B_DLY),
      .i_bist_en_b(B_BIST_EN),
      .o_dout_b   (B_DOUT)
  );

endmodule
