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
    // Write of CH_SEL in this cycle and its value, whose counters are read
    // ahead
    input  logic                                       i_select_load,
    input  logic         [     CH_W-1:0]               i_select_next,
    output logic         [NUM_CHCNT-1:0][CH_CNT_W-1:0] o_window
);

  // Health counters are left out without channel health and read 0
  localparam int KINDS = HEALTH_EN ? NUM_CHCNT : int'(CHCNT_IMPULSE);
  localparam int WORD_W = KINDS * CH_CNT_W;
  localparam int PENDING_W = 8;

  typedef logic [KINDS-1:0][CH_CNT_W-1:0] word_t;
  typedef logic [PENDING_W-1:0] pending_t;

  // The health rows stay unread in a build without channel health
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CHCNT-1:0][NUM_CH-1:0] increment;
  /* verilator lint_on UNUSEDSIGNAL */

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
  // Sweep
  // ---------------------------------------------------------------------------
  // The counts of a channel are its word in the RAM plus its pending counts
  // in registers. One word is read each cycle and written back the next with
  // the pending counts added, so every channel is swept within 64 cycles,
  // or 128 while CH_SEL is written back to back. A channel takes at most one
  // count per cycle, so the pending counts stay below 2^PENDING_W.
  logic     [  CH_W-1:0] sweep_r;
  logic                  sweep_read_r;
  logic     [  CH_W-1:0] sweep_ch_r;
  logic                  select_read;
  logic                  select_read_r;
  logic     [  CH_W-1:0] read_addr;
  word_t                 read_word;
  word_t                 swept;
  logic     [NUM_CH-1:0] stale_r;
  pending_t              pending_r     [KINDS][NUM_CH];

  // A new CH_SEL takes the read port for one cycle, unless its word is being
  // written back in that cycle
  logic     [  CH_W-1:0] select_next;

  assign select_next = i_select_load ? i_select_next : i_ch_sel;
  assign select_read = i_select_load && (i_select_next != i_ch_sel) &&
                       !(sweep_read_r && (sweep_ch_r == i_select_next));
  assign read_addr = select_read ? i_select_next : sweep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r       <= '0;
      sweep_read_r  <= 1'b0;
      select_read_r <= 1'b0;
    end else begin
      sweep_read_r  <= !select_read;
      select_read_r <= select_read;
      if (!select_read) begin
        sweep_r <= sweep_r + CH_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sweep_ch_r <= sweep_r;
  end

  rdg_ram_2p #(
      .WIDTH(WORD_W),
      .DEPTH(NUM_CH)
  ) u_counts (
      .i_clk    (i_clk),
      .i_wr_en  (sweep_read_r),
      .i_wr_addr(sweep_ch_r),
      .i_wdata  (swept),
      .i_rd_en  (i_rst_n),
      .i_rd_addr(read_addr),
      .o_rdata  (read_word)
  );

  // Sum of a word and its pending counts, saturated at all ones
  function automatic logic [CH_CNT_W-1:0] saturated(input logic [CH_CNT_W-1:0] count,
                                                    input pending_t pending);
    logic [CH_CNT_W:0] sum;
    sum = {1'b0, count} + (CH_CNT_W + 1)'(pending);
    return sum[CH_CNT_W] ? '1 : sum[CH_CNT_W-1:0];
  endfunction

  // A stale word was cleared and reads as zero until it is swept
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      swept[kind] =
          saturated(stale_r[sweep_ch_r] ? '0 : read_word[kind], pending_r[kind][sweep_ch_r]);
    end
  end

  // ---------------------------------------------------------------------------
  // Pending counts
  // ---------------------------------------------------------------------------
  // A clear marks every word stale and drops the counts of its own cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      stale_r <= '1;
      for (int kind = 0; kind < KINDS; kind++) begin
        for (int channel = 0; channel < NUM_CH; channel++) begin
          pending_r[kind][channel] <= '0;
        end
      end
    end else begin
      for (int kind = 0; kind < KINDS; kind++) begin
        for (int channel = 0; channel < NUM_CH; channel++) begin
          if (sweep_read_r && (sweep_ch_r == CH_W'(channel))) begin
            pending_r[kind][channel] <= PENDING_W'(increment[kind][channel]);
          end else begin
            pending_r[kind][channel] <= pending_r[kind][channel] +
                                        PENDING_W'(increment[kind][channel]);
          end
        end
      end
      if (sweep_read_r) begin
        stale_r[sweep_ch_r] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Channel window
  // ---------------------------------------------------------------------------
  // The word of CH_SEL is kept beside the RAM. It follows every write-back of
  // that channel and is loaded from the read ahead of a new CH_SEL.
  word_t select_word_r;
  word_t select_word;

  always_ff @(posedge i_clk) begin
    if (sweep_read_r && (sweep_ch_r == select_next)) begin
      select_word_r <= swept;
    end else if (select_read_r) begin
      select_word_r <= read_word;
    end
  end

  assign select_word = stale_r[i_ch_sel] ? '0 : (select_read_r ? read_word : select_word_r);

  always_comb begin
    o_window = '0;
    for (int kind = 0; kind < KINDS; kind++) begin
      o_window[kind] = saturated(select_word[kind], pending_r[kind][i_ch_sel]);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic pending_full;

  always_comb begin
    pending_full = 1'b0;
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int channel = 0; channel < NUM_CH; channel++) begin
        pending_full |= increment[kind][channel] && (pending_r[kind][channel] == '1);
      end
    end
  end

  a_pending_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) !pending_full)
  else $error("%m: pending count full at an increment");

  // No two writes of CH_SEL are in consecutive cycles
  a_select_read_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) select_read |=> !select_read);

  // The health unit is absent, so its count inputs must be tied off
  if (!HEALTH_EN) begin : g_no_health_inputs
    a_health_tied_off :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_chan.impulse == '0) && !i_chan.mark_valid);
  end
`endif

endmodule
