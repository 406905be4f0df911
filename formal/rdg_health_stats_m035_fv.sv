// =============================================================================
// rdg_health_stats_m035_fv.sv : miter of the health statistics and mutant M035
// =============================================================================

module rdg_health_stats_m035_fv
  import rdg_pkg::*;
  import rdg_afe_pkg::PHASE_W;
  import rdg_health_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic    [    ENERGY_W-1:0] i_floor,
    input logic    [     RATIO_W-1:0] i_dead_ratio,
    input logic    [     RATIO_W-1:0] i_hot_ratio,
    input logic    [ OVR_LIMIT_W-1:0] i_ovr_limit,
    input logic    [IMP_THRESH_W-1:0] i_threshold,
    input logic                       i_acq_start,
    input logic                       i_smp_valid,
    input logic    [     PHASE_W-1:0] i_smp_phase,
    input logic    [       LEN_W-1:0] i_smp_index,
    input cplx16_t                    i_smp_data  [AFE_LANES],
    input logic                       i_close,
    input logic    [ OVR_LIMIT_W-1:0] i_ovr_count [   NUM_CH]
);

  // ---------------------------------------------------------------------------
  // Outputs of one copy
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                            ready;
    logic                            mark_valid;
    logic [NUM_CH-1:0]               dead;
    logic [NUM_CH-1:0]               hot;
    logic [NUM_CH-1:0][ENERGY_W-1:0] energy;
    logic [ENERGY_W-1:0]             median;
    logic [CH_COUNT_W-1:0]           above;
    logic [CH_COUNT_W-1:0]           flagged;
    logic                            unusable;
    logic [IMP_THRESH_W-1:0]         threshold;
  } ports_t;

  ports_t                gold;
  ports_t                mutant;
  logic   [ENERGY_W-1:0] gold_energy  [NUM_CH];
  logic   [ENERGY_W-1:0] mutant_energy[NUM_CH];

  for (genvar c = 0; c < NUM_CH; c++) begin : g_energy
    assign gold.energy[c]   = gold_energy[c];
    assign mutant.energy[c] = mutant_energy[c];
  end

  // ---------------------------------------------------------------------------
  // Both copies on the same inputs
  // ---------------------------------------------------------------------------
  rdg_health_stats u_gold (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_floor     (i_floor),
      .i_dead_ratio(i_dead_ratio),
      .i_hot_ratio (i_hot_ratio),
      .i_ovr_limit (i_ovr_limit),
      .i_threshold (i_threshold),
      .i_acq_start (i_acq_start),
      .i_smp_valid (i_smp_valid),
      .i_smp_phase (i_smp_phase),
      .i_smp_index (i_smp_index),
      .i_smp_data  (i_smp_data),
      .i_close     (i_close),
      .i_ovr_count (i_ovr_count),
      .o_ready     (gold.ready),
      .o_mark_valid(gold.mark_valid),
      .o_dead      (gold.dead),
      .o_hot       (gold.hot),
      .o_energy    (gold_energy),
      .o_median    (gold.median),
      .o_above     (gold.above),
      .o_flagged   (gold.flagged),
      .o_unusable  (gold.unusable),
      .o_threshold (gold.threshold)
  );

  rdg_health_stats_m035 u_mutant (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_floor     (i_floor),
      .i_dead_ratio(i_dead_ratio),
      .i_hot_ratio (i_hot_ratio),
      .i_ovr_limit (i_ovr_limit),
      .i_threshold (i_threshold),
      .i_acq_start (i_acq_start),
      .i_smp_valid (i_smp_valid),
      .i_smp_phase (i_smp_phase),
      .i_smp_index (i_smp_index),
      .i_smp_data  (i_smp_data),
      .i_close     (i_close),
      .i_ovr_count (i_ovr_count),
      .o_ready     (mutant.ready),
      .o_mark_valid(mutant.mark_valid),
      .o_dead      (mutant.dead),
      .o_hot       (mutant.hot),
      .o_energy    (mutant_energy),
      .o_median    (mutant.median),
      .o_above     (mutant.above),
      .o_flagged   (mutant.flagged),
      .o_unusable  (mutant.unusable),
      .o_threshold (mutant.threshold)
  );

  // ---------------------------------------------------------------------------
  // Register state compared between the copies
  // ---------------------------------------------------------------------------
  // Every register except ref_a_r must match, which makes the equality of the
  // ports inductive. Registers without reset are part of it, so both copies
  // power up alike.
  logic same_squares;
  logic same_accumulators;
  logic same_sequence;
  logic same_compare;
  logic same_median;
  logic same_ratio;
  logic same_marks;
  logic same_state;
  logic same_reference;

  assign same_squares = (u_gold.beat_valid_r == u_mutant.beat_valid_r) &&
                        (u_gold.beat_first_r == u_mutant.beat_first_r) &&
                        (u_gold.beat_phase_r == u_mutant.beat_phase_r) &&
                        (u_gold.sample_re_r == u_mutant.sample_re_r) &&
                        (u_gold.sample_im_r == u_mutant.sample_im_r) &&
                        (u_gold.imag_hold_r == u_mutant.imag_hold_r) &&
                        (u_gold.imag_select_r == u_mutant.imag_select_r) &&
                        (u_gold.imag_r == u_mutant.imag_r) &&
                        (u_gold.square_write_r == u_mutant.square_write_r) &&
                        (u_gold.square_select_r == u_mutant.square_select_r) &&
                        (u_gold.square_cross_r == u_mutant.square_cross_r) &&
                        (u_gold.square_high_r == u_mutant.square_high_r) &&
                        (u_gold.square_low_r == u_mutant.square_low_r);

  assign same_accumulators = (u_gold.acc_low_r == u_mutant.acc_low_r) &&
                             (u_gold.acc_high_r == u_mutant.acc_high_r) &&
                             (u_gold.high_write_r == u_mutant.high_write_r) &&
                             (u_gold.high_select_r == u_mutant.high_select_r) &&
                             (u_gold.high_carry_r == u_mutant.high_carry_r) &&
                             (u_gold.high_square_r == u_mutant.high_square_r);

  assign same_sequence = (u_gold.rec_r == u_mutant.rec_r) &&
                         (u_gold.mark_r == u_mutant.mark_r) &&
                         (u_gold.state_r == u_mutant.state_r) &&
                         (u_gold.step_r == u_mutant.step_r) &&
                         (u_gold.energy_r == u_mutant.energy_r) &&
                         (u_gold.ovr_over_r == u_mutant.ovr_over_r);

  assign same_compare = (u_gold.ref_b_r == u_mutant.ref_b_r) &&
                        (u_gold.less_a_r == u_mutant.less_a_r) &&
                        (u_gold.more_a_r == u_mutant.more_a_r) &&
                        (u_gold.less_b_r == u_mutant.less_b_r) &&
                        (u_gold.more_b_r == u_mutant.more_b_r);

  assign same_median = (u_gold.below_r == u_mutant.below_r) &&
                       (u_gold.candidate_r == u_mutant.candidate_r) &&
                       (u_gold.above_r == u_mutant.above_r) &&
                       (u_gold.rank_r == u_mutant.rank_r) &&
                       (u_gold.median_r == u_mutant.median_r);

  assign same_ratio = (u_gold.prod_dead_r == u_mutant.prod_dead_r) &&
                      (u_gold.prod_hot_r == u_mutant.prod_hot_r) &&
                      (u_gold.dead_ratio_r == u_mutant.dead_ratio_r) &&
                      (u_gold.hot_ratio_r == u_mutant.hot_ratio_r) &&
                      (u_gold.dead_low_r == u_mutant.dead_low_r) &&
                      (u_gold.hot_low_r == u_mutant.hot_low_r) &&
                      (u_gold.all_dead_r == u_mutant.all_dead_r) &&
                      (u_gold.none_hot_r == u_mutant.none_hot_r);

  assign same_marks = (u_gold.mark_valid_r == u_mutant.mark_valid_r) &&
                      (u_gold.dead_r == u_mutant.dead_r) &&
                      (u_gold.hot_r == u_mutant.hot_r) &&
                      (u_gold.flagged_r == u_mutant.flagged_r) &&
                      (u_gold.unusable_r == u_mutant.unusable_r) &&
                      (u_gold.threshold_r == u_mutant.threshold_r);

  assign same_state = same_squares && same_accumulators && same_sequence && same_compare &&
                      same_median && same_ratio && same_marks;
  assign same_reference = (u_gold.ref_a_r == u_mutant.ref_a_r);

  // In a walk the lowest step_r bits of ref_a_r were shifted in, and only
  // the bits above them must agree
  logic [ENERGY_W-1:0] reference_loaded;

  assign reference_loaded = (u_gold.ref_a_r ^ u_mutant.ref_a_r) >> u_gold.step_r;

  // ---------------------------------------------------------------------------
  // Power-up state
  // ---------------------------------------------------------------------------
  // The copies start in the same arbitrary state and the reset input is free,
  // so the proof covers a reset in any cycle, the first one included.
  logic power_up_r = 1'b1;

  always_ff @(posedge i_clk) begin
    power_up_r <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  always_comb begin
    if (power_up_r) begin
      assume (same_state && same_reference);
    end
  end

  always_comb begin
    a_same_ports : assert (gold == mutant);
    a_same_state : assert (same_state);
    a_same_walk : assert (!u_gold.compare || (reference_loaded == '0));
  end

endmodule
