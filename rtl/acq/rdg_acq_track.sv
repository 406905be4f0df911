// =============================================================================
// rdg_acq_track.sv : per-slot state of the acquisition writer
// =============================================================================

module rdg_acq_track
  import rdg_pkg::*;
  import rdg_acq_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Claim of a slot by a new acquisition
    input  logic                       i_claim,
    input  logic       [   SLOT_W-1:0] i_newest,
    // Close or overflow of the open acquisition
    input  logic                       i_close_live,
    input  logic                       i_close_stop,
    input  logic                       i_close_damaged,
    input  acq_flags_t                 i_close_flags,
    input  logic                       i_overflow,
    input  logic       [   SLOT_W-1:0] i_cur_slot,
    // Bursts issued and answered
    input  logic                       i_aw_fire,
    input  logic       [   SLOT_W-1:0] i_act_slot,
    input  logic                       i_b_valid,
    input  logic                       i_b_error,
    input  logic       [   SLOT_W-1:0] i_tag_head,
    // Slots with a burst job still queued or being issued
    input  logic       [MAX_SLOTS-1:0] i_pending,
    // Slots whose acquisition writes nothing more
    output logic       [MAX_SLOTS-1:0] o_stop,
    // Outcome of the lowest slot that is over and fully answered
    output logic                       o_outcome,
    output logic       [   SLOT_W-1:0] o_outcome_slot,
    output logic                       o_outcome_damaged,
    output acq_flags_t                 o_outcome_flags
);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [OUT_W-1:0] out_count_t;

  logic       [MAX_SLOTS-1:0] live_r;
  logic       [MAX_SLOTS-1:0] ended_r;
  logic       [MAX_SLOTS-1:0] stop_r;
  logic       [MAX_SLOTS-1:0] damaged_r;
  acq_flags_t                 flags_r    [MAX_SLOTS];
  out_count_t                 out_count_r[MAX_SLOTS];

  // ---------------------------------------------------------------------------
  // Outcome
  // ---------------------------------------------------------------------------
  always_comb begin
    o_outcome      = 1'b0;
    o_outcome_slot = '0;
    for (int s = MAX_SLOTS - 1; s >= 0; s--) begin
      if (live_r[s] && ended_r[s] && !i_pending[s] && (out_count_r[s] == '0)) begin
        o_outcome      = 1'b1;
        o_outcome_slot = slot_t'(s);
      end
    end
    o_outcome_damaged = damaged_r[o_outcome_slot];
    o_outcome_flags   = flags_r[o_outcome_slot];
  end

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r    <= '0;
      ended_r   <= '0;
      stop_r    <= '0;
      damaged_r <= '0;
      for (int s = 0; s < MAX_SLOTS; s++) begin
        flags_r[s]     <= '0;
        out_count_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < MAX_SLOTS; s++) begin
        out_count_r[s] <= out_count_r[s] + OUT_W'(i_aw_fire && (i_act_slot == slot_t'(s))) -
                          OUT_W'(i_b_valid && (i_tag_head == slot_t'(s)));

        if (o_outcome && (o_outcome_slot == slot_t'(s))) begin
          live_r[s] <= 1'b0;
        end

        if (i_close_live && (i_cur_slot == slot_t'(s))) begin
          ended_r[s]   <= 1'b1;
          stop_r[s]    <= stop_r[s] | i_close_stop;
          damaged_r[s] <= damaged_r[s] | i_close_damaged;
          flags_r[s]   <= flags_r[s] | i_close_flags;
        end

        if (i_overflow && (i_cur_slot == slot_t'(s))) begin
          ended_r[s]          <= 1'b1;
          stop_r[s]           <= 1'b1;
          damaged_r[s]        <= 1'b1;
          flags_r[s].overflow <= 1'b1;
        end

        // A failed burst stops its acquisition even before the end arrives
        if (i_b_error && (i_tag_head == slot_t'(s))) begin
          ended_r[s]           <= 1'b1;
          stop_r[s]            <= 1'b1;
          damaged_r[s]         <= 1'b1;
          flags_r[s].bus_error <= 1'b1;
        end

        if (i_claim && (i_newest == slot_t'(s))) begin
          live_r[s]    <= 1'b1;
          ended_r[s]   <= 1'b0;
          stop_r[s]    <= 1'b0;
          damaged_r[s] <= 1'b0;
          flags_r[s]   <= '0;
        end
      end
    end
  end

  assign o_stop = stop_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_claim_idle_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim |-> !live_r[i_newest] && (out_count_r[i_newest] == '0))
  else $error("%m: slot %0d taken while the writer still tracks it", i_newest);

endmodule
