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
    input  phase_t                 i_start_jump,
    input  phase_t                 i_inc_jump,
    input  logic                   i_beat,
    input  logic                   i_first,
    input  logic                   i_cross_next,
    output phase_t [NUM_LANES-1:0] o_phase
);

  localparam int LANE_W = $clog2(NUM_LANES);
  localparam int SLOTS = LINES_IN_FLIGHT / NUM_LANES;
  localparam int HALF = PHASE_W / 2;

  // ---------------------------------------------------------------------------
  // Lane bases, set up over the cycles after the pass start
  // ---------------------------------------------------------------------------
  // Each set-up sum is split into two 16-bit halves in successive free-running
  // registers. The operands are static once captured, so the halves agree by
  // the time the lane bases load them.

  typedef struct packed {
    logic [HALF:0]   low;
    logic [HALF-1:0] high;
  } split_t;

  phase_t                        start0_r;
  phase_t                        inc0_r;
  phase_t                        start_unit_r;
  phase_t                        inc_unit_r;
  split_t                        start_ofs_r   [NUM_LANES];
  split_t                        inc_ofs_r     [NUM_LANES];
  split_t                        start_sum_r   [NUM_LANES];
  split_t                        inc_sum_r     [NUM_LANES];
  split_t                        first_sum_r   [NUM_LANES];
  split_t                        first_step_r;
  phase_t                        start_jump_r;
  phase_t                        inc_jump_r;
  split_t                        jump_both_r;
  split_t                        start_cross_r;
  split_t                        inc_cross_r;
  split_t                        first_cross_r;
  phase_t                        start_add_r;
  phase_t                        inc_add_r;
  phase_t                        first_add_r;
  phase_t                        start_step_r;
  phase_t                        inc_step_r;
  split_t                        lane_start_r  [NUM_LANES];
  split_t                        lane_inc_r    [NUM_LANES];
  split_t                        lane_first_r  [NUM_LANES];
  logic   [NCO_SETUP_CYCLES-1:0] setup_r;
  logic                          step;

  assign step = i_en && i_beat;

  function automatic split_t split_add(input phase_t a, input phase_t b, input logic carry);
    split_t result;
    result.low  = {1'b0, a[HALF-1:0]} + {1'b0, b[HALF-1:0]};
    result.high = a[PHASE_W-1:HALF] + b[PHASE_W-1:HALF] + HALF'(carry);
    return result;
  endfunction

  function automatic phase_t joined(input split_t value);
    return {value.high, value.low[HALF-1:0]};
  endfunction

  // A lane base steps as two halves, and the carry of the low half joins the
  // high half at the next step or when the base is read
  function automatic split_t split_step(input split_t base, input phase_t add);
    split_t result;
    result.low  = {1'b0, base.low[HALF-1:0]} + {1'b0, add[HALF-1:0]};
    result.high = base.high + add[PHASE_W-1:HALF] + HALF'(base.low[HALF]);
    return result;
  endfunction

  function automatic phase_t settled(input split_t value);
    return {value.high + HALF'(value.low[HALF]), value.low[HALF-1:0]};
  endfunction

  function automatic split_t unsplit(input phase_t value);
    return '{low: {1'b0, value[HALF-1:0]}, high: value[PHASE_W-1:HALF]};
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r <= '0;
    end else begin
      setup_r <= {setup_r[NCO_SETUP_CYCLES-2:0], i_start};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      start0_r     <= i_start0;
      inc0_r       <= i_inc0;
      start_unit_r <= i_start_step;
      inc_unit_r   <= i_inc_step;
      start_jump_r <= i_start_jump;
      inc_jump_r   <= i_inc_jump;
    end
  end

  phase_t start_add[NUM_LANES];
  phase_t inc_add  [NUM_LANES];

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      start_add[l] = '0;
      inc_add[l]   = '0;
      if (l == 1) begin
        start_add[l] = start_unit_r;
        inc_add[l]   = inc_unit_r;
      end else if (l > 1) begin
        start_add[l] = joined(start_ofs_r[l]);
        inc_add[l]   = joined(inc_ofs_r[l]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    start_step_r <= start_unit_r << LANE_W;
    inc_step_r <= inc_unit_r << LANE_W;
    first_step_r <= split_add(start_step_r, inc_step_r, first_step_r.low[HALF]);
    jump_both_r <= split_add(start_jump_r, inc_jump_r, jump_both_r.low[HALF]);
    start_cross_r <= split_add(start_step_r, start_jump_r, start_cross_r.low[HALF]);
    inc_cross_r <= split_add(inc_step_r, inc_jump_r, inc_cross_r.low[HALF]);
    first_cross_r <= split_add(joined(first_step_r), joined(jump_both_r), first_cross_r.low[HALF]);
    for (int l = 0; l < NUM_LANES; l++) begin
      start_ofs_r[l] <= split_add(
          start_unit_r << 1, (l % 2 == 1) ? start_unit_r : '0, start_ofs_r[l].low[HALF]
      );
      inc_ofs_r[l] <= split_add(
          inc_unit_r << 1, (l % 2 == 1) ? inc_unit_r : '0, inc_ofs_r[l].low[HALF]
      );
      start_sum_r[l] <= split_add(start0_r, start_add[l], start_sum_r[l].low[HALF]);
      inc_sum_r[l] <= split_add(inc0_r, inc_add[l], inc_sum_r[l].low[HALF]);
      first_sum_r[l] <= split_add(
          joined(start_sum_r[l]), joined(inc_sum_r[l]), first_sum_r[l].low[HALF]
      );
    end
  end

  // The step of the lane bases is chosen as the beat enters the input
  // register, so the adders of the lane bases see a register. The beat that
  // crosses into the second half-grid adds the jumps as well.
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      start_add_r <= i_cross_next ? joined(start_cross_r) : start_step_r;
      inc_add_r   <= i_cross_next ? joined(inc_cross_r) : inc_step_r;
      first_add_r <= i_cross_next ? joined(first_cross_r) : joined(first_step_r);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (setup_r[NCO_SETUP_CYCLES-1]) begin
        lane_start_r[l] <= unsplit(joined(start_sum_r[l]));
        lane_inc_r[l]   <= unsplit(joined(inc_sum_r[l]));
        lane_first_r[l] <= unsplit(joined(first_sum_r[l]));
      end else if (step && i_first) begin
        lane_start_r[l] <= split_step(lane_start_r[l], start_add_r);
        lane_inc_r[l]   <= split_step(lane_inc_r[l], inc_add_r);
        lane_first_r[l] <= split_step(lane_first_r[l], first_add_r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  // Each lane keeps its lines in a queue that turns by one slot per beat, so
  // the head always holds the line of the current beat. An entry is used again
  // only after SLOTS beats, so its sum is split over the tail and the next
  // place.
  phase_t                 acc_r   [NUM_LANES] [SLOTS-1];
  phase_t                 inc_r   [NUM_LANES] [  SLOTS];
  split_t                 tail_r  [NUM_LANES];
  phase_t [NUM_LANES-1:0] phase_r;

  always_ff @(posedge i_clk) begin
    if (step) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int s = 0; s < SLOTS - 2; s++) begin
          acc_r[l][s] <= acc_r[l][s+1];
        end
        for (int s = 0; s < SLOTS - 1; s++) begin
          inc_r[l][s] <= inc_r[l][s+1];
        end
        acc_r[l][SLOTS-2] <= {tail_r[l].high + HALF'(tail_r[l].low[HALF]), tail_r[l].low[HALF-1:0]};

        if (i_first) begin
          tail_r[l]         <= lane_first_r[l];
          inc_r[l][SLOTS-1] <= settled(lane_inc_r[l]);
        end else begin
          tail_r[l]         <= split_add(acc_r[l][0], inc_r[l][0], 1'b0);
          inc_r[l][SLOTS-1] <= inc_r[l][0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        phase_r[l] <= i_first ? settled(lane_start_r[l]) : acc_r[l][0];
      end
    end
  end

  assign o_phase = phase_r;

endmodule
