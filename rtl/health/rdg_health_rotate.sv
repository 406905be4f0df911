// =============================================================================
// rdg_health_rotate.sv : CORDIC rotation of one element by a phase
// =============================================================================

module rdg_health_rotate
  import rdg_pkg::*;
  import rdg_health_pkg::*;
(
    input  logic       i_clk,
    // Used by the assertions only
    input  logic       i_rst_n,
    input  cplx16_t    i_data,
    // The rotation is by the phase step i_near_phase - i_far_phase
    input  rep_phase_t i_near_phase,
    input  rep_phase_t i_far_phase,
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

  // Stage 0 is taken from the inputs, so its registers are left out
  rep_coord_t                 x_r          [1:REP_STAGES-1];
  rep_coord_t                 y_r          [1:REP_STAGES-1];
  // Every stage drives its own slice of the angles
  wire        [TURN_BITS-1:0] turn;

  // ---------------------------------------------------------------------------
  // Half turn and first step
  // ---------------------------------------------------------------------------
  // The inputs are registered first, because they come from the window
  // multiplexers and the phase buffer, whose read takes half the clock. The
  // phase step, the half turn and the first step are then taken together.
  // The four signed sums of the two coordinates do not wait for the phase
  // step, which only picks one of them for each output.
  cplx16_t                    data_r;
  rep_phase_t                 near_phase_r;
  rep_phase_t                 far_phase_r;
  rep_phase_t                 phase;
  rep_coord_t                 re_in;
  rep_coord_t                 im_in;
  logic                       flip;
  logic                       clockwise;
  rep_phase_t                 rest;
  rep_coord_t                 x_first;
  rep_coord_t                 y_first;
  rep_coord_t                 sum_pp;
  rep_coord_t                 sum_pn;
  rep_coord_t                 sum_np;
  rep_coord_t                 sum_nn;
  angle_t                     z_start;

  always_ff @(posedge i_clk) begin
    data_r       <= i_data;
    near_phase_r <= i_near_phase;
    far_phase_r  <= i_far_phase;
  end

  assign phase     = near_phase_r - far_phase_r;
  assign re_in     = rep_coord_t'(data_r.re) <<< REP_GUARD;
  assign im_in     = rep_coord_t'(data_r.im) <<< REP_GUARD;
  assign flip      = phase[REP_PHASE_W-1] ^ phase[REP_PHASE_W-2];
  assign rest      = {phase[REP_PHASE_W-1] ^ flip, phase[REP_PHASE_W-2:0]};
  assign z_start   = {rest, (REP_ANGLE_W - REP_PHASE_W)'(0)};
  assign clockwise = z_start[REP_ANGLE_W-1];

  // The sum of a and b, each negated when its flag is set
  function automatic rep_coord_t signed_sum(input rep_coord_t a, input logic negate_a,
                                            input rep_coord_t b, input logic negate_b);
    return (a ^ {REP_COORD_W{negate_a}}) + (b ^ {REP_COORD_W{negate_b}}) +
        rep_coord_t'(negate_a) + rep_coord_t'(negate_b);
  endfunction

  assign sum_pp = signed_sum(re_in, 1'b0, im_in, 1'b0);
  assign sum_pn = signed_sum(re_in, 1'b0, im_in, 1'b1);
  assign sum_np = signed_sum(re_in, 1'b1, im_in, 1'b0);
  assign sum_nn = signed_sum(re_in, 1'b1, im_in, 1'b1);

  // For the flip f and the direction c of the first step:
  // x' = (-1)^f re + (-1)^(c == f) im and y' = (-1)^(c != f) re + (-1)^f im
  always_comb begin
    unique case ({
      flip, clockwise
    })
      2'b00: begin
        x_first = sum_pn;
        y_first = sum_pp;
      end
      2'b01: begin
        x_first = sum_pp;
        y_first = sum_np;
      end
      2'b10: begin
        x_first = sum_np;
        y_first = sum_nn;
      end
      default: begin
        x_first = sum_nn;
        y_first = sum_pn;
      end
    endcase
  end

  assign turn[0+:START_WIDTH] = START_WIDTH'(z_start);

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

    if (stage == 0) begin : g_first
      // The first step keeps only its angle from the shared step
      /* verilator lint_off UNUSEDSIGNAL */
      rep_coord_t x_unused;
      rep_coord_t y_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      always_comb begin
        x[0] = '0;
        y[0] = '0;
        z[0] = z_start;
        rep_cordic_step(flip ? -re_in : re_in, flip ? -im_in : im_in, z[0], 0, !clockwise, x_unused,
                        y_unused, z[1]);
        x[1] = x_first;
        y[1] = y_first;
        for (int k = 1; k < REP_STEPS_PER_STAGE; k++) begin
          rep_cordic_step(x[k], y[k], z[k], k, !z[k][REP_ANGLE_W-1], x[k+1], y[k+1], z[k+1]);
        end
      end
    end else begin : g_next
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
    end

    always_ff @(posedge i_clk) begin
      x_r[stage+1] <= x[REP_STEPS_PER_STAGE];
      y_r[stage+1] <= y[REP_STEPS_PER_STAGE];
      turn_r       <= z[REP_STEPS_PER_STAGE][NEXT_WIDTH-1:0];
    end

    assign turn[turn_offset(stage+1)+:NEXT_WIDTH] = turn_r;
  end

  assign o_re   = x_r[REP_STAGES-1];
  assign o_im   = y_r[REP_STAGES-1];
  assign o_turn = rep_angle_t'($signed(turn[turn_offset(REP_STAGES-1)+:turn_width(REP_STAGES-1)]));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The stages hold no reset and no valid, but every input value is a legal
  // element and phase. Stage s therefore works on a real rotation once s
  // cycles have passed since reset, which the fill count tracks. Unknown
  // inputs, which only four-state runs see, are skipped.
  localparam int FILL_W = $clog2(REP_STAGES);

  logic [FILL_W-1:0] fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else if (fill_r != FILL_W'(REP_STAGES - 1)) begin
      fill_r <= fill_r + 1'b1;
    end
  end

  a_first_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown({data_r, near_phase_r, far_phase_r}) |->
      (g_stage[0].g_first.x_unused == x_first) && (g_stage[0].g_first.y_unused == y_first))
  else $error("%m: first step differs from the shared step");

  for (genvar stage = 0; stage < REP_STAGES - 1; stage++) begin : g_check
    localparam int NEXT_WIDTH = turn_width(stage + 1);

    a_turn_width :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (int'(fill_r) >= stage) && !$isunknown(g_stage[stage].z[REP_STEPS_PER_STAGE]) |->
        (g_stage[stage].z[REP_STEPS_PER_STAGE] == angle_t'($signed(
        g_stage[stage].z[REP_STEPS_PER_STAGE][NEXT_WIDTH-1:0]
    ))))
    else $error("%m: rotation angle wider than its stage");
  end
`endif

endmodule
