// =============================================================================
// rdg_slot_table_fv.sv : slot ownership harness for the slot table
// =============================================================================

module rdg_slot_table_fv
  import rdg_pkg::*;
#(
    parameter int RING_MAX = 4
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic       [     SLOT_W:0] i_ring_slots,
    input logic                       i_start,
    input logic       [    LEN_W-1:0] i_start_len,
    input logic                       i_outcome,
    input logic       [   SLOT_W-1:0] i_outcome_slot,
    input logic                       i_outcome_damaged,
    input acq_flags_t                 i_outcome_flags,
    input logic                       i_marks,
    input logic       [   SLOT_W-1:0] i_marks_slot,
    input logic       [ACQ_NUM_W-1:0] i_marks_num,
    input logic                       i_marks_unusable,
    input logic       [   NUM_CH-1:0] i_marks_flagged,
    input logic                       i_release,
    input logic                       i_pair
);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SLOT_W:0] count_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                        start_keep;
  slot_t                       newest;
  slot_entry_t                 slots       [MAX_SLOTS];
  slot_t                       oldest;
  count_t                      used_count;
  logic        [ACQ_NUM_W-1:0] next_num;
  logic                        evt_filled;
  logic                        evt_dropped;
  logic                        evt_damaged;

  rdg_slot_table u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ring_slots     (i_ring_slots),
      .i_start          (i_start),
      .i_start_len      (i_start_len),
      .o_start_keep     (start_keep),
      .o_newest         (newest),
      .i_outcome        (i_outcome),
      .i_outcome_slot   (i_outcome_slot),
      .i_outcome_damaged(i_outcome_damaged),
      .i_outcome_flags  (i_outcome_flags),
      .i_marks          (i_marks),
      .i_marks_slot     (i_marks_slot),
      .i_marks_num      (i_marks_num),
      .i_marks_unusable (i_marks_unusable),
      .i_marks_flagged  (i_marks_flagged),
      .o_slots          (slots),
      .o_oldest         (oldest),
      .o_used_count     (used_count),
      .o_next_num       (next_num),
      .i_release        (i_release),
      .o_evt_filled     (evt_filled),
      .o_evt_dropped    (evt_dropped),
      .o_evt_damaged    (evt_damaged)
  );

  // ---------------------------------------------------------------------------
  // Ring size, chosen in reset and held
  // ---------------------------------------------------------------------------
  count_t ring_r;
  logic   ring_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_r      <= i_ring_slots;
      ring_seen_r <= 1'b0;
    end else begin
      ring_seen_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Job pairing, as the sequencer takes the oldest slot
  // ---------------------------------------------------------------------------
  // A job pairs with the oldest used slot once it is FILLED and holds it until
  // its release, which is then the release of the oldest slot
  logic        release_ok;
  logic        start_kept;
  logic        pair;
  logic        paired_r;
  slot_t       paired_slot_r;
  slot_entry_t paired_entry_r;

  assign release_ok = i_release && (used_count != '0);
  assign start_kept = i_start && start_keep;
  assign pair = i_pair && !paired_r && (used_count != '0) && (slots[oldest].state == SLOT_FILLED);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      paired_r <= 1'b0;
    end else if (pair && !release_ok) begin
      paired_r       <= 1'b1;
      paired_slot_r  <= oldest;
      paired_entry_r <= slots[oldest];
    end else if (release_ok) begin
      paired_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Slots released while FILLING
  // ---------------------------------------------------------------------------
  logic [MAX_SLOTS-1:0] dropped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dropped_r <= '0;
    end else begin
      for (int s = 0; s < MAX_SLOTS; s++) begin
        if (release_ok && (oldest == slot_t'(s)) && (slots[s].state == SLOT_FILLING) &&
            !(i_outcome && (i_outcome_slot == slot_t'(s)))) begin
          dropped_r[s] <= 1'b1;
        end else if (slots[s].state == SLOT_FREE) begin
          dropped_r[s] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ring positions
  // ---------------------------------------------------------------------------
  // offset[s] is the place of slot s counted from the oldest pointer
  count_t offset       [MAX_SLOTS];
  count_t newest_place;

  always_comb begin
    for (int s = 0; s < MAX_SLOTS; s++) begin
      offset[s] = (slot_t'(s) >= oldest) ? count_t'(slot_t'(s) - oldest) :
          count_t'(s) + ring_r - count_t'(oldest);
    end
    newest_place = count_t'(oldest) + used_count;
    if (newest_place >= ring_r) begin
      newest_place = newest_place - ring_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    m_reset : assume (i_rst_n == started_r);
    if (i_rst_n) begin
      // Writer and sequencer, as their own assertions require
      m_ring :
      assume ((i_ring_slots == ring_r) && (ring_r != '0) && (ring_r <= count_t'(RING_MAX)));
      m_outcome : assume (!i_outcome || (slots[i_outcome_slot].state == SLOT_FILLING));
      m_release : assume (!i_release || (used_count != '0));

      a_start_free : assert (!start_kept || (slots[newest].state == SLOT_FREE));
      a_paired :
      assert (!paired_r || ((oldest == paired_slot_r) &&
          (slots[paired_slot_r] == paired_entry_r) &&
          (paired_entry_r.state == SLOT_FILLED)));
      a_used_bound : assert (used_count <= ring_r);
      a_pointers : assert (count_t'(newest) == newest_place);
      a_oldest_range : assert (count_t'(oldest) < ring_r);
      // The table has taken the ring size since the first cycle
      a_ring_taken : assert (!ring_seen_r || (u_dut.ring_slots_r == ring_r));
      c_paired : cover (paired_r && release_ok);
    end
  end

  for (genvar s = 0; s < MAX_SLOTS; s++) begin : g_slot
    always_comb begin
      if (i_rst_n) begin
        // The discard bit is what keeps a dropped slot from becoming FILLED
        a_dropped : assert (!dropped_r[s] || (slots[s].state != SLOT_FILLED));
        a_dropped_discard :
        assert (!dropped_r[s] || slots[s].discard || (slots[s].state == SLOT_FREE));
        a_discard : assert (!slots[s].discard || (slots[s].state == SLOT_FILLING));
        // Slots inside the used range are taken and kept, and those outside
        // are FREE or FILLING with a pending discard
        a_in_range :
        assert ((count_t'(s) >= ring_r) || ((offset[s] < used_count) ?
            ((slots[s].state != SLOT_FREE) && !slots[s].discard) :
            ((slots[s].state == SLOT_FREE) || slots[s].discard)));
        a_outside : assert ((count_t'(s) < ring_r) || (slots[s].state == SLOT_FREE));
        if (s < RING_MAX) begin
          c_dropped : cover (dropped_r[s] && (slots[s].state == SLOT_FREE));
        end
      end
    end
  end

endmodule
