// =============================================================================
// rdg_health_rotate.sv : CORDIC rotation of one element by a phase
// =============================================================================

module rdg_health_rotate
  import rdg_pkg::*;
  import rdg_health_pkg::*;
(
    input  logic       i_clk,
    input  cplx16_t    i_data,
    input  rep_phase_t i_phase,
    // Element and angle before the steps of the last stage, which the caller
    // takes together with the pair sum
    output rep_coord_t o_re,
    output rep_coord_t o_im,
    output rep_angle_t o_turn
);

  typedef logic signed [REP_ANGLE_W-1:0] angle_t;

  // The remaining angle shrinks with every step, so each stage keeps only the
  // bits of REP_TURN_W, packed one stage after the other
  function automatic int turn_width(input int stage);
    return REP_TURN_W[stage*REP_STEPS_PER_STAGE];
  endfunction

  function automatic int turn_offset(input int stage);
    int offset;
    offset = 0;
    for (int s = 0; s < stage; s++) begin
      offset += turn_width(s);
    end
    return offset;
  endfunction

  localparam int TURN_BITS = turn_offset(REP_STAGES);
  localparam int START_WIDTH = turn_width(0);

  rep_coord_t                   x_r          [REP_STAGES];
  rep_coord_t                   y_r          [REP_STAGES];
  // Every stage drives its own slice of the angles
  wire        [  TURN_BITS-1:0] turn;

  // ---------------------------------------------------------------------------
  // Half turn and start angle
  // ---------------------------------------------------------------------------
  // The inputs are registered first, because they come from the window
  // multiplexers and the phase subtraction behind the buffer.
  cplx16_t                      data_r;
  rep_phase_t                   phase_r;
  rep_coord_t                   re_in;
  rep_coord_t                   im_in;
  logic                         flip;
  rep_phase_t                   rest;
  logic       [START_WIDTH-1:0] start_turn_r;

  always_ff @(posedge i_clk) begin
    data_r  <= i_data;
    phase_r <= i_phase;
  end

  assign re_in = rep_coord_t'(data_r.re) <<< REP_GUARD;
  assign im_in = rep_coord_t'(data_r.im) <<< REP_GUARD;
  assign flip  = phase_r[REP_PHASE_W-1] ^ phase_r[REP_PHASE_W-2];
  assign rest  = {phase_r[REP_PHASE_W-1] ^ flip, phase_r[REP_PHASE_W-2:0]};

  always_ff @(posedge i_clk) begin
    x_r[0] <= flip ? -re_in : re_in;
    y_r[0] <= flip ? -im_in : im_in;
    start_turn_r <= START_WIDTH'({rest, (REP_ANGLE_W - REP_PHASE_W)'(0)});
  end

  assign turn[0+:START_WIDTH] = start_turn_r;

  // ---------------------------------------------------------------------------
  // Rotation steps
  // ---------------------------------------------------------------------------
  for (genvar stage = 0; stage < REP_STAGES - 1; stage++) begin : g_stage
    localparam int WIDTH = turn_width(stage);
    localparam int NEXT_WIDTH = turn_width(stage + 1);

    rep_coord_t x[REP_STEPS_PER_STAGE+1];
    rep_coord_t y[REP_STEPS_PER_STAGE+1];
    angle_t z[REP_STEPS_PER_STAGE+1];
    logic [NEXT_WIDTH-1:0] turn_r;

    always_comb begin
      x[0] = x_r[stage];
      y[0] = y_r[stage];
      z[0] = angle_t'($signed(turn[turn_offset(stage)+:WIDTH]));
      for (int k = 0; k < REP_STEPS_PER_STAGE; k++) begin
        int i;
        i = stage * REP_STEPS_PER_STAGE + k;
        rep_cordic_step(x[k], y[k], z[k], i, !z[k][REP_ANGLE_W-1], x[k+1], y[k+1], z[k+1]);
      end
    end

    always_ff @(posedge i_clk) begin
      x_r[stage+1] <= x[REP_STEPS_PER_STAGE];
      y_r[stage+1] <= y[REP_STEPS_PER_STAGE];
      turn_r       <= z[REP_STEPS_PER_STAGE][NEXT_WIDTH-1:0];
    end

    assign turn[turn_offset(stage+1)+:NEXT_WIDTH] = turn_r;

    a_turn_width :
    assert property (@(posedge i_clk) !$isunknown(
        z[REP_STEPS_PER_STAGE]
    ) |-> (z[REP_STEPS_PER_STAGE] == angle_t'($signed(
        z[REP_STEPS_PER_STAGE][NEXT_WIDTH-1:0]
    ))))
    else $error("%m: rotation angle wider than its stage");
  end

  assign o_re   = x_r[REP_STAGES-1];
  assign o_im   = y_r[REP_STAGES-1];
  assign o_turn = rep_angle_t'($signed(turn[turn_offset(REP_STAGES-1)+:turn_width(REP_STAGES-1)]));

endmodule
