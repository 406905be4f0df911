// =============================================================================
// rdg_health_impulse.sv : impulse detection and replacement before the FIR
// =============================================================================

module rdg_health_impulse
  import rdg_pkg::*;
  import rdg_afe_pkg::*;
  import rdg_ddc_pkg::side_t;
  import rdg_ddc_pkg::slot_side;
  import rdg_health_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Shadowed parameters
    input logic [IMP_THRESH_W-1:0] i_threshold,
    input logic [     BLANK_W-1:0] i_blank,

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

    // Earlier neighbours, the output of seven cycles before from the DDC
    input logic [AFE_LANES-1:0][ADC_W-1:0] i_older,

    // Slot stream to the DDC
    output logic                                  o_slot_valid,
    output logic       [  PHASE_W-1:0]            o_slot_phase,
    output logic       [   STEP_W-1:0]            o_slot_step,
    output logic       [  GROUP_W-1:0]            o_slot_group,
    output logic       [AFE_LANES-1:0][ADC_W-1:0] o_slot_data,
    output logic       [AFE_LANES-1:0]            o_slot_ovr,
    output logic                                  o_acq_first,
    output logic       [    LEN_W-1:0]            o_acq_len,
    output logic                                  o_acq_last,
    output logic                                  o_acq_abort,
    output acq_flags_t                            o_acq_flags,

    // Replaced samples, one bit per channel
    output logic [NUM_CH-1:0] o_impulse
);

  localparam int CENTER = IMP_SPAN;
  localparam int OUT = IMP_OUT;

  typedef logic signed [ADC_W-1:0] sample_t;
  typedef logic signed [IMP_DEV_W-1:0] dev_t;

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // Position k holds the slot that entered k + 1 cycles ago. A channel's
  // samples are four slots apart, so the center has its later neighbour at
  // position 0. Its earlier one, already replaced, has left the window and
  // is read back from the DDC delay line.
  side_t                   side_in;
  side_t                   side_r     [OUT+1];
  sample_t [AFE_LANES-1:0] window_r   [OUT+1];
  sample_t [AFE_LANES-1:0] center_out;
  logic    [IMP_RUN_W-1:0] run_r;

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
      for (int k = 0; k <= OUT; k++) begin
        side_r[k] <= '0;
      end
    end else begin
      side_r[0] <= side_in;
      for (int k = 1; k <= OUT; k++) begin
        side_r[k] <= side_r[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    window_r[0] <= i_slot_data;
    for (int k = 1; k < OUT; k++) begin
      window_r[k] <= window_r[k-1];
    end
    window_r[OUT] <= center_out;
  end

  // Consecutive slots of one record up to position 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_slot_valid) begin
      run_r <= '0;
    end else if (i_acq_first) begin
      run_r <= IMP_RUN_W'(1);
    end else if (run_r != IMP_RUN_W'(IMP_WINDOW)) begin
      run_r <= run_r + IMP_RUN_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Parameters of the record at the center
  // ---------------------------------------------------------------------------
  // The shadow may already hold the next record's values while the tail of
  // this one passes the center, so each record takes them at its first slot.
  // The deviation is compared with +2T and -2T, both kept in registers, so
  // that no magnitude is formed ahead of the compare
  localparam int LIMIT_W = IMP_THRESH_W + 2;

  typedef logic signed [LIMIT_W-1:0] limit_t;

  logic   [IMP_THRESH_W-1:0] thresh_entry_r;
  logic   [     BLANK_W-1:0] blank_entry_r;
  logic   [IMP_THRESH_W-1:0] thresh_r;
  limit_t                    limit_high_r;
  limit_t                    limit_low_r;
  logic   [     BLANK_W-1:0] blank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      thresh_entry_r <= '0;
      blank_entry_r  <= '0;
      thresh_r       <= '0;
      limit_high_r   <= '0;
      limit_low_r    <= '0;
      blank_r        <= '0;
    end else begin
      if (i_acq_first) begin
        thresh_entry_r <= i_threshold;
        blank_entry_r  <= i_blank;
      end
      if (side_r[CENTER-1].first) begin
        thresh_r     <= thresh_entry_r;
        limit_high_r <= limit_t'({thresh_entry_r, 1'b0});
        limit_low_r  <= -limit_t'({thresh_entry_r, 1'b0});
        blank_r      <= blank_entry_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test and replacement
  // ---------------------------------------------------------------------------
  logic [  INDEX_W-1:0] center_index;
  logic                 test;
  logic [AFE_LANES-1:0] hit;

  assign center_index = {side_r[CENTER].group, side_r[CENTER].step};
  assign test = (run_r == IMP_RUN_W'(IMP_WINDOW)) && (thresh_r != '0) &&
                ({1'b0, center_index} >= ({1'b0, blank_r} + (INDEX_W + 1)'(IMP_NEIGHBOUR)));

  // The mean -pair / 2, rounded down, is above ADC_MAX exactly when the pair
  // is at most -2 ADC_MAX - 2, which is compared on the pair itself
  localparam logic signed [ADC_W+1:0] PAIR_LOW = -((ADC_W + 2)'(ADC_MAX) <<< 1) - (ADC_W + 2)'(2);

  always_comb begin
    dev_t                    deviation;
    logic signed [  ADC_W:0] pair;
    logic signed [ADC_W-1:0] mean;
    for (int lane = 0; lane < AFE_LANES; lane++) begin
      pair = (ADC_W + 1)'($signed(i_older[lane])) + (ADC_W + 1)'(window_r[0][lane]);
      deviation = (dev_t'(window_r[CENTER][lane]) <<< 1) + dev_t'(pair);
      mean = ADC_W'((-(ADC_W + 2)'(pair)) >>> 1);
      hit[lane] = test && ((limit_t'(deviation) > limit_high_r) ||
                           (limit_t'(deviation) < limit_low_r));
      if (!hit[lane]) begin
        center_out[lane] = window_r[CENTER][lane];
      end else if ((ADC_W + 2)'(pair) <= PAIR_LOW) begin
        center_out[lane] = ADC_MAX;
      end else begin
        center_out[lane] = mean;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_impulse <= '0;
    end else begin
      for (int lane = 0; lane < AFE_LANES; lane++) begin
        for (int phase = 0; phase < AFE_PHASES; phase++) begin
          o_impulse[AFE_PHASES*lane+phase] <= hit[lane] &&
                                              (side_r[CENTER].phase == PHASE_W'(phase));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_slot_valid = side_r[OUT].valid;
  assign o_slot_phase = side_r[OUT].phase;
  assign o_slot_step  = side_r[OUT].step;
  assign o_slot_group = side_r[OUT].group;
  assign o_slot_data  = window_r[OUT];
  assign o_slot_ovr   = side_r[OUT].ovr;
  assign o_acq_first  = side_r[OUT].first;
  assign o_acq_len    = side_r[OUT].len;
  assign o_acq_last   = side_r[OUT].last;
  assign o_acq_abort  = side_r[OUT].aborted;
  assign o_acq_flags  = side_r[OUT].flags;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_test_in_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   test |-> side_r[CENTER].valid && side_r[0].valid)
  else $error("%m: sample tested without both neighbours");

  a_no_hit_untested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_impulse != '0) |-> $past(test))
  else $error("%m: impulse counted on an untested sample");

endmodule
