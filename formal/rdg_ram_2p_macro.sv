// =============================================================================
// rdg_ram_2p_macro.sv : oracle-address macro model for the proofs
// =============================================================================

// Same ports and read timing as the macro wrapper, built on the oracle-address
// model of the RAM wrapper
module rdg_ram_2p_macro #(
    parameter  int MACRO_WIDTH = 32,
    parameter  int MACRO_DEPTH = 64,
    localparam int ADDR_W      = $clog2(MACRO_DEPTH)
) (
    input  logic                   i_clk,
    input  logic                   i_wr_en,
    input  logic [     ADDR_W-1:0] i_wr_addr,
    input  logic [MACRO_WIDTH-1:0] i_wdata,
    input  logic                   i_rd_en,
    input  logic [     ADDR_W-1:0] i_rd_addr,
    output logic [MACRO_WIDTH-1:0] o_rdata
);

  rdg_ram_2p #(
      .WIDTH(MACRO_WIDTH),
      .DEPTH(MACRO_DEPTH)
  ) u_model (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_addr),
      .i_wdata  (i_wdata),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rdata  (o_rdata)
  );

endmodule
