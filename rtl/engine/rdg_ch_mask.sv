// =============================================================================
// rdg_ch_mask.sv : channel mask on the pass-2 element stream
// =============================================================================

module rdg_ch_mask
  import rdg_pkg::*;
  import rdg_engine_pkg::*;
#(
    parameter int NUM_LANES = 4,
    parameter bit HEALTH_EN = 1'b0
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_en,
    input  logic      [   NUM_CH-1:0] i_mask,
    // Lines of the pass, used only by the channel repair
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [     GRID_W:0] i_lines,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_flush,
    // Element stream in
    input  logic                      i_valid,
    output logic                      o_ready,
    input  cplx16_t   [NUM_LANES-1:0] i_data,
    input  beat_tag_t                 i_tag,
    // Element stream out
    output logic                      o_valid,
    input  logic                      i_ready,
    output cplx16_t   [NUM_LANES-1:0] o_data,
    output beat_tag_t                 o_tag
);

  if (HEALTH_EN) begin : g_repair
    // Masked channels are interpolated from their good neighbours
    rdg_health_repair #(
        .NUM_LANES(NUM_LANES)
    ) u_repair (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (i_en),
        .i_good (i_mask),
        .i_lines(i_lines),
        .i_flush(i_flush),
        .i_valid(i_valid),
        .o_ready(o_ready),
        .i_data (i_data),
        .i_tag  (i_tag),
        .o_valid(o_valid),
        .i_ready(i_ready),
        .o_data (o_data),
        .o_tag  (o_tag)
    );
  end else begin : g_zero
    typedef struct packed {
      cplx16_t [NUM_LANES-1:0] data;
      beat_tag_t               tag;
    } beat_t;

    // ---------------------------------------------------------------------------
    // Mask
    // ---------------------------------------------------------------------------
    // Positions 64 and up are the aperture padding, which is already zero.
    beat_t masked;
    logic  drop;

    assign drop = i_en && (i_tag.pos < POS_W'(NUM_CH)) && !i_mask[i_tag.pos[CH_W-1:0]];

    always_comb begin
      masked.data = drop ? '0 : i_data;
      masked.tag  = i_tag;
    end

    // ---------------------------------------------------------------------------
    // Output register with skid entry
    // ---------------------------------------------------------------------------
    // The skid entry keeps o_ready a register output.
    logic  out_valid_r;
    logic  skid_valid_r;
    beat_t out_r;
    beat_t skid_r;
    logic  accept;
    logic  advance;

    assign o_ready = i_rst_n && !skid_valid_r;
    assign accept  = i_valid && o_ready;
    assign advance = !out_valid_r || i_ready;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        out_valid_r  <= 1'b0;
        skid_valid_r <= 1'b0;
      end else if (advance) begin
        out_valid_r  <= skid_valid_r || accept;
        skid_valid_r <= 1'b0;
      end else if (accept) begin
        skid_valid_r <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (advance) begin
        out_r <= skid_valid_r ? skid_r : masked;
      end else if (accept) begin
        skid_r <= masked;
      end
    end

    assign o_valid = out_valid_r && i_rst_n;
    assign o_data  = out_r.data;
    assign o_tag   = out_r.tag;

    // ---------------------------------------------------------------------------
    // Assertions
    // ---------------------------------------------------------------------------
    a_quiet_in_reset :
    assert property (@(posedge i_clk) !i_rst_n |-> !o_ready && !o_valid)
    else $error("%m: handshake in reset");

    a_out_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
        (o_valid && !i_ready) |=> (o_valid && $stable(
        out_r
    )))
    else $error("%m: output beat dropped or changed before it was taken");

    a_skid_only_when_stalled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) skid_valid_r |-> out_valid_r)
    else $error("%m: skid entry filled while the output register is empty");
  end

endmodule
