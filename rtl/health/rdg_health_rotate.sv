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
    // Partial products of the gain correction, P = sum of part k << 4 k
    output rep_part_t  o_re   [REP_GAIN_PARTS],
    output rep_part_t  o_im   [REP_GAIN_PARTS]
);

  typedef logic signed [REP_ANGLE_W-1:0] angle_t;

  rep_coord_t x_r     [REP_STAGES+1];
  rep_coord_t y_r     [REP_STAGES+1];
  angle_t     z_r     [REP_STAGES+1];

  // ---------------------------------------------------------------------------
  // Half turn and start angle
  // ---------------------------------------------------------------------------
  // The inputs are registered first, because they come from the window
  // multiplexers and the phase subtraction behind the buffer.
  cplx16_t    data_r;
  rep_phase_t phase_r;
  rep_coord_t re_in;
  rep_coord_t im_in;
  logic       flip;
  rep_phase_t rest;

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
    z_r[0] <= {rest, (REP_ANGLE_W - REP_PHASE_W)'(0)};
  end

  // ---------------------------------------------------------------------------
  // Rotation steps
  // ---------------------------------------------------------------------------
  for (genvar stage = 0; stage < REP_STAGES; stage++) begin : g_stage
    rep_coord_t x[REP_STEPS_PER_STAGE+1];
    rep_coord_t y[REP_STEPS_PER_STAGE+1];
    angle_t z[REP_STEPS_PER_STAGE+1];

    always_comb begin
      x[0] = x_r[stage];
      y[0] = y_r[stage];
      z[0] = z_r[stage];
      for (int k = 0; k < REP_STEPS_PER_STAGE; k++) begin
        int i;
        i = stage * REP_STEPS_PER_STAGE + k;
        rep_cordic_step(x[k], y[k], z[k], i, !z[k][REP_ANGLE_W-1], x[k+1], y[k+1], z[k+1]);
      end
    end

    always_ff @(posedge i_clk) begin
      x_r[stage+1] <= x[REP_STEPS_PER_STAGE];
      y_r[stage+1] <= y[REP_STEPS_PER_STAGE];
      z_r[stage+1] <= z[REP_STEPS_PER_STAGE];
    end
  end

  // ---------------------------------------------------------------------------
  // Gain correction
  // ---------------------------------------------------------------------------
  // The constant is split into nibbles, one partial product each. The
  // partial products are added in the next stage together with those of the
  // other estimate.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < REP_GAIN_PARTS; k++) begin
      o_re[k] <= rep_part_t'(x_r[REP_STAGES]) *
                 rep_part_t'({1'b0, REP_GAIN_INV[k*REP_GAIN_SPLIT+:REP_GAIN_SPLIT]});
      o_im[k] <= rep_part_t'(y_r[REP_STAGES]) *
                 rep_part_t'({1'b0, REP_GAIN_INV[k*REP_GAIN_SPLIT+:REP_GAIN_SPLIT]});
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Every 12-bit phase is turned to within one unit of the angle
  a_angle_converged :
  assert property (@(posedge i_clk) !$isunknown(
      z_r[REP_STAGES]
  ) |-> (z_r[REP_STAGES] <= angle_t'(1)) && (z_r[REP_STAGES] >= -angle_t'(1)))
  else $error("%m: rotation angle not used up");

endmodule
