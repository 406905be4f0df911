// =============================================================================
// rdg_sram_1p_model.sv : behavioural core of the one-port SRAM macros
// =============================================================================

module rdg_sram_1p_model #(
    parameter int WIDTH  = 32,
    parameter int ADDR_W = 10
) (
    input  logic              i_clk,
    input  logic              i_men,
    input  logic              i_wen,
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_din,
    input  logic [ WIDTH-1:0] i_bm,
    input  logic              i_dly,
    input  logic              i_bist_en,
    output logic [ WIDTH-1:0] o_dout
);

  localparam int DEPTH = 2 ** ADDR_W;

  logic [WIDTH-1:0] mem_r  [DEPTH];
  logic [WIDTH-1:0] dout_r;
  logic [WIDTH-1:0] merged;

  // ---------------------------------------------------------------------------
  // Array and read register
  // ---------------------------------------------------------------------------
  assign merged = (mem_r[i_addr] & ~i_bm) | (i_din & i_bm);

  // A write with the read enable also set passes the new word through
  always_ff @(posedge i_clk) begin
    if (i_men && i_wen) begin
      mem_r[i_addr] <= merged;
      if (i_ren) begin
        dout_r <= merged;
      end
    end else if (i_men && i_ren) begin
      dout_r <= mem_r[i_addr];
    end
  end

  assign o_dout = dout_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Controls are checked from the third edge on. The two-port wrapper holds
  // each write for a cycle in a register without reset, which carries an
  // unknown enable of the first edge into the second.
  a_dly_tied :
  assert property (@(posedge i_clk) i_dly === 1'b1)
  else $error("%m: DLY must be tied high");

  a_bist_off :
  assert property (@(posedge i_clk) i_bist_en === 1'b0)
  else $error("%m: BIST_EN must be tied low");

  a_men_known :
  assert property (@(posedge i_clk) ##2 !$isunknown(i_men))
  else $error("%m: MEN is unknown");

  a_ctrl_known :
  assert property (@(posedge i_clk) ##2 i_men |-> !$isunknown({i_wen, i_ren, i_addr}))
  else $error("%m: control or address unknown during an access");

endmodule
