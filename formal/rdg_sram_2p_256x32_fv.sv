// =============================================================================
// rdg_sram_2p_256x32_fv.sv : oracle model of the 256x32 two-port macro
// =============================================================================

module RM_IHPSG13_2P_256x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 7:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 7:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);

  assign A_DOUT = '0;

  rdg_sram_2p_oracle #(
      .WIDTH (32),
      .ADDR_W(8)
  ) u_core (
      .i_clk    (A_CLK),
      .i_wr_en  (A_MEN && A_WEN),
      .i_wr_addr(A_ADDR),
      .i_wdata  (A_DIN),
      .i_rd_en  (B_MEN && B_REN),
      .i_rd_addr(B_ADDR),
      .o_rdata  (B_DOUT)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The wrapper writes on port A only and reads on port B only
  always_comb begin
    a_port_use : assert (!(A_MEN && A_REN) && !(B_MEN && B_WEN) && A_DLY && B_DLY);
    a_masks : assert ((A_BM == '1) && !A_BIST_EN && !B_BIST_EN);
  end

endmodule
