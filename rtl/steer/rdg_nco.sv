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
    input  logic                   i_beat,
    input  logic                   i_first,
    input  logic                   i_before_jump,
    output phase_t [NUM_LANES-1:0] o_phase
);

  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int SLOTS = LINES_IN_FLIGHT / NUM_LANES;
  localparam int JUMP_SHIFT = LOG2_LAT;

  // ---------------------------------------------------------------------------
  // Lane bases, set up over the three cycles after the pass start
  // ---------------------------------------------------------------------------
  phase_t       start0_r;
  phase_t       inc0_r;
  phase_t       start_unit_r;
  phase_t       inc_unit_r;
  phase_t       start_step_r;
  phase_t       inc_step_r;
  phase_t       start_ofs_r  [NUM_LANES];
  phase_t       inc_ofs_r    [NUM_LANES];
  phase_t       start_sum_r  [NUM_LANES];
  phase_t       inc_sum_r    [NUM_LANES];
  phase_t       lane_start_r [NUM_LANES];
  phase_t       lane_inc_r   [NUM_LANES];
  logic   [2:0] setup_r;
  logic         step;

  assign step = i_en && i_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r <= '0;
    end else begin
      setup_r <= {setup_r[1:0], i_start};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      start0_r     <= i_start0;
      inc0_r       <= i_inc0;
      start_unit_r <= i_start_step;
      inc_unit_r   <= i_inc_step;
    end
  end

  // Free-running, so that each sum is a plain adder between registers; the
  // lane bases take the results once they have settled.
  always_ff @(posedge i_clk) begin
    start_step_r <= start_unit_r << LANE_W;
    inc_step_r   <= inc_unit_r << LANE_W;
    for (int l = 0; l < NUM_LANES; l++) begin
      start_ofs_r[l] <= start_unit_r * PHASE_W'(l);
      inc_ofs_r[l]   <= inc_unit_r * PHASE_W'(l);
      start_sum_r[l] <= start0_r + start_ofs_r[l];
      inc_sum_r[l]   <= inc0_r + inc_ofs_r[l];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (setup_r[2]) begin
        lane_start_r[l] <= start_sum_r[l];
        lane_inc_r[l]   <= inc_sum_r[l];
      end else if (step && i_first) begin
        lane_start_r[l] <= lane_start_r[l] + start_step_r;
        lane_inc_r[l]   <= lane_inc_r[l] + inc_step_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  // Each lane keeps its lines in a queue that turns by one slot per beat, so
  // the head always holds the line of the current beat. An entry is used again
  // only after SLOTS beats, and the jump of pass 4 is applied while it waits.
  phase_t                 acc_r   [NUM_LANES][SLOTS];
  phase_t                 inc_r   [NUM_LANES][SLOTS];
  logic                   jump_r  [NUM_LANES][SLOTS];
  phase_t [NUM_LANES-1:0] phase_r;

  always_ff @(posedge i_clk) begin
    if (step) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int s = 0; s < SLOTS - 2; s++) begin
          acc_r[l][s]  <= acc_r[l][s+1];
          inc_r[l][s]  <= inc_r[l][s+1];
          jump_r[l][s] <= jump_r[l][s+1];
        end

        acc_r[l][SLOTS-2]  <= jump_r[l][SLOTS-1]
            ? acc_r[l][SLOTS-1] - (inc_r[l][SLOTS-1] << JUMP_SHIFT) : acc_r[l][SLOTS-1];
        inc_r[l][SLOTS-2] <= inc_r[l][SLOTS-1];
        jump_r[l][SLOTS-2] <= 1'b0;

        if (i_first) begin
          acc_r[l][SLOTS-1] <= lane_start_r[l] + lane_inc_r[l];
          inc_r[l][SLOTS-1] <= lane_inc_r[l];
        end else begin
          acc_r[l][SLOTS-1] <= acc_r[l][0] + inc_r[l][0];
          inc_r[l][SLOTS-1] <= inc_r[l][0];
        end
        jump_r[l][SLOTS-1] <= i_before_jump;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        phase_r[l] <= i_first ? lane_start_r[l] : acc_r[l][0];
      end
    end
  end

  assign o_phase = phase_r;

endmodule
