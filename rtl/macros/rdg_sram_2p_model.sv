// =============================================================================
// rdg_sram_2p_model.sv : behavioural core of the two-port SRAM macros
// =============================================================================

module rdg_sram_2p_model #(
    parameter int WIDTH  = 32,
    parameter int ADDR_W = 10
) (
    input  logic              i_clk_a,
    input  logic              i_men_a,
    input  logic              i_wen_a,
    input  logic              i_ren_a,
    input  logic [ADDR_W-1:0] i_addr_a,
    input  logic [ WIDTH-1:0] i_din_a,
    input  logic [ WIDTH-1:0] i_bm_a,
    input  logic              i_dly_a,
    input  logic              i_bist_en_a,
    output logic [ WIDTH-1:0] o_dout_a,
    // Both ports run on one clock in this design
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              i_clk_b,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              i_men_b,
    input  logic              i_wen_b,
    input  logic              i_ren_b,
    input  logic [ADDR_W-1:0] i_addr_b,
    input  logic [ WIDTH-1:0] i_din_b,
    input  logic [ WIDTH-1:0] i_bm_b,
    input  logic              i_dly_b,
    input  logic              i_bist_en_b,
    output logic [ WIDTH-1:0] o_dout_b
);

  localparam int DEPTH = 2 ** ADDR_W;

  logic [WIDTH-1:0] mem_r     [DEPTH];
  logic [WIDTH-1:0] dout_a_r;
  logic [WIDTH-1:0] dout_b_r;
  logic [WIDTH-1:0] merged_a;
  logic [WIDTH-1:0] merged_b;
  logic             access_a;
  logic             access_b;
  logic             collision;

  // ---------------------------------------------------------------------------
  // Port collision
  // ---------------------------------------------------------------------------
  // The macro has no conflict handling, so both ports on one address with
  // either one writing leave the read data unknown
  assign access_a  = i_men_a && (i_wen_a || i_ren_a);
  assign access_b  = i_men_b && (i_wen_b || i_ren_b);
  assign collision = access_a && access_b && (i_wen_a || i_wen_b) && (i_addr_a == i_addr_b);

  // ---------------------------------------------------------------------------
  // Array and read registers
  // ---------------------------------------------------------------------------
  assign merged_a  = (mem_r[i_addr_a] & ~i_bm_a) | (i_din_a & i_bm_a);
  assign merged_b  = (mem_r[i_addr_b] & ~i_bm_b) | (i_din_b & i_bm_b);

  // One process models both ports because they share a clock
  always_ff @(posedge i_clk_a) begin
    if (i_men_a && i_wen_a) begin
      mem_r[i_addr_a] <= collision ? 'x : merged_a;
      if (i_ren_a) begin
        dout_a_r <= merged_a;
      end
    end else if (i_men_a && i_ren_a) begin
      dout_a_r <= collision ? 'x : mem_r[i_addr_a];
    end

    if (i_men_b && i_wen_b) begin
      mem_r[i_addr_b] <= collision ? 'x : merged_b;
      if (i_ren_b) begin
        dout_b_r <= merged_b;
      end
    end else if (i_men_b && i_ren_b) begin
      dout_b_r <= collision ? 'x : mem_r[i_addr_b];
    end
  end

  assign o_dout_a = dout_a_r;
  assign o_dout_b = dout_b_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Controls are checked from the third edge on. The two-port wrapper holds
  // each write for a cycle in a register without reset, which carries an
  // unknown enable of the first edge into the second.
  a_dly_tied :
  assert property (@(posedge i_clk_a) i_dly_a === 1'b1 && i_dly_b === 1'b1)
  else $error("%m: DLY must be tied high");

  a_bist_off :
  assert property (@(posedge i_clk_a) i_bist_en_a === 1'b0 && i_bist_en_b === 1'b0)
  else $error("%m: BIST_EN must be tied low");

  a_men_known :
  assert property (@(posedge i_clk_a) ##2 !$isunknown({i_men_a, i_men_b}))
  else $error("%m: MEN is unknown");

  a_ctrl_known_a :
  assert property (@(posedge i_clk_a) ##2 i_men_a |-> !$isunknown({i_wen_a, i_ren_a, i_addr_a}))
  else $error("%m: port A control or address unknown during an access");

  a_ctrl_known_b :
  assert property (@(posedge i_clk_a) ##2 i_men_b |-> !$isunknown({i_wen_b, i_ren_b, i_addr_b}))
  else $error("%m: port B control or address unknown during an access");

  a_no_collision :
  assert property (@(posedge i_clk_a) ##2 !collision)
  else $error("%m: both ports on one address with a write");

endmodule
