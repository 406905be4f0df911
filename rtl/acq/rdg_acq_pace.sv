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

    // Record stream to the writer, never two beats in consecutive cycles
    output logic                       o_acq_start,
    output logic       [    LEN_W-1:0] o_acq_len,
    output logic                       o_smp_valid,
    output logic       [          1:0] o_smp_phase,
    output logic       [    LEN_W-1:0] o_smp_index,
    output cplx16_t    [AFE_LANES-1:0] o_smp_data,
    output logic                       o_acq_end,
    output logic                       o_acq_abort,
    output acq_flags_t                 o_acq_flags
);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  // The DDC delivers the four phases of one output index in four consecutive
  // cycles and then nothing for twelve. The writer's collection banks take one
  // beat every second cycle, so the beats and the record events behind them
  // pass through a short queue that keeps their order.
  localparam int DEPTH = 4;

  typedef enum logic [1:0] {
    KIND_START = 2'd0,
    KIND_BEAT  = 2'd1,
    KIND_END   = 2'd2,
    KIND_ABORT = 2'd3
  } kind_e;

  typedef struct packed {
    kind_e                   kind;
    logic [LEN_W-1:0]        len;
    logic [1:0]              phase;
    logic [LEN_W-1:0]        index;
    cplx16_t [AFE_LANES-1:0] data;
    acq_flags_t              flags;
  } entry_t;

  entry_t push_entry;
  logic   push;
  logic   pop;
  logic   beat_last_r;

  always_comb begin
    push_entry       = '0;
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
  assign pop = (count_r != '0) && !(beat_last_r && (head.kind == KIND_BEAT));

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

endmodule
