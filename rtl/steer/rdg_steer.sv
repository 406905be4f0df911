// =============================================================================
// rdg_steer.sv : lane-input rotations of passes 1, 2 and 4
// =============================================================================

module rdg_steer
  import rdg_pkg::*;
  import rdg_stolt_pkg::*;
#(
    parameter  int NUM_LANES = 4,
    localparam int SAT_W     = $clog2(2 * NUM_LANES + 1)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Pass control
    input  logic                       i_start,
    input  pass_e                      i_pass,
    // The Stolt fields of the shared constants are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_const_t                 i_const,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_flush,
    output logic                       o_done,
    // Element stream in
    input  logic                       i_valid,
    output logic                       o_ready,
    input  cplx16_t    [NUM_LANES-1:0] i_data,
    input  logic       [  STRIP_W-1:0] i_strip,
    input  logic       [   LINE_W-1:0] i_line,
    input  logic       [    POS_W-1:0] i_pos,
    input  logic                       i_last,
    // Element stream out
    output logic                       o_valid,
    input  logic                       i_ready,
    output cplx16_t    [NUM_LANES-1:0] o_data,
    output logic       [  STRIP_W-1:0] o_strip,
    output logic       [   LINE_W-1:0] o_line,
    output logic       [    POS_W-1:0] o_pos,
    output logic                       o_last,
    output logic       [    SAT_W-1:0] o_sat_inc
);

  localparam int SINCOS_LAT = 7;
  localparam int TRIG_LAT = SINCOS_LAT + 1;
  localparam int SETUP_CYCLES = NCO_SETUP_CYCLES;
  localparam int ROT_LAT = 5;
  localparam int PIPE_LAT = 1 + TRIG_LAT + ROT_LAT;
  localparam int FIFO_DEPTH = 4;
  localparam int META_W = STRIP_W + LINE_W + POS_W + 1;
  localparam int ELEM_W = NUM_LANES * 2 * SAMPLE_W;
  localparam int FIFO_W = ELEM_W + META_W + SAT_W;
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int AXIAL_STRIPS = 2 * NUM_CH / LINES_IN_FLIGHT;
  localparam int LAST_SLOT_LINE = LINES_IN_FLIGHT - NUM_LANES;
  localparam trig_t UNIT_COS = trig_t'(1 << TRIG_FRAC);

  // ---------------------------------------------------------------------------
  // Pass state
  // ---------------------------------------------------------------------------
  logic                       active_r;
  logic    [SETUP_CYCLES-1:0] armed_r;
  logic                       axial_r;
  logic                       lateral_r;
  logic                       inv_lateral_r;
  logic    [     STRIP_W-1:0] strips_m1_r;
  logic    [     STRIP_W-1:0] cross_strip;
  logic                       en;
  logic                       beat;
  logic    [     COUNT_W-1:0] fifo_count;
  logic                       pop;
  logic                       pop_end;
  cplx16_t [   NUM_LANES-1:0] out_data;
  logic    [     STRIP_W-1:0] out_strip;
  logic    [      LINE_W-1:0] out_line;
  logic    [       POS_W-1:0] out_pos;
  logic                       out_last;
  logic    [       SAT_W-1:0] out_sat;
  logic                       fifo_empty;
  logic                       fifo_full;

  assign en      = (fifo_count < COUNT_W'(FIFO_DEPTH - 1));
  assign o_ready = active_r && en;
  assign beat    = i_valid && o_ready;
  assign pop     = o_valid && i_ready;
  assign pop_end = pop && out_last && (out_strip == strips_m1_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r      <= 1'b0;
      axial_r       <= 1'b0;
      lateral_r     <= 1'b0;
      inv_lateral_r <= 1'b0;
      strips_m1_r   <= '0;
    end else if (i_start) begin
      axial_r <= (i_pass == PASS_AXIAL);
      lateral_r <= (i_pass == PASS_LATERAL);
      inv_lateral_r <= (i_pass == PASS_INV_LAT);
      unique case (i_pass)
        PASS_INV_LAT: strips_m1_r <= STRIP_W'((1 << (i_const.log2_n - LOG2N_W'(4))) - 1);
        PASS_LATERAL: strips_m1_r <= STRIP_W'({i_const.p2_half_strips, 1'b0} - 1'b1);
        default:      strips_m1_r <= STRIP_W'(AXIAL_STRIPS - 1);
      endcase
    end else if (armed_r[SETUP_CYCLES-1]) begin
      active_r <= 1'b1;
    end else if (pop_end) begin
      active_r <= 1'b0;
    end
  end

  // The NCO sets up its lane bases in the cycles after the start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      armed_r <= '0;
    end else begin
      armed_r <= {armed_r[SETUP_CYCLES-2:0], i_start};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_done <= 1'b0;
    end else begin
      o_done <= pop_end;
    end
  end

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic                    in_beat_r;
  cplx16_t [NUM_LANES-1:0] in_data_r;
  logic    [  STRIP_W-1:0] in_strip_r;
  logic    [   LINE_W-1:0] in_line_r;
  logic    [    POS_W-1:0] in_pos_r;
  logic                    in_last_r;
  logic                    in_first_r;
  logic                    in_unit_r;
  logic                    cross_next;

  assign cross_strip = STRIP_W'(i_const.p2_half_strips - 1'b1);
  assign cross_next  = lateral_r && (i_strip == cross_strip) && (i_line == LINE_W'(LAST_SLOT_LINE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_beat_r <= 1'b0;
    end else if (en) begin
      in_beat_r <= beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (en) begin
      in_data_r  <= i_data;
      in_strip_r <= i_strip;
      in_line_r  <= i_line;
      in_pos_r   <= i_pos;
      in_last_r  <= i_last;
      in_first_r <= (i_pos == '0);
      in_unit_r  <= (axial_r && (i_strip < STRIP_W'(AXIAL_STRIPS / 2))) || inv_lateral_r;
    end
  end

  // ---------------------------------------------------------------------------
  // NCO
  // ---------------------------------------------------------------------------
  phase_t  [NUM_LANES-1:0] nco_phase;
  logic                    unit_r;
  cplx16_t [NUM_LANES-1:0] data_r;
  logic    [   META_W-1:0] meta_r;
  phase_t                  nco_start0;
  phase_t                  nco_start_step;
  phase_t                  nco_start_jump;
  phase_t                  nco_inc0;
  phase_t                  nco_inc_step;
  phase_t                  nco_inc_jump;

  always_comb begin
    nco_start0     = '0;
    nco_start_step = '0;
    nco_start_jump = '0;
    nco_inc0       = '0;
    nco_inc_step   = '0;
    nco_inc_jump   = '0;
    if (i_pass == PASS_LATERAL) begin
      nco_start0     = i_const.p2_start0;
      nco_start_step = i_const.p2_start_step;
      nco_start_jump = i_const.p2_start_jump;
      nco_inc0       = i_const.p2_inc0;
      nco_inc_step   = i_const.p2_inc_step;
      nco_inc_jump   = i_const.p2_inc_jump;
    end else begin
      nco_inc0 = i_const.p1_inc;
    end
  end

  rdg_nco #(
      .NUM_LANES(NUM_LANES)
  ) u_nco (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_en        (en),
      .i_start     (i_start),
      .i_start0    (nco_start0),
      .i_start_step(nco_start_step),
      .i_inc0      (nco_inc0),
      .i_inc_step  (nco_inc_step),
      .i_start_jump(nco_start_jump),
      .i_inc_jump  (nco_inc_jump),
      .i_beat      (in_beat_r),
      .i_first     (in_first_r),
      .i_cross_next(cross_next),
      .o_phase     (nco_phase)
  );

  always_ff @(posedge i_clk) begin
    if (en) begin
      data_r <= in_data_r;
      unit_r <= in_unit_r;
      meta_r <= {in_strip_r, in_line_r, in_pos_r, in_last_r};
    end
  end

  // ---------------------------------------------------------------------------
  // Sine, cosine and rotators
  // ---------------------------------------------------------------------------
  cplx16_t [NUM_LANES-1:0]      rot_in;
  cplx16_t [NUM_LANES-1:0]      rot_out;
  trig_t   [NUM_LANES-1:0]      gen_cos;
  trig_t   [NUM_LANES-1:0]      gen_sin;
  trig_t   [NUM_LANES-1:0]      lane_cos_r;
  trig_t   [NUM_LANES-1:0]      lane_sin_r;
  logic    [NUM_LANES-1:0][1:0] lane_sat;
  logic                         half;
  logic                         unit_d;

  // Pass 2 keeps its elements at full scale, passes 1 and 4 halve them
  assign half = !lateral_r;

  // Half-grid 0 of pass 1 and every line of pass 4 are rotated by exactly
  // (2^18, 0), whatever phase the NCO holds
  rdg_en_delay #(
      .WIDTH(1),
      .DEPTH(SINCOS_LAT)
  ) u_unit_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (en),
      .i_data (unit_r),
      .o_data (unit_d)
  );

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    rdg_sincos u_sincos (
        .i_clk  (i_clk),
        .i_en   (en),
        .i_phase(nco_phase[l]),
        .o_cos  (gen_cos[l]),
        .o_sin  (gen_sin[l])
    );

    // The half-grid select is registered before the rotator, because its
    // fan-out and the multipliers behind it do not fit in one cycle
    always_ff @(posedge i_clk) begin
      if (en) begin
        lane_cos_r[l] <= unit_d ? UNIT_COS : gen_cos[l];
        lane_sin_r[l] <= unit_d ? '0 : gen_sin[l];
      end
    end

    rdg_en_delay #(
        .WIDTH(2 * SAMPLE_W),
        .DEPTH(TRIG_LAT)
    ) u_data_delay (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (en),
        .i_data (data_r[l]),
        .o_data (rot_in[l])
    );

    rdg_rotator u_rotator (
        .i_clk      (i_clk),
        .i_en       (en),
        .i_data     (rot_in[l]),
        .i_cos      (lane_cos_r[l]),
        .i_sin      (lane_sin_r[l]),
        .i_half     (half),
        .o_data     (rot_out[l]),
        .o_sat_count(lane_sat[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Control delay
  // ---------------------------------------------------------------------------
  logic              valid_out;
  logic [META_W-1:0] meta_out;

  rdg_en_delay #(
      .WIDTH(1),
      .DEPTH(PIPE_LAT),
      .RESET(1'b1)
  ) u_valid_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_en   (en),
      .i_data (in_beat_r),
      .o_data (valid_out)
  );

  rdg_en_delay #(
      .WIDTH(META_W),
      .DEPTH(PIPE_LAT - 1)
  ) u_meta_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (en),
      .i_data (meta_r),
      .o_data (meta_out)
  );

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------
  logic [SAT_W-1:0] push_sat;

  always_comb begin
    push_sat = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      push_sat = push_sat + SAT_W'(lane_sat[l]);
    end
  end

  rdg_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_push (en && valid_out),
      .i_wdata({push_sat, rot_out, meta_out}),
      .o_full (fifo_full),
      .i_pop  (pop),
      .o_rdata({out_sat, out_data, out_strip, out_line, out_pos, out_last}),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  assign o_valid = !fifo_empty;
  assign o_data  = out_data;
  assign o_strip = out_strip;
  assign o_line  = out_line;
  assign o_pos   = out_pos;
  assign o_last  = out_last;

  // The count follows its beat by one cycle, so that i_ready does not reach
  // the saturation counters in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sat_inc <= '0;
    end else begin
      o_sat_inc <= pop ? out_sat : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (en && valid_out) |-> !fifo_full);

  a_beat_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat |-> active_r);

  a_pass_steered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (i_pass != PASS_STOLT));

  a_half_strips :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_start && (i_pass == PASS_LATERAL)) |-> (i_const.p2_half_strips != '0));

  a_sat_after_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_sat_inc != '0) |-> $past(pop));

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) (o_valid && !i_ready && !i_flush) |=> (o_valid && $stable(
      o_data
  ) && $stable(
      o_pos
  )));

  a_first_line_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (beat && (i_pos == '0)) |-> (i_line % LINE_W'(NUM_LANES) == '0));
`endif

endmodule
