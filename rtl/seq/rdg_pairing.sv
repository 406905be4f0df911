// =============================================================================
// rdg_pairing.sv : search of the raw-record ring for a job's record
// =============================================================================

module rdg_pairing
  import rdg_pkg::*;
  import rdg_seq_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Job
    input  logic                         i_start,
    input  logic                         i_cancel,
    input  logic         [ACQ_NUM_W-1:0] i_acq_num,
    input  logic         [    LEN_W-1:0] i_rec_len,
    input  logic         [   NUM_CH-1:0] i_ch_mask,
    output logic                         o_busy,
    output logic                         o_done,
    output status_code_e                 o_code,
    output logic         [   SLOT_W-1:0] o_slot,
    output logic         [   NUM_CH-1:0] o_flagged,
    // Slot table
    input  slot_entry_t                  i_slots     [MAX_SLOTS],
    input  logic         [   SLOT_W-1:0] i_oldest,
    input  logic         [     SLOT_W:0] i_used_count,
    input  logic         [ACQ_NUM_W-1:0] i_next_num,
    output logic                         o_release,
    output logic                         o_stale
);

  typedef enum logic [1:0] {
    PAIR_IDLE,
    PAIR_LOOK,
    PAIR_DECIDE
  } pair_state_e;

  pair_state_e               state_r;
  pair_state_e               state_nxt;
  slot_state_e               entry_state_r;
  logic                      entry_older_r;
  logic                      entry_match_r;
  logic                      entry_len_bad_r;
  logic                      entry_unusable_r;
  logic         [NUM_CH-1:0] entry_flagged_r;
  logic         [NUM_CH-1:0] good;
  logic                      few_good_r;
  logic         [NUM_CH-1:0] flagged_r;
  logic         [SLOT_W-1:0] oldest_r;
  logic                      ring_empty_r;
  logic                      job_older_r;
  logic                      release_nxt;
  logic                      stale_nxt;
  logic                      done_nxt;
  status_code_e              code_nxt;
  logic                      done_r;
  status_code_e              code_r;
  logic         [SLOT_W-1:0] slot_r;

  // ---------------------------------------------------------------------------
  // Snapshot of the oldest slot
  // ---------------------------------------------------------------------------
  // The slot table registers a release at the end of the cycle, so a snapshot
  // taken in the next cycle already shows the slot that follows. The compares
  // with the job are made here, because the release they decide goes on to
  // the slot table in the same cycle.

  // Channel health leaves the job fewer than two good channels when at most
  // one bit of the mask survives its flags
  assign good = i_ch_mask & ~i_slots[i_oldest].flagged;

  always_ff @(posedge i_clk) begin
    if (state_r == PAIR_LOOK) begin
      entry_state_r    <= i_slots[i_oldest].state;
      entry_older_r    <= acq_older(i_slots[i_oldest].acq_num, i_acq_num);
      entry_match_r    <= (i_slots[i_oldest].acq_num == i_acq_num);
      entry_len_bad_r  <= (i_slots[i_oldest].rec_len != i_rec_len);
      entry_unusable_r <= i_slots[i_oldest].unusable;
      entry_flagged_r  <= i_slots[i_oldest].flagged;
      few_good_r       <= !two_or_more(good);
      oldest_r         <= i_oldest;
      ring_empty_r     <= (i_used_count == '0);
      job_older_r      <= acq_older(i_acq_num, i_next_num);
    end
  end

  // ---------------------------------------------------------------------------
  // Pairing rules
  // ---------------------------------------------------------------------------

  always_comb begin
    state_nxt   = state_r;
    release_nxt = 1'b0;
    stale_nxt   = 1'b0;
    done_nxt    = 1'b0;
    code_nxt    = ST_DONE;

    unique case (state_r)
      PAIR_IDLE: begin
        if (i_start) state_nxt = PAIR_LOOK;
      end

      PAIR_LOOK: begin
        state_nxt = PAIR_DECIDE;
      end

      PAIR_DECIDE: begin
        state_nxt = PAIR_LOOK;
        if (ring_empty_r) begin
          // Taken and dropped numbers both advance the counter
          if (job_older_r) begin
            done_nxt = 1'b1;
            code_nxt = ST_ERR_NO_RECORD;
          end
        end else if (entry_older_r) begin
          release_nxt = 1'b1;
          stale_nxt   = 1'b1;
        end else if (entry_match_r) begin
          unique case (entry_state_r)
            SLOT_DAMAGED: begin
              release_nxt = 1'b1;
              done_nxt    = 1'b1;
              code_nxt    = ST_ERR_DAMAGED;
            end
            SLOT_FILLED: begin
              done_nxt = 1'b1;
              if (entry_len_bad_r) begin
                release_nxt = 1'b1;
                code_nxt    = ST_ERR_REC_LEN;
              end else if (entry_unusable_r || few_good_r) begin
                release_nxt = 1'b1;
                code_nxt    = ST_ERR_UNUSABLE;
              end
            end
            default: ;
          endcase
        end else begin
          done_nxt = 1'b1;
          code_nxt = ST_ERR_NO_RECORD;
        end
        if (done_nxt) begin
          state_nxt = PAIR_IDLE;
        end
      end

      default: state_nxt = PAIR_IDLE;
    endcase

    if (i_cancel) begin
      state_nxt   = PAIR_IDLE;
      release_nxt = 1'b0;
      stale_nxt   = 1'b0;
      done_nxt    = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= PAIR_IDLE;
      done_r <= 1'b0;
      code_r <= ST_DONE;
      slot_r <= '0;
      flagged_r <= '0;
    end else begin
      state_r <= state_nxt;
      done_r  <= done_nxt;
      if (done_nxt) begin
        code_r <= code_nxt;
        slot_r <= oldest_r;
        flagged_r <= entry_flagged_r;
      end
    end
  end

  // The release is combinational so that the table moves its oldest pointer
  // before the next snapshot.
  assign o_release = release_nxt;
  assign o_stale   = stale_nxt;
  assign o_busy    = (state_r != PAIR_IDLE) || done_r;
  assign o_done    = done_r;
  assign o_code    = code_r;
  assign o_slot    = slot_r;
  assign o_flagged = flagged_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == PAIR_IDLE))
  else $error("%m: pairing started while a search runs");

  a_release_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release |-> (i_used_count != '0))
  else $error("%m: release with an empty ring");

  a_release_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release |-> (i_oldest == oldest_r))
  else $error("%m: release of slot %0d that is not the snapshot %0d", i_oldest, oldest_r);

endmodule
