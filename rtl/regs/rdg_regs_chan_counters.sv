// =============================================================================
// rdg_regs_chan_counters.sv : per-channel counters and channel window
// =============================================================================

module rdg_regs_chan_counters
  import rdg_pkg::*;
  import rdg_reg_pkg::*;
#(
    parameter bit HEALTH_EN = 1'b1
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_clear,
    input  chan_events_t                               i_chan,
    input  logic         [     CH_W-1:0]               i_ch_sel,
    output logic         [NUM_CHCNT-1:0][CH_CNT_W-1:0] o_window
);

  // Only the health rows are read, and none without channel health
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CHCNT-1:0][NUM_CH-1:0]               increment;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_CHCNT-1:0][NUM_CH-1:0][CH_CNT_W-1:0] count;

  // ---------------------------------------------------------------------------
  // Health increments
  // ---------------------------------------------------------------------------
  always_comb begin
    increment = '0;
    if (HEALTH_EN) begin
      increment[CHCNT_IMPULSE] = i_chan.impulse;
      increment[CHCNT_DEAD]    = i_chan.dead & {NUM_CH{i_chan.mark_valid}};
      increment[CHCNT_HOT]     = i_chan.hot & {NUM_CH{i_chan.mark_valid}};
    end
  end

  // ---------------------------------------------------------------------------
  // Lane counters
  // ---------------------------------------------------------------------------
  // A lane pulse counts for one phase only, so the four channels of a lane
  // share one saturating incrementer per kind
  localparam int NUM_LANE_KINDS = 3;

  // Rows CHCNT_OVR, CHCNT_DDC_SAT and CHCNT_DC_SAT
  lane_pulses_t [NUM_LANE_KINDS-1:0] pulses;

  assign pulses = {i_chan.dc_sat, i_chan.ddc_sat, i_chan.ovr};

  if ((CHCNT_OVR != 0) || (CHCNT_DDC_SAT != 1) || (CHCNT_DC_SAT != 2)) begin : g_bad_rows
    $error("rdg_regs_chan_counters: lane counter rows out of order");
  end

  for (genvar kind = 0; kind < NUM_LANE_KINDS; kind++) begin : g_lane_kind
    for (genvar lane = 0; lane < AFE_LANES; lane++) begin : g_lane
      logic [CH_CNT_W-1:0] count_r [AFE_PHASES];
      logic [CH_CNT_W-1:0] current;
      logic [ PHASE_W-1:0] phase;

      assign phase   = pulses[kind].phase;
      assign current = count_r[phase];

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_clear) begin
          for (int p = 0; p < AFE_PHASES; p++) begin
            count_r[p] <= '0;
          end
        end else if (pulses[kind].lanes[lane] && (current != '1)) begin
          count_r[phase] <= current + CH_CNT_W'(1);
        end
      end

      for (genvar p = 0; p < AFE_PHASES; p++) begin : g_phase
        assign count[kind][AFE_PHASES*lane+p] = count_r[p];

`ifndef SYNTHESIS
        // The assertions read the packed array of the module. A net declared
        // in this loop gets one sampled copy for all iterations in Verilator.
        a_never_wraps :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !i_clear |=> count[kind][AFE_PHASES*lane+p] >= $past(
            count[kind][AFE_PHASES*lane+p]
        ));

        a_holds_at_full :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (count[kind][AFE_PHASES*lane+p] == '1) && !i_clear |=> count[kind][AFE_PHASES*lane+p] == '1);
`endif
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channel counters
  // ---------------------------------------------------------------------------
  // Health counters are left out without channel health and read 0
  for (genvar kind = NUM_LANE_KINDS; kind < NUM_CHCNT; kind++) begin : g_kind
    if (HEALTH_EN) begin : g_used
      for (genvar channel = 0; channel < NUM_CH; channel++) begin : g_channel
        rdg_regs_counter #(
            .WIDTH(CH_CNT_W),
            .INC_W(1)
        ) u_counter (
            .i_clk  (i_clk),
            .i_rst_n(i_rst_n),
            .i_clear(i_clear),
            .i_inc  (increment[kind][channel]),
            .o_count(count[kind][channel])
        );
      end
    end else begin : g_absent
      assign count[kind] = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Channel window
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int kind = 0; kind < NUM_CHCNT; kind++) begin
      o_window[kind] = count[kind][i_ch_sel];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The health unit is absent, so its count inputs must be tied off
  if (!HEALTH_EN) begin : g_no_health_inputs
    a_health_tied_off :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_chan.impulse == '0) && !i_chan.mark_valid);
  end
`endif

endmodule
