// =============================================================================
// rdg_health_vector.sv : CORDIC phase of one element
// =============================================================================

module rdg_health_vector
  import rdg_pkg::*;
  import rdg_health_pkg::*;
(
    input  logic       i_clk,
    input  cplx16_t    i_data,
    output rep_phase_t o_phase
);


  // Only the angle of the last stage is read
  /* verilator lint_off UNUSEDSIGNAL */
  rep_coord_t x_r   [REP_STAGES+1];
  rep_coord_t y_r   [REP_STAGES+1];
  /* verilator lint_on UNUSEDSIGNAL */
  rep_angle_t z_r   [REP_STAGES+1];
  logic   zero_r[REP_STAGES+1];

  // ---------------------------------------------------------------------------
  // Right half-plane
  // ---------------------------------------------------------------------------
  rep_coord_t re_in;
  rep_coord_t im_in;

  assign re_in = rep_coord_t'(i_data.re) <<< REP_GUARD;
  assign im_in = rep_coord_t'(i_data.im) <<< REP_GUARD;

  always_ff @(posedge i_clk) begin
    zero_r[0] <= (i_data.re == '0) && (i_data.im == '0);
    if (i_data.re < 0) begin
      x_r[0] <= -re_in;
      y_r[0] <= -im_in;
      z_r[0] <= rep_angle_t'(1 << (REP_ANGLE_W - 1));
    end else begin
      x_r[0] <= re_in;
      y_r[0] <= im_in;
      z_r[0] <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Vectoring steps
  // ---------------------------------------------------------------------------
  for (genvar stage = 0; stage < REP_STAGES; stage++) begin : g_stage
    rep_coord_t x[REP_STEPS_PER_STAGE+1];
    rep_coord_t y[REP_STEPS_PER_STAGE+1];
    rep_angle_t z[REP_STEPS_PER_STAGE+1];

    always_comb begin
      x[0] = x_r[stage];
      y[0] = y_r[stage];
      z[0] = z_r[stage];
      for (int k = 0; k < REP_STEPS_PER_STAGE; k++) begin
        int i;
        i = stage * REP_STEPS_PER_STAGE + k;
        rep_cordic_step(x[k], y[k], z[k], i, y[k][REP_COORD_W-1], x[k+1], y[k+1], z[k+1]);
      end
    end

    always_ff @(posedge i_clk) begin
      x_r[stage+1]    <= x[REP_STEPS_PER_STAGE];
      y_r[stage+1]    <= y[REP_STEPS_PER_STAGE];
      z_r[stage+1]    <= z[REP_STEPS_PER_STAGE];
      zero_r[stage+1] <= zero_r[stage];
    end
  end

  // ---------------------------------------------------------------------------
  // Phase
  // ---------------------------------------------------------------------------
  // Adding half a phase unit and dropping the four guard bits is the same as
  // adding the top guard bit to the phase bits
  localparam int DROP = REP_ANGLE_W - REP_PHASE_W;

  rep_angle_t last;

  assign last    = z_r[REP_STAGES];
  assign o_phase = zero_r[REP_STAGES] ? '0 :
                   last[REP_ANGLE_W-1:DROP] + rep_phase_t'(last[DROP-1]);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  for (genvar stage = 1; stage <= REP_STAGES; stage++) begin : g_check
    a_right_half_plane :
    assert property (@(posedge i_clk) !$isunknown(x_r[stage]) |-> !x_r[stage][REP_COORD_W-1])
    else $error("%m: vector left the right half-plane");
  end

endmodule
