// =============================================================================
// rdg_fft_lane.sv : one radix-2^2 SDF pipeline lane
// =============================================================================

module rdg_fft_lane
  import rdg_pkg::*;
  import rdg_fft_pkg::*;
#(
    parameter  int MAX_LOG2   = 10,
    parameter  int INTERLEAVE = 4,
    localparam int NUM_TW     = num_twiddles(MAX_LOG2),
    localparam int ADDR_W     = $clog2(stage_delay(MAX_LOG2, INTERLEAVE, 0)),
    localparam int LANE_SAT_W = 6
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_step,
    input  logic                         i_entry_load,
    input  logic        [  MAX_LOG2-1:0] i_entry_sel_nxt,
    input  stage_ctrl_t                  i_stage_ctrl_nxt[MAX_LOG2],
    input  logic                         i_stage_load,
    input  rotate_t                      i_rotate_ahead  [MAX_LOG2],
    input  logic        [    ADDR_W-1:0] i_stage_addr    [MAX_LOG2],
    input  twiddle_t                     i_twiddle       [  NUM_TW],
    input  logic                         i_tw_count      [  NUM_TW],
    input  cplx16_t                      i_data,
    output cplx18_t                      o_data,
    output logic        [LANE_SAT_W-1:0] o_sat_count,
    // Rows of the delay lines shared by the lanes, unused in other stages
    output delay_row_t                   o_row_wdata     [MAX_LOG2],
    input  delay_row_t                   i_row_rdata     [MAX_LOG2]
);

  logic    [   MAX_LOG2-1:0] entry_sel_r;
  cplx18_t                   input_r;
  rotate_t                   rotate_next [MAX_LOG2];
  cplx18_t                   stage_in    [MAX_LOG2];
  cplx18_t                   stage_out   [MAX_LOG2];
  presum_t                   stage_sum   [MAX_LOG2];
  cplx18_t                   stage_fwd   [MAX_LOG2];
  logic    [STAGE_SAT_W-1:0] bfly_sat    [MAX_LOG2];
  logic    [STAGE_SAT_W-1:0] tw_sat      [  NUM_TW];
  logic    [ LANE_SAT_W-1:0] sat_sum;
  logic    [ LANE_SAT_W-1:0] sat_count_r;

  // ---------------------------------------------------------------------------
  // Entry stage and input registers
  // ---------------------------------------------------------------------------
  // Each lane holds the entry select itself, so the port only loads a
  // register and the stage input multiplexers start from a local flip-flop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_sel_r <= '0;
    end else if (i_entry_load) begin
      entry_sel_r <= i_entry_sel_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      input_r.re <= DATA_W'(i_data.re);
      input_r.im <= DATA_W'(i_data.im);
    end
  end

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  // A stage rotates the word it hands over for the rotation of the next stage
  always_comb begin
    for (int t = 0; t < MAX_LOG2 - 1; t++) begin
      rotate_next[t] = i_rotate_ahead[t+1];
    end
    rotate_next[MAX_LOG2-1] = '0;
  end

  for (genvar t = 0; t < MAX_LOG2; t++) begin : g_stage
    localparam int DELAY = stage_delay(MAX_LOG2, INTERLEAVE, t);
    localparam int STAGE_ADDR_W = $clog2(DELAY);

    // Entry point of the smaller sizes
    if (t == 0) begin : g_first
      assign stage_in[t] = input_r;
    end else if (t <= MAX_LOG2 - LOG2_N_MIN) begin : g_entry
      assign stage_in[t] = entry_sel_r[t] ? input_r : stage_fwd[t-1];
    end else begin : g_chain
      assign stage_in[t] = stage_fwd[t-1];
    end

    rdg_fft_bfly #(
        .DELAY (DELAY),
        .SHARED(delay_shared(DELAY))
    ) u_bfly (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_step       (i_step),
        .i_ctrl_nxt   (i_stage_ctrl_nxt[t]),
        .i_ctrl_load  (i_stage_load),
        .i_rotate_next(rotate_next[t]),
        .i_addr       (i_stage_addr[t][STAGE_ADDR_W-1:0]),
        .i_data       (stage_in[t]),
        .o_data       (stage_out[t]),
        .o_data_sum   (stage_sum[t]),
        .o_sat_count  (bfly_sat[t]),
        .o_row_wdata  (o_row_wdata[t]),
        .i_row_rdata  (i_row_rdata[t])
    );

    // Twiddle multiplier
    if (has_twiddle(MAX_LOG2, t)) begin : g_twiddle
      localparam int TW = twiddle_index(MAX_LOG2, t);

      rdg_fft_twmul u_twmul (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_step     (i_step),
          .i_count    (i_tw_count[TW]),
          .i_twiddle  (i_twiddle[TW]),
          .i_data     (stage_out[t]),
          .i_data_sum (stage_sum[t]),
          .o_data     (stage_fwd[t]),
          .o_sat_count(tw_sat[TW])
      );
    end else begin : g_direct
      assign stage_fwd[t] = stage_out[t];
    end
  end

  assign o_data = stage_fwd[MAX_LOG2-1];

  // ---------------------------------------------------------------------------
  // Saturation count
  // ---------------------------------------------------------------------------
  always_comb begin
    sat_sum = '0;
    for (int t = 0; t < MAX_LOG2; t++) begin
      sat_sum += LANE_SAT_W'(bfly_sat[t]);
    end
    for (int w = 0; w < NUM_TW; w++) begin
      sat_sum += LANE_SAT_W'(tw_sat[w]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_count_r <= '0;
    end else begin
      sat_count_r <= sat_sum;
    end
  end

  assign o_sat_count = sat_count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The reset can come from a register, which rises at the edge where it
  // first resets this unit, so every check also waits for the sampled reset
  a_entry_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n)) i_step |-> $onehot(
      entry_sel_r
  ) && (entry_sel_r >> (MAX_LOG2 - LOG2_N_MIN + 1) == '0))
  else $error("%m: entry stage select %b is not one stage in range", entry_sel_r);

endmodule
