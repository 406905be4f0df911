// =============================================================================
// rdg_nco.sv : per-line phase accumulators for the steering rotators
// =============================================================================

module rdg_nco
  import rdg_pkg::*;
  import rdg_stolt_pkg::*;
#(
    parameter int NUM_LANES = 4
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_en,
    input  logic                   i_start,
    input  phase_t                 i_start0,
    input  phase_t                 i_start_step,
    input  phase_t                 i_inc0,
    input  phase_t                 i_inc_step,
    input  logic                   i_jump,
    input  logic                   i_beat,
    input  logic   [   LINE_W-1:0] i_line,
    input  logic   [    POS_W-1:0] i_pos,
    output phase_t [NUM_LANES-1:0] o_phase
);

  localparam int LANE_W = $clog2(NUM_LANES);
  localparam logic [POS_W-1:0] JUMP_POS = POS_W'(LAT_SIZE / 2);
  localparam int JUMP_SHIFT = LOG2_LAT;

  // ---------------------------------------------------------------------------
  // Line bases
  // ---------------------------------------------------------------------------
  phase_t                 base_start_r;
  phase_t                 base_inc_r;
  phase_t [NUM_LANES-1:0] lane_start_ofs;
  phase_t [NUM_LANES-1:0] lane_inc_ofs;
  logic                   first_pos;

  assign first_pos = (i_pos == '0);

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_start_ofs[l] = i_start_step * PHASE_W'(l);
      lane_inc_ofs[l]   = i_inc_step * PHASE_W'(l);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_start_r <= '0;
      base_inc_r   <= '0;
    end else if (i_start) begin
      base_start_r <= i_start0;
      base_inc_r   <= i_inc0;
    end else if (i_en && i_beat && first_pos) begin
      base_start_r <= base_start_r + (i_start_step << LANE_W);
      base_inc_r   <= base_inc_r + (i_inc_step << LANE_W);
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  phase_t                 acc_r     [LINES_IN_FLIGHT];
  phase_t                 inc_r     [LINES_IN_FLIGHT];
  phase_t [NUM_LANES-1:0] phase_nxt;
  phase_t [NUM_LANES-1:0] inc_nxt;
  logic   [   LINE_W-1:0] line_idx  [      NUM_LANES];
  phase_t [NUM_LANES-1:0] phase_r;

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      line_idx[l] = i_line + LINE_W'(l);
      if (first_pos) begin
        phase_nxt[l] = base_start_r + lane_start_ofs[l];
        inc_nxt[l]   = base_inc_r + lane_inc_ofs[l];
      end else begin
        phase_nxt[l] = acc_r[line_idx[l]];
        inc_nxt[l]   = inc_r[line_idx[l]];
      end
      if (i_jump && (i_pos == JUMP_POS)) begin
        phase_nxt[l] = phase_nxt[l] - (inc_nxt[l] << JUMP_SHIFT);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en && i_beat) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        acc_r[line_idx[l]] <= phase_nxt[l] + inc_nxt[l];
        inc_r[line_idx[l]] <= inc_nxt[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      phase_r <= phase_nxt;
    end
  end

  assign o_phase = phase_r;

endmodule
