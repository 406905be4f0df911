// =============================================================================
// rdg_health_vector.sv : CORDIC phase of one element
// =============================================================================

module rdg_health_vector
  import rdg_pkg::*;
  import rdg_health_pkg::*;
(
    input  logic       i_clk,
    // Used by the assertions only
    input  logic       i_rst_n,
    input  cplx16_t    i_data,
    output rep_phase_t o_phase
);


  // y shrinks with every step, so each stage keeps only the bits of
  // REP_SLOPE_W, packed one stage after the other. Only the angle of the last
  // stage is read.
  function automatic int slope_width(input int stage);
    return REP_SLOPE_W[stage*REP_STEPS_PER_STAGE];
  endfunction

  function automatic int slope_offset(input int stage);
    int offset;
    offset = 0;
    for (int s = 0; s < stage; s++) begin
      offset += slope_width(s);
    end
    return offset;
  endfunction

  localparam int SLOPE_BITS = slope_offset(REP_STAGES);
  localparam int START_WIDTH = slope_width(0);

  // x after the last stage feeds only the half-plane assertion, because the
  // phase is read from the angle, so synthesis drops that stage
  /* verilator lint_off UNUSEDSIGNAL */
  rep_coord_t x_r   [REP_STAGES+1];
  /* verilator lint_on UNUSEDSIGNAL */
  rep_angle_t z_r   [REP_STAGES+1];
  logic   zero_r[REP_STAGES+1];
  // Every stage drives its own slice of y
  wire [SLOPE_BITS-1:0] slope;

  // ---------------------------------------------------------------------------
  // Right half-plane
  // ---------------------------------------------------------------------------
  rep_coord_t re_in;
  rep_coord_t im_in;
  rep_coord_t y_start;
  logic [START_WIDTH-1:0] start_slope_r;

  assign re_in = rep_coord_t'(i_data.re) <<< REP_GUARD;
  assign im_in = rep_coord_t'(i_data.im) <<< REP_GUARD;

  always_ff @(posedge i_clk) begin
    zero_r[0] <= (i_data.re == '0) && (i_data.im == '0);
    if (i_data.re < 0) begin
      x_r[0] <= -re_in;
      z_r[0] <= rep_angle_t'(1 << (REP_ANGLE_W - 1));
    end else begin
      x_r[0] <= re_in;
      z_r[0] <= '0;
    end
    start_slope_r <= y_start[START_WIDTH-1:0];
  end

  assign y_start = (i_data.re < 0) ? -im_in : im_in;
  assign slope[0+:START_WIDTH] = start_slope_r;

  // ---------------------------------------------------------------------------
  // Vectoring steps
  // ---------------------------------------------------------------------------
  for (genvar stage = 0; stage < REP_STAGES; stage++) begin : g_stage
    localparam int WIDTH = slope_width(stage);

    rep_coord_t x[REP_STEPS_PER_STAGE+1];
    rep_coord_t y[REP_STEPS_PER_STAGE+1];
    rep_angle_t z[REP_STEPS_PER_STAGE+1];

    always_comb begin
      x[0] = x_r[stage];
      y[0] = rep_coord_t'($signed(slope[slope_offset(stage)+:WIDTH]));
      z[0] = z_r[stage];
      for (int k = 0; k < REP_STEPS_PER_STAGE; k++) begin
        int i;
        i = stage * REP_STEPS_PER_STAGE + k;
        rep_cordic_step(x[k], y[k], z[k], i, y[k][REP_COORD_W-1], x[k+1], y[k+1], z[k+1]);
      end
    end

    always_ff @(posedge i_clk) begin
      x_r[stage+1]    <= x[REP_STEPS_PER_STAGE];
      z_r[stage+1]    <= z[REP_STEPS_PER_STAGE];
      zero_r[stage+1] <= zero_r[stage];
    end

    // y after the last stage is not read
    if (stage < REP_STAGES - 1) begin : g_slope
      localparam int NEXT_WIDTH = slope_width(stage + 1);

      logic [NEXT_WIDTH-1:0] slope_r;

      always_ff @(posedge i_clk) begin
        slope_r <= y[REP_STEPS_PER_STAGE][NEXT_WIDTH-1:0];
      end

      assign slope[slope_offset(stage+1)+:NEXT_WIDTH] = slope_r;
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
`ifndef SYNTHESIS
  // The stages hold no reset and no valid, but every input value is a legal
  // vector. Stage s therefore holds a real vector once s cycles have passed
  // since reset, which the fill count tracks. Unknown inputs, which only
  // four-state runs see, are skipped.
  localparam int FILL_W = $clog2(REP_STAGES + 1);

  logic [FILL_W-1:0] fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else if (fill_r != FILL_W'(REP_STAGES)) begin
      fill_r <= fill_r + 1'b1;
    end
  end

  a_start_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown(y_start) |-> (y_start == rep_coord_t'($signed(y_start[START_WIDTH-1:0]))))
  else $error("%m: y wider than its first stage");

  for (genvar stage = 0; stage < REP_STAGES - 1; stage++) begin : g_check_slope
    localparam int NEXT_WIDTH = slope_width(stage + 1);

    a_slope_width :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (int'(fill_r) >= stage) && !$isunknown(g_stage[stage].y[REP_STEPS_PER_STAGE]) |->
        (g_stage[stage].y[REP_STEPS_PER_STAGE] == rep_coord_t'($signed(
        g_stage[stage].y[REP_STEPS_PER_STAGE][NEXT_WIDTH-1:0]
    ))))
    else $error("%m: y wider than its stage");
  end

  for (genvar stage = 1; stage <= REP_STAGES; stage++) begin : g_check
    a_right_half_plane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (int'(fill_r) >= stage) && !$isunknown(x_r[stage]) |-> !x_r[stage][REP_COORD_W-1])
    else $error("%m: vector left the right half-plane");
  end
`endif

endmodule
