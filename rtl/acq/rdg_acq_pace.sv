// =============================================================================
// rdg_acq_pace.sv : spaces record beats for the acquisition writer
// =============================================================================

module rdg_acq_pace
  import rdg_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Record stream from the DDC
    input logic                       i_acq_start,
    input logic       [    LEN_W-1:0] i_acq_len,
    input logic                       i_smp_valid,
    input logic       [          1:0] i_smp_phase,
    input logic       [    LEN_W-1:0] i_smp_index,
    input cplx16_t    [AFE_LANES-1:0] i_smp_data,
    input logic                       i_acq_end,
    input logic                       i_acq_abort,
    input acq_flags_t                 i_acq_flags,
    input logic       [AFE_LANES-1:0] i_ovr_lanes,
    input logic       [          1:0] i_ovr_phase,

    // Record stream to the writer, never two beats in consecutive cycles
    output logic                       o_acq_start,
    output logic       [    LEN_W-1:0] o_acq_len,
    output logic                       o_smp_valid,
    output logic       [          1:0] o_smp_phase,
    output logic       [    LEN_W-1:0] o_smp_index,
    output cplx16_t    [AFE_LANES-1:0] o_smp_data,
    output logic                       o_acq_end,
    output logic                       o_acq_abort,
    output acq_flags_t                 o_acq_flags,
    output logic       [AFE_LANES-1:0] o_ovr_lanes,
    output logic       [          1:0] o_ovr_phase
);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  // The DDC delivers the four phases of one output index in four consecutive
  // cycles and then nothing for twelve. The writer's collection banks take one
  // beat every second cycle, so the beats and the record events behind them
  // pass through a short queue that keeps their order. A record event leaves
  // exactly EVENT_DELAY cycles after it arrives, which is the latency of the
  // last beat of a group, and the overrange pulses take the same delay, so the
  // writer counts every pulse in its own record.
  localparam int DEPTH = 4;
  localparam int EVENT_DELAY = 4;
  localparam int STAMP_W = $clog2(2 * EVENT_DELAY);

  typedef enum logic [1:0] {
    KIND_START = 2'd0,
    KIND_BEAT  = 2'd1,
    KIND_END   = 2'd2,
    KIND_ABORT = 2'd3
  } kind_e;

  typedef struct packed {
    kind_e                   kind;
    logic [STAMP_W-1:0]      stamp;
    logic [LEN_W-1:0]        len;
    logic [1:0]              phase;
    logic [LEN_W-1:0]        index;
    cplx16_t [AFE_LANES-1:0] data;
    acq_flags_t              flags;
  } entry_t;

  entry_t               push_entry;
  logic                 push;
  logic                 pop;
  logic                 beat_last_r;
  logic   [STAMP_W-1:0] now_r;
  logic   [STAMP_W-1:0] due_r;

  always_comb begin
    push_entry       = '0;
    push_entry.stamp = now_r;
    push_entry.len   = i_acq_len;
    push_entry.phase = i_smp_phase;
    push_entry.index = i_smp_index;
    push_entry.data  = i_smp_data;
    push_entry.flags = i_acq_flags;
    if (i_acq_start) begin
      push_entry.kind = KIND_START;
    end else if (i_smp_valid) begin
      push_entry.kind = KIND_BEAT;
    end else if (i_acq_end) begin
      push_entry.kind = KIND_END;
    end else begin
      push_entry.kind = KIND_ABORT;
    end
  end

  assign push = i_acq_start || i_smp_valid || i_acq_end || i_acq_abort;

  // Cycle stamp of a push, and the stamp of the events due in this cycle,
  // which runs EVENT_DELAY behind so that the release is a plain compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
      due_r <= STAMP_W'(-EVENT_DELAY);
    end else begin
      now_r <= now_r + STAMP_W'(1);
      due_r <= due_r + STAMP_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  // The entries shift toward entry 0 on a pop, so the head is always a
  // register and the writer and the health squarers see no read select. An
  // entry pushed into an empty queue is the head in the next cycle, as in a
  // plain queue.
  localparam int COUNT_W = $clog2(DEPTH + 1);

  entry_t               entry_r    [DEPTH];
  logic   [COUNT_W-1:0] count_r;
  logic   [COUNT_W-1:0] push_place;
  entry_t               head;

  assign head       = entry_r[0];
  assign push_place = count_r - COUNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= push_place + COUNT_W'(push);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      for (int e = 0; e < DEPTH - 1; e++) begin
        entry_r[e] <= entry_r[e+1];
      end
    end
    for (int e = 0; e < DEPTH; e++) begin
      if (push && (push_place == COUNT_W'(e))) begin
        entry_r[e] <= push_entry;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pacing
  // ---------------------------------------------------------------------------
  logic head_due;

  assign head_due = (head.kind == KIND_BEAT) ? !beat_last_r : (head.stamp == due_r);
  assign pop      = (count_r != '0) && head_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_last_r <= 1'b0;
    end else begin
      beat_last_r <= o_smp_valid;
    end
  end

  assign o_acq_start = pop && (head.kind == KIND_START);
  assign o_acq_len   = head.len;
  assign o_smp_valid = pop && (head.kind == KIND_BEAT);
  assign o_smp_phase = head.phase;
  assign o_smp_index = head.index;
  assign o_smp_data  = head.data;
  assign o_acq_end   = pop && (head.kind == KIND_END);
  assign o_acq_abort = pop && (head.kind == KIND_ABORT);
  assign o_acq_flags = head.flags;

  // ---------------------------------------------------------------------------
  // Overrange pulses
  // ---------------------------------------------------------------------------
  logic [AFE_LANES-1:0] ovr_lanes_r[1:EVENT_DELAY];
  logic [          1:0] ovr_phase_r[1:EVENT_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 1; k <= EVENT_DELAY; k++) begin
        ovr_lanes_r[k] <= '0;
        ovr_phase_r[k] <= '0;
      end
    end else begin
      ovr_lanes_r[1] <= i_ovr_lanes;
      ovr_phase_r[1] <= i_ovr_phase;
      for (int k = 2; k <= EVENT_DELAY; k++) begin
        ovr_lanes_r[k] <= ovr_lanes_r[k-1];
        ovr_phase_r[k] <= ovr_phase_r[k-1];
      end
    end
  end

  assign o_ovr_lanes = ovr_lanes_r[EVENT_DELAY];
  assign o_ovr_phase = ovr_phase_r[EVENT_DELAY];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_acq_start, i_smp_valid, i_acq_end, i_acq_abort}
  ))
  else $error("%m: two record events in one cycle");

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (push && !pop) |-> (count_r < COUNT_W'(DEPTH)))
  else $error("%m: more than %0d record events waiting", DEPTH);

  a_beats_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_smp_valid |=> !o_smp_valid)
  else $error("%m: beats in consecutive cycles");

  a_due_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      STAMP_W'(now_r - due_r) == STAMP_W'(EVENT_DELAY))
  else $error("%m: release stamp out of step");

  // Only entries below the reset-cleared count are checked, so the stamps of
  // empty entries, which have no reset, never fire
  for (genvar e = 0; e < DEPTH; e++) begin : g_event_due
    a_event_on_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (COUNT_W'(e) < count_r) && (entry_r[e].kind != KIND_BEAT) |->
        (STAMP_W'(now_r - entry_r[e].stamp) < STAMP_W'(EVENT_DELAY)) ||
        ((e == 0) && (entry_r[e].stamp == due_r)))
    else $error("%m: record event held behind a beat past its delay");
  end

endmodule
