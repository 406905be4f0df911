// =============================================================================
// rdg_ddc.sv : fs/4 mixer and decimate-by-4 FIR for 16 lanes
// =============================================================================

module rdg_ddc
  import rdg_pkg::*;
  import rdg_afe_pkg::*;
  import rdg_ddc_pkg::*;
#(
    parameter int HISTORY_TAP = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Slot stream from ingest
    input logic                                  i_slot_valid,
    input logic       [  PHASE_W-1:0]            i_slot_phase,
    input logic       [   STEP_W-1:0]            i_slot_step,
    input logic       [  GROUP_W-1:0]            i_slot_group,
    input logic       [AFE_LANES-1:0][ADC_W-1:0] i_slot_data,
    input logic       [AFE_LANES-1:0]            i_slot_ovr,
    input logic                                  i_acq_first,
    input logic       [    LEN_W-1:0]            i_acq_len,
    input logic                                  i_acq_last,
    input logic                                  i_acq_abort,
    input acq_flags_t                            i_acq_flags,

    // Shadowed coefficients, tap k in element k
    input logic [FIR_TAPS-1:0][COEF_W-1:0] i_fir_coef,

    // Record stream to the acquisition writer
    output logic                       o_acq_start,
    output logic       [    LEN_W-1:0] o_acq_len,
    output logic                       o_smp_valid,
    output logic       [  PHASE_W-1:0] o_smp_phase,
    output logic       [    LEN_W-1:0] o_smp_index,
    output cplx16_t    [AFE_LANES-1:0] o_smp_data,
    output logic                       o_acq_end,
    output logic                       o_acq_abort,
    output acq_flags_t                 o_acq_flags,
    output logic                       o_acq_active,

    // Counter pulses
    output logic [      AFE_LANES-1:0] o_ovr_lanes,
    output logic [        PHASE_W-1:0] o_ovr_phase,
    output logic [      AFE_LANES-1:0] o_ddc_sat_lanes,
    output logic [        PHASE_W-1:0] o_ddc_sat_phase,
    output logic [DDC_SAT_COUNT_W-1:0] o_ddc_sat_count,

    // Input sample of HISTORY_TAP + 2 cycles ago, for the impulse detector
    output logic [AFE_LANES-1:0][ADC_W-1:0] o_history
);

  // ---------------------------------------------------------------------------
  // Side band
  // ---------------------------------------------------------------------------
  // Stage k holds the slot that entered k cycles earlier. Samples leave the
  // lanes at stage 7.
  localparam int SIDE_STAGES = 7;
  localparam int STAGE_SIGN = 3;
  localparam int STAGE_ACC = 5;
  localparam int STAGE_ROUND = 6;
  localparam int STAGE_OUT = 7;

  side_t side_in;
  side_t side_r  [1:SIDE_STAGES];

  assign side_in = slot_side(
      i_slot_valid,
      i_slot_phase,
      i_slot_step,
      i_slot_group,
      i_slot_ovr,
      i_acq_first,
      i_acq_len,
      i_acq_last,
      i_acq_abort,
      i_acq_flags
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 1; k <= SIDE_STAGES; k++) begin
        side_r[k] <= '0;
      end
    end else begin
      side_r[1] <= side_in;
      for (int k = 2; k <= SIDE_STAGES; k++) begin
        side_r[k] <= side_r[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Branch coefficients and tap enables
  // ---------------------------------------------------------------------------
  // Tap i of step s is h[4 i + 3 - s], and it is used only once the channel
  // has a sample 4 i inputs back, so before that its coefficient is zero. The
  // Booth digits and the inversion carries of the digit sums are formed once
  // here for all lanes, so that no enable gates the taps of every lane.
  booth_coef_t  [BRANCH_TAPS-1:0] coef_nxt;
  booth_coef_t  [BRANCH_TAPS-1:0] coef_r;
  digit_carry_t                   carry_nxt;
  digit_carry_t                   carry_r;

  always_comb begin
    for (int i = 0; i < BRANCH_TAPS; i++) begin
      coef_nxt[i] = (int'(i_slot_group) >= i) ?
          booth_recode(i_fir_coef[DECIM*i+DECIM-1-int'(i_slot_step)]) : '0;
    end
    for (int h = 0; h < 2; h++) begin
      for (int d = 0; d < DIGITS; d++) begin
        carry_nxt[h][d] = '0;
        for (int i = h * HALF_TAPS; i < (h + 1) * HALF_TAPS; i++) begin
          carry_nxt[h][d] += CARRY_W'(coef_nxt[i][BOOTH_PER_DIGIT*d].neg)
              + (CARRY_W'(coef_nxt[i][BOOTH_PER_DIGIT*d+1].neg) << 2);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    coef_r  <= coef_nxt;
    carry_r <= carry_nxt;
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic [AFE_LANES-1:0] sat_re;
  logic [AFE_LANES-1:0] sat_im;
  logic                 out_en;

  assign out_en = side_r[STAGE_ROUND].valid && (side_r[STAGE_ROUND].step == STEP_ADD_IM);

  for (genvar lane = 0; lane < AFE_LANES; lane++) begin : g_lane
    rdg_ddc_lane #(
        .HISTORY_TAP(HISTORY_TAP)
    ) u_lane (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_sample  (i_slot_data[lane]),
        .i_coef    (coef_r),
        .i_carry   (carry_r),
        .i_acc_step(side_r[STAGE_SIGN].step),
        .i_out_en  (out_en),
        .o_data    (o_smp_data[lane]),
        .o_sat_re  (sat_re[lane]),
        .o_sat_im  (sat_im[lane]),
        .o_history (o_history[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Record events
  // ---------------------------------------------------------------------------
  // The start leads the first slot by one cycle and the end trails the last
  // beat by one, so no two events of consecutive records share a cycle
  logic                   start_r;
  logic       [LEN_W-1:0] len_r;
  logic                   end_r;
  logic                   abort_r;
  acq_flags_t             flags_r;
  logic                   active_r;
  logic                   active_nxt;

  assign active_nxt = start_r || (active_r && !end_r && !abort_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r  <= 1'b0;
      len_r    <= '0;
      end_r    <= 1'b0;
      abort_r  <= 1'b0;
      flags_r  <= '0;
      active_r <= 1'b0;
    end else begin
      start_r <= side_r[STAGE_ACC].first;
      len_r <= side_r[STAGE_ACC].first ? side_r[STAGE_ACC].len : len_r;
      end_r <= side_r[STAGE_OUT].last;
      abort_r <= side_r[STAGE_ROUND].aborted;
      flags_r  <= side_r[STAGE_OUT].last ? side_r[STAGE_OUT].flags :
                  side_r[STAGE_ROUND].aborted ? side_r[STAGE_ROUND].flags : '0;
      active_r <= active_nxt;
    end
  end

  assign o_acq_start  = start_r;
  assign o_acq_len    = len_r;
  assign o_acq_end    = end_r;
  assign o_acq_abort  = abort_r;
  assign o_acq_flags  = flags_r;
  assign o_acq_active = active_r;

  // ---------------------------------------------------------------------------
  // Sample beats and counter pulses
  // ---------------------------------------------------------------------------
  logic [      AFE_LANES-1:0] ddc_sat_r;
  logic [        PHASE_W-1:0] ddc_sat_phase_r;
  logic [DDC_SAT_COUNT_W-1:0] ddc_sat_count_r;
  logic [DDC_SAT_COUNT_W-1:0] ddc_sat_count;

  assign o_smp_valid = side_r[STAGE_OUT].valid && (side_r[STAGE_OUT].step == STEP_ADD_IM);
  assign o_smp_phase = side_r[STAGE_OUT].phase;
  assign o_smp_index = LEN_W'(side_r[STAGE_OUT].group);
  assign o_ovr_lanes = side_r[STAGE_OUT].ovr;
  assign o_ovr_phase = side_r[STAGE_OUT].phase;

  always_comb begin
    ddc_sat_count = '0;
    for (int lane = 0; lane < AFE_LANES; lane++) begin
      ddc_sat_count += DDC_SAT_COUNT_W'(sat_re[lane]) + DDC_SAT_COUNT_W'(sat_im[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ddc_sat_r       <= '0;
      ddc_sat_phase_r <= '0;
      ddc_sat_count_r <= '0;
    end else begin
      ddc_sat_r       <= o_smp_valid ? (sat_re | sat_im) : '0;
      ddc_sat_phase_r <= side_r[STAGE_OUT].phase;
      ddc_sat_count_r <= o_smp_valid ? ddc_sat_count : '0;
    end
  end

  assign o_ddc_sat_lanes = ddc_sat_r;
  assign o_ddc_sat_phase = ddc_sat_phase_r;
  assign o_ddc_sat_count = ddc_sat_count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acq_start |-> !o_acq_active)
  else $error("%m: start while a record is open");

  a_beat_in_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_smp_valid || (o_ovr_lanes != '0)) |-> o_acq_active && !o_acq_start)
  else $error("%m: sample or overrange outside a record");

  a_close_in_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_acq_end || o_acq_abort) |-> o_acq_active)
  else $error("%m: end or abort without a record");

  a_events_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_acq_start, o_acq_end, o_acq_abort}
  ))
  else $error("%m: two record events in one cycle");

  a_no_beat_at_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_acq_end || o_acq_abort) |-> !o_smp_valid)
  else $error("%m: sample beside end or abort");

  a_phase_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_smp_valid && (o_smp_phase != '0) |->
                   $past(
      o_smp_valid
  ) && ($past(
      o_smp_phase
  ) == o_smp_phase - 1'b1) && ($past(
      o_smp_index
  ) == o_smp_index))
  else $error("%m: beat of phase %0d out of order", o_smp_phase);

  // Index the next beat must carry, for the checks below only
  logic [LEN_W-1:0] expect_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_acq_start) begin
      expect_index_r <= '0;
    end else if (o_smp_valid && (o_smp_phase == PHASE_W'(AFE_PHASES - 1))) begin
      expect_index_r <= o_smp_index + 1'b1;
    end
  end

  a_index_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_smp_valid |-> o_smp_index == expect_index_r)
  else $error("%m: beat of index %0d out of order", o_smp_index);

  a_record_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acq_end |-> expect_index_r == o_acq_len)
  else $error("%m: record ended after %0d of %0d samples", expect_index_r, o_acq_len);

  a_index_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_smp_valid |-> o_smp_index < o_acq_len)
  else $error("%m: beat index %0d past the record length", o_smp_index);

  a_end_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acq_end |-> $past(
      o_smp_valid
  ) && ($past(
      o_smp_phase
  ) == PHASE_W'(AFE_PHASES - 1)) && ($past(
      o_smp_index
  ) == o_acq_len - 1'b1))
  else $error("%m: end without the last beat");

  a_history_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_valid && !i_acq_first |-> $past(
      i_slot_valid
  ))
  else $error("%m: slots of an acquisition are not contiguous");

endmodule
