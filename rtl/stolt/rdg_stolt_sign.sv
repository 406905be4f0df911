// =============================================================================
// rdg_stolt_sign.sv : depth sign after the inverse axial FFT
// =============================================================================

module rdg_stolt_sign
  import rdg_pkg::*;
  import rdg_stolt_pkg::*;
#(
    parameter  int NUM_LANES = 4,
    localparam int SAT_W     = $clog2(2 * NUM_LANES + 1)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_en,
    input  logic                    i_flush,
    // Element stream in
    input  logic                    i_valid,
    output logic                    o_ready,
    input  cplx16_t [NUM_LANES-1:0] i_data,
    input  logic    [  STRIP_W-1:0] i_strip,
    input  logic    [   LINE_W-1:0] i_line,
    input  logic    [    POS_W-1:0] i_pos,
    input  logic                    i_last,
    // Element stream out
    output logic                    o_valid,
    input  logic                    i_ready,
    output cplx16_t [NUM_LANES-1:0] o_data,
    output logic    [  STRIP_W-1:0] o_strip,
    output logic    [   LINE_W-1:0] o_line,
    output logic    [    POS_W-1:0] o_pos,
    output logic                    o_last,
    output logic    [    SAT_W-1:0] o_sat_inc
);

  localparam int DEPTH = 2;
  localparam int META_W = STRIP_W + LINE_W + POS_W + 1;
  localparam int FIFO_W = NUM_LANES * 2 * SAMPLE_W + META_W;
  localparam logic signed [SAMPLE_W-1:0] MOST_NEG = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam logic signed [SAMPLE_W-1:0] MOST_POS = {1'b0, {(SAMPLE_W - 1) {1'b1}}};

  // ---------------------------------------------------------------------------
  // Negation of odd depth samples
  // ---------------------------------------------------------------------------
  cplx16_t [NUM_LANES-1:0] signed_data;
  logic    [    SAT_W-1:0] sat_count;
  logic                    negate;
  logic                    fifo_full;
  logic                    fifo_empty;
  // Read by the occupancy assertion only
  logic    [          1:0] fifo_count;
  logic                    beat;

  assign negate  = i_en && i_pos[0];
  assign o_ready = !fifo_full;
  assign beat    = i_valid && o_ready;

  // The saturated parts are counted as the ones of a flag word, not by a
  // chain of increments behind the compares
  logic [2*NUM_LANES-1:0] sat_flags;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      signed_data[l]   = i_data[l];
      sat_flags[2*l]   = negate && (i_data[l].re == MOST_NEG);
      sat_flags[2*l+1] = negate && (i_data[l].im == MOST_NEG);
      if (negate) begin
        signed_data[l].re = sat_flags[2*l] ? MOST_POS : -i_data[l].re;
        signed_data[l].im = sat_flags[2*l+1] ? MOST_POS : -i_data[l].im;
      end
    end
    sat_count = SAT_W'($countones(sat_flags));
  end

  rdg_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(DEPTH)
  ) u_stage (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_push (beat),
      .i_wdata({signed_data, i_strip, i_line, i_pos, i_last}),
      .o_full (fifo_full),
      .i_pop  (o_valid && i_ready),
      .o_rdata({o_data, o_strip, o_line, o_pos, o_last}),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  assign o_valid   = !fifo_empty;
  assign o_sat_inc = beat ? sat_count : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count <= 2'(DEPTH));

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (o_valid && !i_ready && !i_flush) |=> (o_valid && $stable(
      o_data
  ) && $stable(
      o_pos
  )));
`endif

endmodule
