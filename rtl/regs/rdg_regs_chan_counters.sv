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

  // The health rows stay unread in a build without channel health
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CHCNT-1:0][NUM_CH-1:0]               increment;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_CHCNT-1:0][NUM_CH-1:0][CH_CNT_W-1:0] count;

  // ---------------------------------------------------------------------------
  // Lane and phase decode
  // ---------------------------------------------------------------------------
  function automatic logic [NUM_CH-1:0] lane_decode(input lane_pulses_t pulses);
    logic [NUM_CH-1:0] channels;
    channels = '0;
    for (int lane = 0; lane < AFE_LANES; lane++) begin
      channels[AFE_PHASES*lane+int'(pulses.phase)] = pulses.lanes[lane];
    end
    return channels;
  endfunction

  always_comb begin
    increment                = '0;
    increment[CHCNT_OVR]     = lane_decode(i_chan.ovr);
    increment[CHCNT_DDC_SAT] = lane_decode(i_chan.ddc_sat);
    increment[CHCNT_DC_SAT]  = lane_decode(i_chan.dc_sat);
    if (HEALTH_EN) begin
      increment[CHCNT_IMPULSE] = i_chan.impulse;
      increment[CHCNT_DEAD]    = i_chan.dead & {NUM_CH{i_chan.mark_valid}};
      increment[CHCNT_HOT]     = i_chan.hot & {NUM_CH{i_chan.mark_valid}};
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // Health counters are left out without channel health and read 0
  for (genvar kind = 0; kind < NUM_CHCNT; kind++) begin : g_kind
    if (HEALTH_EN || kind < int'(CHCNT_IMPULSE)) begin : g_used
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
