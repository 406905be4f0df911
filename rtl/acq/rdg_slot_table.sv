// =============================================================================
// rdg_slot_table.sv : raw-record ring slot states and pointers
// =============================================================================

module rdg_slot_table
  import rdg_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic        [     SLOT_W:0] i_ring_slots,
    input  logic                        i_start,
    input  logic        [    LEN_W-1:0] i_start_len,
    output logic                        o_start_keep,
    output logic        [   SLOT_W-1:0] o_newest,
    input  logic                        i_outcome,
    input  logic        [   SLOT_W-1:0] i_outcome_slot,
    input  logic                        i_outcome_damaged,
    input  acq_flags_t                  i_outcome_flags,
    input  logic                        i_marks,
    input  logic        [   SLOT_W-1:0] i_marks_slot,
    input  logic        [ACQ_NUM_W-1:0] i_marks_num,
    input  logic                        i_marks_unusable,
    input  logic        [   NUM_CH-1:0] i_marks_flagged,
    output slot_entry_t                 o_slots          [MAX_SLOTS],
    output logic        [   SLOT_W-1:0] o_oldest,
    output logic        [     SLOT_W:0] o_used_count,
    output logic        [ACQ_NUM_W-1:0] o_next_num,
    input  logic                        i_release,
    output logic                        o_evt_filled,
    output logic                        o_evt_dropped,
    output logic                        o_evt_damaged
);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SLOT_W:0] count_t;

  slot_entry_t                 slots_r       [MAX_SLOTS];
  slot_entry_t                 slots_nxt     [MAX_SLOTS];
  slot_t                       oldest_r;
  slot_t                       oldest_nxt;
  slot_t                       newest_r;
  slot_t                       newest_nxt;
  count_t                      used_r;
  count_t                      used_nxt;
  count_t                      ring_slots_r;
  logic        [ACQ_NUM_W-1:0] next_num_r;
  slot_t                       last_slot;
  logic                        ring_changed;
  logic                        keep;
  logic                        newest_free;
  logic                        first_free;
  slot_t                       oldest;
  slot_t                       newest;
  count_t                      used;
  logic                        release_ok;
  logic                        evt_filled_r;
  logic                        evt_dropped_r;
  logic                        evt_damaged_r;

  // ---------------------------------------------------------------------------
  // Ring geometry
  // ---------------------------------------------------------------------------
  assign last_slot    = (i_ring_slots == '0) ? '0 : slot_t'(i_ring_slots - count_t'(1));
  assign ring_changed = (i_ring_slots != ring_slots_r);

  // A new ring size restarts both pointers in the cycle it is seen, so that a
  // start in that cycle, such as the first one after reset, is not lost
  assign oldest = ring_changed ? '0 : oldest_r;
  assign newest = ring_changed ? '0 : newest_r;
  assign used = ring_changed ? '0 : used_r;

  function automatic slot_t step(input slot_t ptr, input slot_t last);
    return (ptr >= last) ? '0 : ptr + slot_t'(1);
  endfunction

  // ---------------------------------------------------------------------------
  // Start decision
  // ---------------------------------------------------------------------------
  // The state is read at the registered pointer and at slot 0 and picked
  // afterwards, so the ring size compare does not reach the read select
  assign newest_free  = (slots_r[newest_r].state == SLOT_FREE);
  assign first_free   = (slots_r[0].state == SLOT_FREE);
  assign keep         = (i_ring_slots != '0) && (ring_changed ? first_free : newest_free);
  assign o_start_keep = keep;
  assign o_newest     = newest;
  assign release_ok   = i_release && (used != '0);

  // ---------------------------------------------------------------------------
  // Entry and pointer update
  // ---------------------------------------------------------------------------
  // Each entry applies the rows of the change table to its own state, so no
  // row reads another entry through a slot select. The release of a slot
  // whose outcome arrives in the same cycle sees it as no longer FILLING.
  always_comb begin
    logic marks_hit;
    logic outcome_hit;
    logic release_hit;
    logic start_hit;

    for (int s = 0; s < MAX_SLOTS; s++) begin
      marks_hit = i_marks && (i_marks_slot == slot_t'(s)) &&
          (slots_r[s].state == SLOT_FILLING) && (slots_r[s].acq_num == i_marks_num);
      outcome_hit = i_outcome && (i_outcome_slot == slot_t'(s));
      release_hit = release_ok && (oldest == slot_t'(s));
      start_hit = i_start && keep && (newest == slot_t'(s));

      slots_nxt[s] = slots_r[s];

      // Health marks, only while the record still fills its own slot
      if (marks_hit) begin
        slots_nxt[s].unusable = i_marks_unusable;
        slots_nxt[s].flagged  = i_marks_flagged;
      end

      // Outcome from the writer
      if (outcome_hit) begin
        slots_nxt[s].flags = slots_r[s].flags | i_outcome_flags;
        if (slots_r[s].discard) begin
          slots_nxt[s].state   = SLOT_FREE;
          slots_nxt[s].discard = 1'b0;
        end else if (i_outcome_damaged) begin
          slots_nxt[s].state = SLOT_DAMAGED;
        end else begin
          slots_nxt[s].state = SLOT_FILLED;
        end
      end

      // Release by the sequencer
      if (release_hit) begin
        if ((slots_r[s].state == SLOT_FILLING) && !outcome_hit) begin
          slots_nxt[s].discard = 1'b1;
        end else begin
          slots_nxt[s].state   = SLOT_FREE;
          slots_nxt[s].discard = 1'b0;
        end
      end

      // Kept start
      if (start_hit) begin
        slots_nxt[s].state    = SLOT_FILLING;
        slots_nxt[s].discard  = 1'b0;
        slots_nxt[s].acq_num  = next_num_r;
        slots_nxt[s].rec_len  = i_start_len;
        slots_nxt[s].flags    = '0;
        slots_nxt[s].unusable = 1'b0;
        slots_nxt[s].flagged  = '0;
      end
    end
  end

  always_comb begin
    oldest_nxt = oldest;
    newest_nxt = newest;
    used_nxt   = used;
    if (release_ok) begin
      oldest_nxt = step(oldest, last_slot);
      used_nxt   = used_nxt - count_t'(1);
    end
    if (i_start && keep) begin
      newest_nxt = step(newest, last_slot);
      used_nxt   = used_nxt + count_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < MAX_SLOTS; s++) begin
        slots_r[s] <= '0;
      end
      oldest_r      <= '0;
      newest_r      <= '0;
      used_r        <= '0;
      ring_slots_r  <= '0;
      next_num_r    <= '0;
      evt_filled_r  <= 1'b0;
      evt_dropped_r <= 1'b0;
      evt_damaged_r <= 1'b0;
    end else begin
      slots_r       <= slots_nxt;
      oldest_r      <= oldest_nxt;
      newest_r      <= newest_nxt;
      used_r        <= used_nxt;
      ring_slots_r  <= i_ring_slots;
      next_num_r    <= i_start ? next_num_r + ACQ_NUM_W'(1) : next_num_r;
      evt_filled_r  <= i_outcome && !slots_r[i_outcome_slot].discard && !i_outcome_damaged;
      evt_dropped_r <= i_start && !keep;
      evt_damaged_r <= i_outcome && i_outcome_damaged;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_slots       = slots_r;
  assign o_oldest      = oldest;
  assign o_used_count  = used;
  assign o_next_num    = next_num_r;
  assign o_evt_filled  = evt_filled_r;
  assign o_evt_dropped = evt_dropped_r;
  assign o_evt_damaged = evt_damaged_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Position of a slot counted from the oldest pointer
  function automatic int ring_offset(input int slot, input int first, input int size);
    return (slot >= first) ? slot - first : slot + size - first;
  endfunction

  // $stable takes a packed select of each slot. Verilator cannot take $past
  // of an unpacked array element, and on a net declared inside the generate
  // loop it keeps one sampled copy, that of slot 0, for every slot.
  logic [MAX_SLOTS-1:0][$bits(slot_entry_t)-1:0] slots_packed;

  always_comb begin
    for (int s = 0; s < MAX_SLOTS; s++) begin
      slots_packed[s] = slots_r[s];
    end
  end

  for (genvar s = 0; s < MAX_SLOTS; s++) begin : g_slot_check
    a_ring_used :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!ring_changed && (s < int'(i_ring_slots)) &&
         (ring_offset(
        s, int'(oldest_r), int'(i_ring_slots)
    ) < int'(used_r))) |-> (slots_r[s].state != SLOT_FREE))
    else $error("%m: slot %0d inside the used range is free", s);

    a_discard_filling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slots_r[s].discard |-> (slots_r[s].state == SLOT_FILLING))
    else $error("%m: discard bit on slot %0d that is not filling", s);

    // Ownership, also proved in formal/
    a_ring_outside :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!ring_changed && (s < int'(i_ring_slots)) &&
         (ring_offset(
        s, int'(oldest_r), int'(i_ring_slots)
    ) >= int'(used_r))) |-> (slots_r[s].state == SLOT_FREE) || slots_r[s].discard)
    else $error("%m: slot %0d outside the used range is taken", s);

    a_filled_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (slots_r[s].state == SLOT_FILLED) && !(release_ok && (oldest == slot_t'(s))) |=>
        $stable(
        slots_packed[s]
    ))
    else $error("%m: FILLED slot %0d changed before its release", s);

    a_release_filling :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        release_ok && (oldest == slot_t'(s)) && (slots_r[s].state == SLOT_FILLING) &&
        !(i_outcome && (i_outcome_slot == slot_t'(s))) |=> slots_r[s].discard)
    else $error("%m: slot %0d released while FILLING without its discard bit", s);

    a_discard_not_filled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slots_r[s].discard |=> (slots_r[s].state != SLOT_FILLED))
    else $error("%m: discarded slot %0d became FILLED", s);
  end

  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && keep |-> (slots_r[newest].state == SLOT_FREE))
  else $error("%m: start into slot %0d that is not FREE", newest);

  a_used_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !ring_changed |-> (used_r <= i_ring_slots))
  else $error("%m: used count %0d above the ring size", used_r);

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!ring_changed && (i_ring_slots != '0)) |->
      ((int'(oldest_r) + int'(used_r)) % int'(i_ring_slots) == int'(newest_r)))
  else $error("%m: oldest %0d plus used %0d does not reach newest %0d", oldest_r, used_r, newest_r);

  a_outcome_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_outcome |-> (slots_r[i_outcome_slot].state == SLOT_FILLING))
  else $error("%m: outcome for slot %0d that is not filling", i_outcome_slot);

  a_release_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> (used != '0))
  else $error("%m: release with no used slot");
`endif

endmodule
