// =============================================================================
// rdg_ram_2p_macro.sv : oracle-address macro model for the proofs
// =============================================================================

// Same ports and read timing as the macro wrapper. Only the word that holds the
// oracle marker is stored. Every other read returns the complement of the
// marker, which stands for any other value because the units never look at
// data. A lost, overwritten or misplaced marker then shows at the output.
module rdg_ram_2p_macro #(
    parameter  int MACRO_WIDTH = 32,
    parameter  int MACRO_DEPTH = 64,
    localparam int WIDTH       = MACRO_WIDTH,
    localparam int ADDR_W      = $clog2(MACRO_DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam logic [WIDTH-1:0] MARK = WIDTH'({(WIDTH + 31) / 32{32'hC0DE_5EED}});

  logic              held_r = 1'b0;
  logic [ADDR_W-1:0] held_addr_r;
  logic [ WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_wr_en && (i_wdata == MARK)) begin
      held_r      <= 1'b1;
      held_addr_r <= i_wr_addr;
    end else if (i_wr_en && (i_wr_addr == held_addr_r)) begin
      held_r <= 1'b0;
    end
    if (i_rd_en) begin
      rdata_r <= (held_r && (i_rd_addr == held_addr_r)) ? MARK : ~MARK;
    end
  end

  assign o_rdata = rdata_r;

  a_single :
  assert property (@(posedge i_clk)
      !(held_r && i_wr_en && (i_wdata == MARK) && (i_wr_addr != held_addr_r)));

endmodule
