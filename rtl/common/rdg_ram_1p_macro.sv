// =============================================================================
// rdg_ram_1p_macro.sv : one SG13G2 one-port SRAM macro by shape
// =============================================================================

module rdg_ram_1p_macro #(
    parameter int MACRO_WIDTH = 32,
    parameter int MACRO_DEPTH = 1024,
    localparam int ADDR_W = $clog2(MACRO_DEPTH)
) (
    input  logic                   i_clk,
    input  logic                   i_en,
    input  logic                   i_we,
    input  logic [     ADDR_W-1:0] i_addr,
    input  logic [MACRO_WIDTH-1:0] i_wdata,
    output logic [MACRO_WIDTH-1:0] o_rdata
);

  logic read_en;
  logic write_en;

  assign read_en  = i_en && !i_we;
  assign write_en = i_en && i_we;

  // ---------------------------------------------------------------------------
  // Macro by shape
  // ---------------------------------------------------------------------------
  // Bit masks are tied to all ones, BIST is off and DLY is tied high as the
  // macro datasheet requires
  if (MACRO_DEPTH == 64 && MACRO_WIDTH == 64) begin : g_64x64
    RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (write_en),
        .A_REN      (read_en),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 16) begin : g_256x16
    RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (write_en),
        .A_REN      (read_en),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
    RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (write_en),
        .A_REN      (read_en),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 48) begin : g_256x48
    RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (write_en),
        .A_REN      (read_en),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 64) begin : g_256x64
    RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (write_en),
        .A_REN      (read_en),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 8) begin : g_512x8
    RM_IHPSG13_1P_512x8_c3_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (write_en),
        .A_REN      (read_en),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 16) begin : g_512x16
    RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (write_en),
        .A_REN      (read_en),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 32) begin : g_512x32
    RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (write_en),
        .A_REN      (read_en),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 64) begin : g_512x64
    RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (write_en),
        .A_REN      (read_en),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 8) begin : g_1024x8
    RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (write_en),
        .A_REN      (read_en),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 16) begin : g_1024x16
    RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (write_en),
        .A_REN      (read_en),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 32) begin : g_1024x32
    RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (write_en),
        .A_REN      (read_en),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (MACRO_DEPTH == 1024 && MACRO_WIDTH == 64) begin : g_1024x64
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (write_en),
        .A_REN      (read_en),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ('1),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else begin : g_no_macro
    $error("rdg_ram_1p_macro: no one-port macro of this shape");
  end

endmodule
