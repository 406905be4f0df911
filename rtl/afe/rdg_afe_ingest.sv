// =============================================================================
// rdg_afe_ingest.sv : AFE port, frame alignment, acquisition window, DC removal
// =============================================================================

module rdg_afe_ingest
  import rdg_pkg::*;
  import rdg_afe_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AFE port
    input logic [AFE_LANES-1:0][ADC_W-1:0] i_afe_data,
    input logic [AFE_LANES-1:0]            i_afe_ovr,
    input logic                            i_afe_frame,
    input logic                            i_afe_acq_start,

    // Acquisition parameters
    input  logic                  i_acq_en,
    input  logic [     LEN_W-1:0] i_acq_len,
    input  logic [   BLANK_W-1:0] i_acq_blank,
    input  logic [DC_SHIFT_W-1:0] i_acq_dc_shift,
    output logic                  o_acq_begin,
    output logic                  o_acq_pending,

    // Slot stream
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

    // Events
    output logic                      o_short_frame,
    output logic                      o_lost_sync,
    output logic [     AFE_LANES-1:0] o_dc_sat_lanes,
    output logic [       PHASE_W-1:0] o_dc_sat_phase,
    output logic [DC_SAT_COUNT_W-1:0] o_dc_sat_count
);

  // ---------------------------------------------------------------------------
  // Port registers
  // ---------------------------------------------------------------------------
  logic [AFE_LANES-1:0][ADC_W-1:0] port_data_r;
  logic [AFE_LANES-1:0]            port_ovr_r;
  logic                            port_frame_r;
  logic                            port_start_r;

  always_ff @(posedge i_clk) begin
    port_data_r <= i_afe_data;
    port_ovr_r  <= i_afe_ovr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_frame_r <= 1'b0;
      port_start_r <= 1'b0;
    end else begin
      port_frame_r <= i_afe_frame;
      port_start_r <= i_afe_acq_start;
    end
  end

  // ---------------------------------------------------------------------------
  // Frame phase and acquisition window
  // ---------------------------------------------------------------------------
  logic                        sync_r;
  logic                        sync_nxt;
  logic       [   PHASE_W-1:0] phase_r;
  logic       [   PHASE_W-1:0] phase_nxt;
  logic                        pending_r;
  logic                        pending_nxt;
  logic                        pulse_prev_r;
  logic                        active_r;
  logic                        active_nxt;
  logic       [ACQ_SLOT_W-1:0] slot_r;
  logic       [ACQ_SLOT_W-1:0] slot_nxt;
  logic       [ACQ_SLOT_W-1:0] last_slot_r;
  logic                        short_seen_r;
  logic                        short_seen_nxt;

  logic                        lost_now;
  logic                        short_now;
  logic                        in_sync;
  logic                        pulse;
  logic                        pulse_ok;
  logic                        pulse_bad;
  logic                        begin_now;
  logic                        abort_now;
  logic                        slot_now;
  logic                        last_now;
  acq_flags_t                  flags_now;

  always_comb begin
    lost_now       = sync_r && !port_frame_r && (phase_r == PHASE_W'(AFE_PHASES - 1));
    short_now      = sync_r && port_frame_r && (phase_r != PHASE_W'(AFE_PHASES - 1));
    in_sync        = port_frame_r || (sync_r && !lost_now);
    phase_nxt      = port_frame_r ? '0 : phase_r + 1'b1;
    sync_nxt       = in_sync;

    pulse          = port_start_r && i_acq_en;
    pulse_ok       = pulse && in_sync;
    pulse_bad      = pulse && !in_sync;

    // A strobe cycle is always phase 0 and in sync
    begin_now      = pending_r && port_frame_r && !pulse_ok && !pulse_prev_r && !active_r;
    abort_now      = active_r && (lost_now || pulse_ok);
    slot_now       = begin_now || (active_r && !abort_now);
    last_now       = active_r && !abort_now && (slot_r == last_slot_r);

    pending_nxt    = (pending_r || pulse_ok) && !begin_now && !lost_now;
    active_nxt     = begin_now || (active_r && !abort_now && !last_now);
    slot_nxt       = (last_now || abort_now) ? '0 : slot_r + ACQ_SLOT_W'(slot_now);

    short_seen_nxt = short_seen_r;
    if (begin_now) begin
      short_seen_nxt = 1'b0;
    end else if (active_r && short_now) begin
      short_seen_nxt = 1'b1;
    end

    flags_now             = '0;
    flags_now.short_frame = short_seen_nxt;
    flags_now.lost_sync   = abort_now && lost_now;
    flags_now.restarted   = abort_now && pulse_ok;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_r       <= 1'b0;
      phase_r      <= '0;
      pending_r    <= 1'b0;
      pulse_prev_r <= 1'b0;
      active_r     <= 1'b0;
      slot_r       <= '0;
      short_seen_r <= 1'b0;
    end else begin
      sync_r       <= sync_nxt;
      phase_r      <= phase_nxt;
      pending_r    <= pending_nxt;
      pulse_prev_r <= pulse_ok;
      active_r     <= active_nxt;
      slot_r       <= slot_nxt;
      short_seen_r <= short_seen_nxt;
    end
  end

  // The register file loads its shadow at the end of this cycle
  assign o_acq_begin   = begin_now;
  assign o_acq_pending = pending_r;

  // ---------------------------------------------------------------------------
  // Stage 1: slot registers
  // ---------------------------------------------------------------------------
  logic                                   s1_valid_r;
  logic       [ACQ_SLOT_W-1:0]            s1_slot_r;
  logic                                   s1_first_r;
  logic                                   s1_last_r;
  logic                                   s1_abort_r;
  acq_flags_t                             s1_flags_r;
  logic                                   s1_short_r;
  logic                                   s1_lost_r;
  logic       [ AFE_LANES-1:0][ADC_W-1:0] s1_data_r;
  logic       [ AFE_LANES-1:0]            s1_ovr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_slot_r  <= '0;
      s1_first_r <= 1'b0;
      s1_last_r  <= 1'b0;
      s1_abort_r <= 1'b0;
      s1_flags_r <= '0;
      s1_short_r <= 1'b0;
      s1_lost_r  <= 1'b0;
    end else begin
      s1_valid_r <= slot_now;
      s1_slot_r  <= slot_r;
      s1_first_r <= begin_now;
      s1_last_r  <= last_now;
      s1_abort_r <= abort_now;
      s1_flags_r <= (last_now || abort_now) ? flags_now : '0;
      s1_short_r <= short_now;
      s1_lost_r  <= lost_now || pulse_bad;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_data_r <= port_data_r;
    s1_ovr_r  <= port_ovr_r;
  end

  // Shadowed parameters are valid from the cycle after the begin strobe
  logic [     LEN_W-1:0] len_now;
  logic [   GROUP_W-1:0] len_minus_one;
  logic [ACQ_SLOT_W-1:0] last_slot_nxt;
  logic                  s1_blank;
  logic [   INDEX_W-1:0] s1_index;

  assign len_now       = legal_len(i_acq_len);
  assign len_minus_one = GROUP_W'(len_now - 1'b1);
  assign last_slot_nxt = {len_minus_one, {(ACQ_SLOT_W - GROUP_W) {1'b1}}};
  assign s1_index      = s1_slot_r[ACQ_SLOT_W-1:PHASE_W];
  assign s1_blank      = (s1_index < i_acq_blank);

  // Slot 1 is never the last, so the bound is ready in time for every compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_slot_r <= '1;
    end else if (s1_first_r) begin
      last_slot_r <= last_slot_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // DC tracking
  // ---------------------------------------------------------------------------
  logic signed [DC_STATE_W-1:0] dc_state      [AFE_LANES];
  logic signed [DC_STATE_W-1:0] dc_next       [AFE_LANES];
  logic signed [     ADC_W-1:0] corrected     [AFE_LANES];
  logic        [ AFE_LANES-1:0] dc_sat;
  logic                         dc_update;
  logic        [   PHASE_W-1:0] s1_phase;
  logic                         shift_valid_r;
  logic        [   PHASE_W-1:0] shift_phase_r;
  logic                         add_valid_r;
  logic        [   PHASE_W-1:0] add_phase_r;
  logic        [DC_SHIFT_W-1:0] dc_shift_r;
  logic        [   PHASE_W-1:0] read_phase;
  logic                         read_bypass;

  assign read_phase = slot_r[PHASE_W-1:0];
  assign read_bypass = add_valid_r && (add_phase_r == read_phase);

  assign s1_phase = s1_slot_r[PHASE_W-1:0];
  assign dc_update = s1_valid_r && !s1_blank;

  // The state of a slot is read into a register one cycle ahead, and its
  // update runs over three cycles: the error, then the shift beside a second
  // read of the state, then the sum. The next read of the same phase is at
  // least three cycles later, so only the early read needs a bypass, from the
  // sum written in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_valid_r <= 1'b0;
      shift_phase_r <= '0;
      add_valid_r   <= 1'b0;
      add_phase_r   <= '0;
      dc_shift_r    <= '0;
    end else begin
      shift_valid_r <= dc_update;
      shift_phase_r <= s1_phase;
      add_valid_r   <= shift_valid_r;
      add_phase_r   <= shift_phase_r;
      dc_shift_r    <= i_acq_dc_shift;
    end
  end

  for (genvar lane = 0; lane < AFE_LANES; lane++) begin : g_dc
    logic signed [     ADC_W-1:0] sample;
    logic signed [     ADC_W-1:0] estimate;
    logic signed [       ADC_W:0] difference;
    logic signed [ DC_DIFF_W-1:0] error_r;
    logic signed [ DC_DIFF_W-1:0] step_r;
    logic signed [DC_STATE_W-1:0] base_r;
    logic signed [DC_STATE_W-1:0] state_r    [AFE_PHASES];
    logic signed [DC_STATE_W-1:0] read_r;

    always_ff @(posedge i_clk) begin
      read_r <= read_bypass ? dc_next[lane] : state_r[read_phase];
    end

    assign sample = $signed(s1_data_r[lane]);
    assign dc_state[lane] = read_r;

    // Estimate, rounded half up: x - ((d + 2^14) >>> 15) is x - (d >>> 15) - d[14]
    assign estimate = ADC_W'(dc_state[lane] >>> DC_FRAC);
    assign difference     = (ADC_W + 1)'(sample) - (ADC_W + 1)'(estimate) -
                            (ADC_W + 1)'(dc_state[lane][DC_FRAC-1]);

    // Correction with saturation
    always_comb begin
      dc_sat[lane] = 1'b0;
      if (difference > (ADC_W + 1)'(ADC_MAX)) begin
        corrected[lane] = ADC_MAX;
        dc_sat[lane]    = 1'b1;
      end else if (difference < (ADC_W + 1)'(ADC_MIN)) begin
        corrected[lane] = ADC_MIN;
        dc_sat[lane]    = 1'b1;
      end else begin
        corrected[lane] = difference[ADC_W-1:0];
      end
    end

    // Loop error and step, qualified by the valid bits of their stages
    always_ff @(posedge i_clk) begin
      error_r <= DC_DIFF_W'($signed({sample, {DC_FRAC{1'b0}}})) - DC_DIFF_W'(dc_state[lane]);
      step_r  <= error_r >>> dc_shift_r;
      base_r  <= state_r[shift_phase_r];
    end

    // Loop update
    // The sum stays inside the state range, so its top bit is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [DC_DIFF_W-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    assign sum           = DC_DIFF_W'(base_r) + step_r;
    assign dc_next[lane] = sum[DC_STATE_W-1:0];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int phase = 0; phase < AFE_PHASES; phase++) begin
          state_r[phase] <= '0;
        end
      end else if (add_valid_r) begin
        state_r[add_phase_r] <= dc_next[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: output registers
  // ---------------------------------------------------------------------------
  logic                                       s2_valid_r;
  logic       [    ACQ_SLOT_W-1:0]            s2_slot_r;
  logic                                       s2_first_r;
  logic       [         LEN_W-1:0]            s2_len_r;
  logic                                       s2_last_r;
  logic                                       s2_abort_r;
  acq_flags_t                                 s2_flags_r;
  logic                                       s2_short_r;
  logic                                       s2_lost_r;
  logic       [     AFE_LANES-1:0][ADC_W-1:0] s2_data_r;
  logic       [     AFE_LANES-1:0]            s2_ovr_r;
  logic       [     AFE_LANES-1:0]            s2_dc_sat_r;
  logic       [DC_SAT_COUNT_W-1:0]            s2_dc_sat_count_r;
  logic       [DC_SAT_COUNT_W-1:0]            dc_sat_count;

  always_comb begin
    dc_sat_count = '0;
    for (int lane = 0; lane < AFE_LANES; lane++) begin
      dc_sat_count += DC_SAT_COUNT_W'(dc_sat[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r        <= 1'b0;
      s2_slot_r         <= '0;
      s2_first_r        <= 1'b0;
      s2_len_r          <= '0;
      s2_last_r         <= 1'b0;
      s2_abort_r        <= 1'b0;
      s2_flags_r        <= '0;
      s2_short_r        <= 1'b0;
      s2_lost_r         <= 1'b0;
      s2_ovr_r          <= '0;
      s2_dc_sat_r       <= '0;
      s2_dc_sat_count_r <= '0;
    end else begin
      s2_valid_r        <= s1_valid_r;
      s2_slot_r         <= s1_slot_r;
      s2_first_r        <= s1_first_r;
      s2_len_r          <= s1_first_r ? len_now : s2_len_r;
      s2_last_r         <= s1_last_r;
      s2_abort_r        <= s1_abort_r;
      s2_flags_r        <= s1_flags_r;
      s2_short_r        <= s1_short_r;
      s2_lost_r         <= s1_lost_r;
      s2_ovr_r          <= dc_update ? s1_ovr_r : '0;
      s2_dc_sat_r       <= dc_update ? dc_sat : '0;
      s2_dc_sat_count_r <= dc_update ? dc_sat_count : '0;
    end
  end

  // Blanked slots deliver zero
  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      for (int lane = 0; lane < AFE_LANES; lane++) begin
        s2_data_r[lane] <= s1_blank ? '0 : corrected[lane];
      end
    end
  end

  assign o_slot_valid   = s2_valid_r;
  assign o_slot_phase   = s2_slot_r[PHASE_W-1:0];
  assign o_slot_step    = s2_slot_r[PHASE_W+:STEP_W];
  assign o_slot_group   = s2_slot_r[ACQ_SLOT_W-1-:GROUP_W];
  assign o_slot_data    = s2_data_r;
  assign o_slot_ovr     = s2_ovr_r;
  assign o_acq_first    = s2_first_r;
  assign o_acq_len      = s2_len_r;
  assign o_acq_last     = s2_last_r;
  assign o_acq_abort    = s2_abort_r;
  assign o_acq_flags    = s2_flags_r;
  assign o_short_frame  = s2_short_r;
  assign o_lost_sync    = s2_lost_r;
  assign o_dc_sat_lanes = s2_dc_sat_r;
  assign o_dc_sat_phase = s2_slot_r[PHASE_W-1:0];
  assign o_dc_sat_count = s2_dc_sat_count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_phase_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   sync_r && !port_frame_r && !lost_now |=> phase_r == $past(
      phase_r
  ) + 1'b1)
  else $error("%m: phase did not advance");

  a_strobe_phase_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   port_frame_r |=> sync_r && (phase_r == '0))
  else $error("%m: strobe cycle is not phase 0");

  a_begin_on_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   begin_now |-> port_frame_r && in_sync && !active_r)
  else $error("%m: acquisition began outside a strobe cycle");

  a_begin_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) begin_now |-> !$past(
      pulse_ok
  ) && !pulse_ok)
  else $error("%m: acquisition began within two cycles of a start pulse");

  a_begin_abort_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(begin_now && abort_now))
  else $error("%m: begin and abort in one cycle");

  a_slot_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   slot_now && !begin_now |-> slot_r == $past(
      slot_r
  ) + 1'b1)
  else $error("%m: slot numbers are not contiguous");

  a_slot_idle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !active_r |-> slot_r == '0)
  else $error("%m: slot counter %0d outside an acquisition", slot_r);

  a_slot_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   active_r && !s1_first_r |-> slot_r <= last_slot_r)
  else $error("%m: slot %0d past the last slot %0d", slot_r, last_slot_r);

  a_no_slot_out_of_sync :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r && !in_sync |-> abort_now)
  else $error("%m: slot delivered while out of sync");

  a_end_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_acq_last && o_acq_abort))
  else $error("%m: end and abort in one cycle");

  a_dc_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dc_update |-> !(shift_valid_r && (shift_phase_r == s1_phase)) &&
                   !(add_valid_r && (add_phase_r == s1_phase)))
  else $error("%m: DC state of phase %0d read while its update is pending", s1_phase);

  for (genvar lane = 0; lane < AFE_LANES; lane++) begin : g_dc_range
    a_dc_state_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     add_valid_r |-> (dc_next[lane] >= DC_STATE_MIN) && (dc_next[lane] <= DC_STATE_MAX))
    else $error("%m: DC state left the input range");
  end

endmodule
