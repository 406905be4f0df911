// =============================================================================
// rdg_sram_2p_oracle.sv : oracle-data core of the two-port macro models
// =============================================================================

// Port A writes and port B reads, as the macro wrapper ties them. Only the word
// that holds the oracle datum is tracked. Every other read returns the
// complement of the datum, which stands for any other element because the
// units never look at data. oracle_data is left undriven, so the proof script
// makes it free, and the harness ties it to its own datum.
module rdg_sram_2p_oracle #(
    parameter int WIDTH  = 32,
    parameter int ADDR_W = 6
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [ WIDTH-1:0] oracle_data;

  logic              held_r = 1'b0;
  logic [ADDR_W-1:0] held_addr_r;
  logic [ WIDTH-1:0] rdata_r;
  logic              collision;

  // ---------------------------------------------------------------------------
  // Tracked word
  // ---------------------------------------------------------------------------
  // A read and a write of one word in the same cycle leave both unknown in the
  // macro, so the model drops the word and returns other data.
  logic [ WIDTH-1:0] other_data;

  assign other_data = ~oracle_data;

  assign collision  = i_wr_en && i_rd_en && (i_wr_addr == i_rd_addr);

  always_ff @(posedge i_clk) begin
    if (i_wr_en && (i_wdata == oracle_data) && !collision) begin
      held_r      <= 1'b1;
      held_addr_r <= i_wr_addr;
    end else if (i_wr_en && (i_wr_addr == held_addr_r)) begin
      held_r <= 1'b0;
    end
    if (i_rd_en) begin
      rdata_r <= (held_r && !collision && (i_rd_addr == held_addr_r)) ? oracle_data : other_data;
    end
  end

  assign o_rdata = rdata_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The progress proofs leave the data out
`ifndef PROGRESS
  always_comb begin
    a_single :
    assert (!(held_r && i_wr_en && (i_wdata == oracle_data) && (i_wr_addr != held_addr_r)));
  end
`endif

endmodule
