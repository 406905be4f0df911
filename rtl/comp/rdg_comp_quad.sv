// =============================================================================
// rdg_comp_quad.sv : pass-4 rows into four-row beats
// =============================================================================

module rdg_comp_quad
  import rdg_pkg::*;
  import rdg_comp_pkg::*;
#(
    parameter int NUM_LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pass control
    input logic                  i_start,
    input logic                  i_flush,
    // Takes the first beat of a pair, used by the two-lane build only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                  i_enable,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [QUAD_CNT_W-1:0] i_quads,

    // Element stream from the FFT engine
    input  logic                                  i_valid,
    output logic                                  o_ready,
    input  cplx16_t [              NUM_LANES-1:0] i_data,
    input  logic    [rdg_engine_pkg::STRIP_W-1:0] i_strip,
    input  logic    [                 LINE_W-1:0] i_line,
    input  logic    [                  POS_W-1:0] i_pos,
    input  logic                                  i_last,

    // Four-row beats
    output logic              o_quad_valid,
    input  logic              i_quad_ready,
    output quad_t             o_quad,
    output logic  [COL_W-1:0] o_col,
    output logic              o_done
);

  localparam int HALVES = QUAD_ROWS / NUM_LANES;

  logic [QUAD_IDX_W-1:0] index_r;
  logic                  done_r;
  logic                  quad_fire;
  logic                  in_fire;

  if (NUM_LANES != 4 && NUM_LANES != 2) begin : g_bad_lanes
    $error("rdg_comp_quad: NUM_LANES must be 4 or 2");
  end

  // ---------------------------------------------------------------------------
  // Beat pairing
  // ---------------------------------------------------------------------------
  logic half_r;

  if (NUM_LANES == QUAD_ROWS) begin : g_four
    assign o_quad_valid = i_rst_n && i_valid && !done_r;
    assign o_ready      = i_rst_n && i_quad_ready && !done_r;
    assign o_quad       = i_data;
    assign half_r       = 1'b0;

  end else begin : g_two
    // Rows 4g and 4g+1 arrive one beat ahead of rows 4g+2 and 4g+3
    cplx16_t [NUM_LANES-1:0] hold_r;

    assign o_quad_valid = i_rst_n && i_valid && half_r && !done_r;
    assign o_ready      = i_rst_n && !done_r && (half_r ? i_quad_ready : i_enable);
    assign o_quad       = {i_data, hold_r};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush || i_start) begin
        half_r <= 1'b0;
      end else if (in_fire) begin
        half_r <= !half_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (in_fire && !half_r) begin
        hold_r <= i_data;
      end
    end
  end

  assign in_fire   = i_valid && o_ready;
  assign quad_fire = o_quad_valid && i_quad_ready;

  // ---------------------------------------------------------------------------
  // Quad index
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      index_r <= '0;
      done_r  <= !i_rst_n || i_flush;
    end else if (quad_fire) begin
      index_r <= index_r + 1'b1;
      done_r  <= (QUAD_CNT_W'(index_r) == i_quads - 1'b1);
    end
  end

  assign o_col  = index_r[COL_W-1:0];
  assign o_done = done_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [  COL_W-1:0] exp_pos;
  logic [GROUP_W-1:0] exp_group;
  logic [ LINE_W-1:0] exp_line;
  logic               exp_last;

  assign exp_pos = index_r[COL_W-1:0];
  assign exp_group = index_r[QUAD_IDX_W-1:COL_W];
  assign exp_line = LINE_W'({exp_group[GROUPS_IN_STRIP_W-1:0], half_r, 1'b0});
  assign exp_last  = (exp_group[GROUPS_IN_STRIP_W-1:0] == '1) && (exp_pos == '1) &&
                     (half_r || (HALVES == 1));

  // Beats follow the pass-4 order of the FFT engine
  a_stream_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_fire |-> (i_pos == POS_W'(exp_pos)) && (i_line == exp_line) &&
                  (i_strip == rdg_engine_pkg::STRIP_W'(exp_group[GROUP_W-1:GROUPS_IN_STRIP_W])) &&
                  (i_last == exp_last))
  else $error("%m: beat at strip %0d line %0d pos %0d out of order", i_strip, i_line, i_pos);

  a_quads_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> (i_quads != '0) && (i_quads[COL_W-1:0] == '0))
  else $error("%m: pass of %0d beats is not whole row groups", i_quads);

  a_no_quad_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |-> !quad_fire)
  else $error("%m: beat taken after the last row group");
`endif

endmodule
