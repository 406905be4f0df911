// =============================================================================
// rdg_dma_rob_fv.sv : oracle harness for the read reorder buffer
// =============================================================================

module rdg_dma_rob_fv
  import rdg_pkg::*;
  import rdg_dma_pkg::*;
#(
    parameter int DRAIN_GAP = 2
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_alloc_req,
    input  logic                    i_pick,
    input  logic                    i_discard,
    input  logic                    i_r_go,
    input  logic [    RD_IDX_W-1:0] i_r_pick,
    input  logic [  AXI_DATA_W-1:0] i_r_data,
    input  logic [             1:0] i_r_resp,
    input  logic                    i_drain_req,
    input  logic [BURST_BEAT_W-1:0] i_oracle_beat,
    input  logic [  AXI_DATA_W-1:0] i_oracle_data,
    output logic                    o_r_hit,
    output logic                    o_oracle_out
);

  localparam int WORDS = AXI_DATA_W / 32;
  localparam int COUNT_W = ROB_SLOT_W + 2;
  // Once the oracle burst and every burst ahead of it have arrived, at most
  // every beat of the eight slots is drained up to the end of the oracle
  // burst, one for each drain request, and one request can find the head slot
  // not yet marked filled
  localparam int DRAIN_LIMIT = DRAIN_GAP * (ROB_SLOTS * BURST_BEATS + 1) + 2;
  localparam int WAIT_W = $clog2(DRAIN_LIMIT + 2);
  // Cycles from a discard with every burst returned to an empty buffer
  localparam int EMPTY_LIMIT = 2;

  typedef logic [BURST_BEAT_W-1:0] beat_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef enum logic [1:0] {
    ORACLE_WAIT,
    ORACLE_IN,
    ORACLE_OUT,
    ORACLE_DROPPED
  } oracle_e;

  // ---------------------------------------------------------------------------
  // Oracle, chosen in reset and held
  // ---------------------------------------------------------------------------
  beat_t                  oracle_beat_r;
  logic  [AXI_DATA_W-1:0] oracle_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oracle_beat_r <= i_oracle_beat;
      oracle_data_r <= i_oracle_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Bursts issued on the IDs in turn, as the read walk does
  // ---------------------------------------------------------------------------
  // The oracle burst is the first one issued while i_pick is high. Nothing is
  // issued while the discard is high.
  logic                   alloc_ready;
  logic                   alloc;
  logic    [ROB_SLOT_W:0] alloc_count_r;
  logic    [RD_IDX_W-1:0] alloc_id_r;
  oracle_e                state_r;
  logic                   pick;

  assign alloc = i_alloc_req && alloc_ready && !i_discard;
  assign pick  = alloc && i_pick && (state_r == ORACLE_WAIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_id_r <= '0;
    end else if (alloc) begin
      alloc_id_r <= (alloc_id_r == RD_IDX_W'(RD_DMA_IDS - 1)) ? '0 : alloc_id_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Memory: in order per ID, any order across IDs, beats may interleave
  // ---------------------------------------------------------------------------
  // Each queued burst carries whether it is the oracle and whether it was
  // issued ahead of it. Every beat carries a free response, and env_resp_r
  // holds the first error response of the burst at the head of each ID.
  logic         env_oracle_r [RD_DMA_IDS] [TAG_DEPTH];
  logic         env_ahead_r  [RD_DMA_IDS] [TAG_DEPTH];
  logic   [3:0] env_ptr_r    [RD_DMA_IDS] [TAG_DEPTH];
  logic         env_wr_r     [RD_DMA_IDS];
  logic         env_rd_r     [RD_DMA_IDS];
  logic   [1:0] env_count_r  [RD_DMA_IDS];
  beat_t        env_beat_r   [RD_DMA_IDS];
  logic   [1:0] env_resp_r   [RD_DMA_IDS];
  logic         r_valid;
  axi_r_t       r;
  beat_t        r_beat;
  logic         r_oracle;
  logic         r_ahead;
  logic         r_hit;
  logic         r_exact;
  logic         r_bad;
  logic   [1:0] r_first_resp;
  logic         env_idle;

  assign r_valid = i_r_go && (i_r_pick < RD_IDX_W'(RD_DMA_IDS)) && (env_count_r[i_r_pick] != '0);
  assign r_oracle = env_oracle_r[i_r_pick][env_rd_r[i_r_pick]];
  assign r_ahead = env_ahead_r[i_r_pick][env_rd_r[i_r_pick]];
  assign r_beat = env_beat_r[i_r_pick];
  assign r_hit = r_oracle && (r_beat == oracle_beat_r);
  assign r.id = RD_ID_DMA_BASE + AXI_ID_W'(i_r_pick);
  assign r.data = i_r_data;
  assign r.resp = i_r_resp;
  assign r.last = (r_beat == beat_t'(BURST_BEATS - 1));
  assign r_bad = (r.resp != AXI_RESP_OKAY);
  assign r_first_resp = (env_resp_r[i_r_pick] != AXI_RESP_OKAY) ? env_resp_r[i_r_pick] : r.resp;

  always_comb begin
    env_idle = 1'b1;
    for (int i = 0; i < RD_DMA_IDS; i++) begin
      if (env_count_r[i] != '0) env_idle = 1'b0;
    end
  end

  // The oracle beat carries the datum, and every word of every other beat
  // differs from the word of the datum in its place
  always_comb begin
    r_exact = 1'b1;
    for (int w = 0; w < WORDS; w++) begin
      if (r_hit != (i_r_data[w*32+:32] == oracle_data_r[w*32+:32])) r_exact = 1'b0;
    end
  end

  for (genvar i = 0; i < RD_DMA_IDS; i++) begin : g_env
    logic push;
    logic beat;
    logic pop;

    assign push = alloc && (alloc_id_r == RD_IDX_W'(i));
    assign beat = r_valid && (i_r_pick == RD_IDX_W'(i));
    assign pop  = beat && r.last;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        env_wr_r[i]    <= 1'b0;
        env_rd_r[i]    <= 1'b0;
        env_count_r[i] <= '0;
        env_beat_r[i]  <= '0;
        env_resp_r[i]  <= AXI_RESP_OKAY;
        for (int t = 0; t < TAG_DEPTH; t++) begin
          env_oracle_r[i][t] <= 1'b0;
          env_ahead_r[i][t]  <= 1'b0;
        end
      end else begin
        // Bursts queued when the oracle is picked are ahead of it
        if (pick) begin
          for (int t = 0; t < TAG_DEPTH; t++) begin
            env_ahead_r[i][t] <= (env_count_r[i] != '0) &&
                ((t == int'(env_rd_r[i])) || (env_count_r[i] == 2'd2));
          end
        end
        if (push) begin
          env_oracle_r[i][env_wr_r[i]] <= pick;
          env_ptr_r[i][env_wr_r[i]]    <= alloc_count_r;
          env_ahead_r[i][env_wr_r[i]]  <= 1'b0;
          env_wr_r[i]                  <= !env_wr_r[i];
        end
        if (pop) begin
          env_oracle_r[i][env_rd_r[i]] <= 1'b0;
          env_ahead_r[i][env_rd_r[i]]  <= 1'b0;
          env_rd_r[i]                  <= !env_rd_r[i];
        end
        env_count_r[i] <= env_count_r[i] + 2'(push) - 2'(pop);
        if (beat) begin
          env_beat_r[i] <= env_beat_r[i] + 1'b1;
          env_resp_r[i] <= pop ? AXI_RESP_OKAY : r_first_resp;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                  drain_avail;
  logic                  drain;
  logic                  beat_valid;
  logic [AXI_DATA_W-1:0] beat_data;
  logic                  empty;
  logic                  err;
  logic [           1:0] err_resp;

  assign drain = i_drain_req && drain_avail;

  rdg_dma_rob u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_discard    (i_discard),
      .o_alloc_ready(alloc_ready),
      .i_alloc      (alloc),
      .i_alloc_id   (alloc_id_r),
      .i_r_valid    (r_valid),
      .i_r          (r),
      .o_drain_avail(drain_avail),
      .i_drain      (drain),
      .o_beat_valid (beat_valid),
      .o_beat_data  (beat_data),
      .o_empty      (empty),
      .o_err        (err),
      .o_err_resp   (err_resp)
  );

  // ---------------------------------------------------------------------------
  // Drained beats in issue order
  // ---------------------------------------------------------------------------
  // outstanding_r counts bursts issued since the last discard and not yet
  // drained, ahead_r those of them issued before the oracle, and missing_r
  // those of the oracle and the bursts ahead of it that have not fully
  // arrived. A discard drops every burst issued before it, so the counts and
  // the beat place restart from zero. The oracle burst is dropped when a
  // discard comes before its last beat is drained.
  beat_t  out_beat_r;
  count_t outstanding_r;
  count_t ahead_r;
  count_t missing_r;
  logic   oracle_failed_r;
  logic   failed_before_r;
  logic   out_burst_end;
  logic   out_oracle_end;
  logic   out_hit;
  logic   out_exact;
  logic   out_none;

  assign out_burst_end = beat_valid && (out_beat_r == beat_t'(BURST_BEATS - 1));
  assign out_oracle_end = out_burst_end && (state_r == ORACLE_IN) && (ahead_r == '0);
  assign out_hit = (state_r == ORACLE_IN) && (ahead_r == '0) && (out_beat_r == oracle_beat_r) &&
      !oracle_failed_r;

  always_comb begin
    out_exact = 1'b1;
    out_none  = 1'b1;
    for (int w = 0; w < WORDS; w++) begin
      if (out_hit != (beat_data[w*32+:32] == oracle_data_r[w*32+:32])) out_exact = 1'b0;
      if (beat_data[w*32+:32] == oracle_data_r[w*32+:32]) out_none = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_beat_r      <= '0;
      outstanding_r   <= '0;
      ahead_r         <= '0;
      missing_r       <= '0;
      oracle_failed_r <= 1'b0;
      failed_before_r <= 1'b0;
      state_r         <= ORACLE_WAIT;
    end else begin
      if (beat_valid) begin
        out_beat_r <= out_beat_r + 1'b1;
      end
      outstanding_r <= outstanding_r + count_t'(alloc) - count_t'(out_burst_end);
      if (pick) begin
        ahead_r <= outstanding_r - count_t'(out_burst_end);
        state_r <= ORACLE_IN;
      end else if (out_burst_end && (ahead_r != '0)) begin
        ahead_r <= ahead_r - 1'b1;
      end else if (out_oracle_end) begin
        state_r <= ORACLE_OUT;
      end
      if (i_discard) begin
        out_beat_r    <= '0;
        outstanding_r <= '0;
        ahead_r       <= '0;
        if ((state_r == ORACLE_IN) && !out_oracle_end) begin
          state_r <= ORACLE_DROPPED;
        end
      end
      if (pick) begin
        missing_r <= count_t'(1) + ahead_missing(r_valid && r.last);
      end else if (r_valid && r.last && (r_ahead || r_oracle) && (missing_r != '0)) begin
        missing_r <= missing_r - 1'b1;
      end
      if (r_valid && r_oracle && r_bad) begin
        oracle_failed_r <= 1'b1;
      end
      // An error since the last discard on the oracle burst or a burst issued
      // before it, which holds the drain ahead of the oracle beat
      if (i_discard) begin
        failed_before_r <= 1'b0;
      end else if (r_valid && r_bad && ((state_r == ORACLE_WAIT) || r_ahead || r_oracle)) begin
        failed_before_r <= 1'b1;
      end
    end
  end

  // Bursts ahead of the oracle that have not arrived when it is picked
  function automatic count_t ahead_missing(input logic arriving);
    count_t total;
    total = '0;
    for (int i = 0; i < RD_DMA_IDS; i++) begin
      total = total + count_t'(env_count_r[i]);
    end
    return total - count_t'(arriving);
  endfunction

  assign o_r_hit      = r_hit;
  assign o_oracle_out = beat_valid && out_hit;

  // ---------------------------------------------------------------------------
  // Error reports
  // ---------------------------------------------------------------------------
  // A burst whose beats carried an error response is reported two cycles
  // after its last beat, with the first error response of the burst
  logic       report_stage_r;
  logic [1:0] report_stage_resp_r;
  logic       report_r;
  logic [1:0] report_resp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_stage_r <= 1'b0;
      report_r       <= 1'b0;
    end else begin
      report_stage_r      <= r_valid && r.last && (r_first_resp != AXI_RESP_OKAY);
      report_stage_resp_r <= r_first_resp;
      report_r            <= report_stage_r;
      report_resp_r       <= report_stage_resp_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  logic [WAIT_W-1:0] drain_gap_r;
  logic [WAIT_W-1:0] wait_r;
  logic              arrived;
  logic [       1:0] empty_wait_r;
  logic              empty_waits;
  logic              discard_r;
  logic              empty_r;

  assign arrived     = (state_r == ORACLE_IN) && (missing_r == '0) && !failed_before_r;
  assign empty_waits = i_discard && env_idle && !empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_gap_r  <= '0;
      wait_r       <= '0;
      empty_wait_r <= '0;
      discard_r    <= 1'b0;
      empty_r      <= 1'b1;
    end else begin
      drain_gap_r <= i_drain_req ? '0 : drain_gap_r + 1'b1;
      if (!arrived) begin
        wait_r <= '0;
      end else if (wait_r != '1) begin
        wait_r <= wait_r + 1'b1;
      end
      if (!empty_waits) begin
        empty_wait_r <= '0;
      end else if (empty_wait_r != '1) begin
        empty_wait_r <= empty_wait_r + 1'b1;
      end
      discard_r <= i_discard;
      empty_r   <= empty;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The oracle beat arrives once with the datum, and every other beat differs
  // from it in every word. It must be drained at its place in issue order and
  // nowhere else, unless its burst carried an error response or was issued
  // before a discard, and then never. The proofs give every other beat the
  // complement of the datum, which stands for any other value because the
  // unit never looks at data.
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // The macro models track the words of the datum
  for (genvar w = 0; w < WORDS; w++) begin : g_link
    always_comb begin
      m_datum :
      assume (u_dut.u_ram.g_macro.g_row[0].g_column[w].u_macro.g_256x32.u_macro.u_core.oracle_data ==
          oracle_data_r[w*32+:32]);
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for the induction
  // ---------------------------------------------------------------------------
  typedef logic [ROB_SLOT_W:0] ptr_t;
  typedef logic [ROB_SLOT_W+BURST_BEAT_W:0] beat_ptr_t;

  ptr_t                       oracle_ptr_r;
  beat_ptr_t                  out_ptr_r;
  logic                       oracle_live_r;
  logic                       hit_stage_r;
  logic                       hit_hold_r;
  logic                       beat_in_r;
  logic                       word_held     [    WORDS];
  logic      [           7:0] word_held_addr[    WORDS];
  logic      [AXI_DATA_W-1:0] beat_expect;
  logic      [ROB_SLOT_W-1:0] oracle_slot;
  ptr_t                       occupancy;
  logic      [           3:0] slot_owners   [ROB_SLOTS];
  logic      [           3:0] missing_count;
  logic                       holds;
  logic                       stale;

  for (genvar w = 0; w < WORDS; w++) begin : g_word_state
    assign word_held[w] =
        u_dut.u_ram.g_macro.g_row[0].g_column[w].u_macro.g_256x32.u_macro.u_core.held_r;
    assign word_held_addr[w] =
        u_dut.u_ram.g_macro.g_row[0].g_column[w].u_macro.g_256x32.u_macro.u_core.held_addr_r;
  end

  // The oracle burst holds its slot in the unit while the oracle is in, and
  // after a discard until the unit frees every slot
  assign holds = (state_r == ORACLE_IN) || ((state_r == ORACLE_DROPPED) && oracle_live_r);
  assign stale = (state_r == ORACLE_OUT) || ((state_r == ORACLE_DROPPED) && !oracle_live_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_count_r <= '0;
      out_ptr_r     <= '0;
      oracle_live_r <= 1'b0;
      hit_stage_r   <= 1'b0;
      hit_hold_r    <= 1'b0;
      beat_in_r     <= 1'b0;
    end else begin
      alloc_count_r <= alloc_count_r + ptr_t'(alloc);
      if (u_dut.drop_all) begin
        out_ptr_r <= {alloc_count_r, beat_t'(0)};
      end else begin
        out_ptr_r <= out_ptr_r + beat_ptr_t'(beat_valid);
      end
      if (pick) begin
        oracle_live_r <= 1'b1;
      end else if (u_dut.drop_all || out_oracle_end) begin
        oracle_live_r <= 1'b0;
      end
      hit_stage_r <= r_valid && r_hit;
      hit_hold_r  <= hit_stage_r;
      if (r_valid && r_hit) begin
        beat_in_r <= 1'b1;
      end
    end
    if (pick) begin
      oracle_ptr_r <= alloc_count_r;
    end
  end

  // Queued oracle bursts, and whether the one at the head of its queue has
  // passed the oracle beat
  logic [1:0] oracle_entries;
  logic       oracle_at_head_past;
  logic       oracle_head_failed;
  logic       reuse_past;
  logic       hold_rewrites;

  assign hold_rewrites = u_dut.u_ram.g_macro.wr_valid_r &&
      (u_dut.u_ram.g_macro.wr_addr_r == {oracle_slot, oracle_beat_r});

  always_comb begin
    oracle_entries      = '0;
    oracle_at_head_past = 1'b0;
    oracle_head_failed  = 1'b0;
    reuse_past          = 1'b0;
    for (int i = 0; i < RD_DMA_IDS; i++) begin
      for (int k = 0; k < TAG_DEPTH; k++) begin
        if (((env_count_r[i] == 2'd2) || ((env_count_r[i] == 2'd1) && (k == int'(env_rd_r[i])))) &&
            env_oracle_r[i][k]) begin
          oracle_entries = oracle_entries + 2'd1;
          if ((k == int'(env_rd_r[i])) && (env_beat_r[i] > oracle_beat_r)) begin
            oracle_at_head_past = 1'b1;
          end
          if ((k == int'(env_rd_r[i])) && (env_resp_r[i] != AXI_RESP_OKAY)) begin
            oracle_head_failed = 1'b1;
          end
        end
      end
      // A burst of the slot that has written past the word, counting a write
      // still in the holding register as not yet done
      if ((u_dut.tag_count_r[i] != '0) &&
          (u_dut.tag_q_r[i][u_dut.tag_rd_r[i]] == oracle_slot) &&
          (u_dut.beat_r[i] > oracle_beat_r) &&
          !((u_dut.beat_r[i] == oracle_beat_r + 1'b1) && hold_rewrites)) begin
        reuse_past = 1'b1;
      end
    end
  end

  logic fill_pending;

  // The last beat of a burst up to the oracle one is in the read data stage,
  // so its slot is not yet marked filled
  logic [ROB_SLOT_W-1:0] stage_place;
  logic [ROB_SLOT_W-1:0] oracle_place;

  assign stage_place = u_dut.wr_tag - u_dut.drain_ptr_r[ROB_SLOT_W-1:0];
  assign oracle_place = oracle_slot - u_dut.drain_ptr_r[ROB_SLOT_W-1:0];
  assign fill_pending = u_dut.r_valid_r && (u_dut.wr_beat == beat_t'(BURST_BEATS - 1)) &&
      (stage_place <= oracle_place);

  logic oracle_reserved;

  assign oracle_reserved = (ptr_t'(oracle_ptr_r - u_dut.drain_ptr_r) < occupancy);

  always_comb begin
    occupancy     = u_dut.alloc_ptr_r - u_dut.drain_ptr_r;
    oracle_slot   = oracle_ptr_r[ROB_SLOT_W-1:0];
    beat_expect   = out_hit ? oracle_data_r : ~oracle_data_r;
    missing_count = '0;
    for (int t = 0; t < ROB_SLOTS; t++) begin
      slot_owners[t] = 4'(u_dut.filled_r[t]);
    end
    for (int i = 0; i < RD_DMA_IDS; i++) begin
      for (int k = 0; k < TAG_DEPTH; k++) begin
        if ((u_dut.tag_count_r[i] == 2'd2) || ((u_dut.tag_count_r[i] == 2'd1) &&
                                               (k == int'(u_dut.tag_rd_r[i])))) begin
          slot_owners[u_dut.tag_q_r[i][k]] = slot_owners[u_dut.tag_q_r[i][k]] + 4'd1;
        end
        if (((env_count_r[i] == 2'd2) || ((env_count_r[i] == 2'd1) && (k == int'(env_rd_r[i])))) &&
            (env_ahead_r[i][k] || env_oracle_r[i][k])) begin
          missing_count = missing_count + 4'd1;
        end
      end
    end
  end

`ifndef SKIP_INVARIANTS
  always_comb begin
    if (i_rst_n) begin
      // Pointers and queues
      a_alloc_count : assert (alloc_count_r == u_dut.alloc_ptr_r);
      a_state : assert (alloc_id_r < RD_IDX_W'(RD_DMA_IDS));
      for (int i = RD_DMA_IDS; i < (1 << RD_IDX_W); i++) begin
        assert ((u_dut.tag_count_r[i] == '0) && (u_dut.beat_r[i] == '0) &&
            (u_dut.resp_r[i] == AXI_RESP_OKAY));
      end
      a_occupancy : assert (occupancy <= ptr_t'(ROB_SLOTS));
      a_drain_filled :
      assert ((u_dut.drain_beat_r == '0) ||
          ((occupancy != '0) && u_dut.filled_r[u_dut.drain_ptr_r[ROB_SLOT_W-1:0]] &&
           !u_dut.failed_r[u_dut.drain_ptr_r[ROB_SLOT_W-1:0]]));
      a_drain_ptr :
      assert ({u_dut.drain_ptr_r, u_dut.drain_beat_r} ==
          out_ptr_r + beat_ptr_t'(u_dut.beat_valid_r));
      // A discard stops the drain at once, and the harness counts restart
      // while it is high
      a_discard_quiet : assert (!discard_r || !u_dut.beat_valid_r);
      a_discard_counts :
      assert (!discard_r || ((out_beat_r == '0) && (outstanding_r == '0) && (ahead_r == '0)));
      if (!discard_r || (occupancy == '0)) begin
        a_out_beat : assert (out_beat_r == out_ptr_r[BURST_BEAT_W-1:0]);
        a_outstanding : assert (outstanding_r == count_t'(alloc_ptr_r_minus_out()));
      end
      a_pending :
      assert (u_dut.pending_r == ptr_t'(alloc_count_r - u_dut.drain_ptr_r) -
          ptr_t'(filled_count()));
      for (int i = 0; i < RD_DMA_IDS; i++) begin
        assert (u_dut.tag_wr_r[i] == env_wr_r[i]);
        assert (u_dut.tag_rd_r[i] == (env_rd_r[i] ^ stage_pop(i)));
        assert (u_dut.tag_count_r[i] == 2'(env_count_r[i]) + 2'(stage_pop(i)));
        assert (u_dut.beat_r[i] == env_beat_r[i] - beat_t'(stage_beat(i)));
        assert (env_count_r[i] <= 2'd2);
        assert (env_wr_r[i] == (env_rd_r[i] ^ env_count_r[i][0]));
        assert ((env_count_r[i] != '0) || (env_beat_r[i] == '0) || stage_beat(i));
        // Responses of the burst in progress, the beat in the read data
        // stage counted on the harness side only
        if (stage_pop(i)) begin
          assert (env_resp_r[i] == AXI_RESP_OKAY);
        end else if (stage_beat(i)) begin
          assert (env_resp_r[i] == stage_resp());
        end else begin
          assert (env_resp_r[i] == u_dut.resp_r[i]);
        end
        assert ((env_resp_r[i] == AXI_RESP_OKAY) || ((env_beat_r[i] != '0) && (env_count_r[i] != '0)));
      end
      a_report_stage :
      assert ((report_stage_r == u_dut.burst_failed) &&
          (!report_stage_r || (report_stage_resp_r == u_dut.burst_resp)));
      // Bursts on one ID were issued six apart, the last one on ID
      // alloc_id_r - 1, and each holds its reserved slot
      for (int i = 0; i < RD_DMA_IDS; i++) begin
        for (int k = 0; k < TAG_DEPTH; k++) begin
          if ((env_count_r[i] == 2'd2) || ((env_count_r[i] == 2'd1) && (k == int'(env_rd_r[i])))) begin
            assert ((ptr_t'(alloc_count_r - env_ptr_r[i][k]) == ptr_t'(id_age(
                i
            ))) || ((ptr_t'(alloc_count_r - env_ptr_r[i][k]) == ptr_t'(id_age(
                i
            ) + 6)) && ((env_count_r[i] == 2'd1) || (k == int'(env_rd_r[i])))));
            assert (ptr_t'(alloc_count_r - env_ptr_r[i][k]) <= occupancy);
            assert (u_dut.tag_q_r[i][k] == env_ptr_r[i][k][ROB_SLOT_W-1:0]);
            assert (!env_oracle_r[i][k] || (holds && (env_ptr_r[i][k] == oracle_ptr_r)));
          end
        end
        if (stage_pop(i)) begin
          assert (ptr_t'(alloc_count_r - env_ptr_r[i][u_dut.tag_rd_r[i]]) <= occupancy);
          assert (u_dut.tag_q_r[i][u_dut.tag_rd_r[i]] == env_ptr_r[i][u_dut.tag_rd_r[i]][ROB_SLOT_W-1:0]);
          assert ((ptr_t'(alloc_count_r - env_ptr_r[i][u_dut.tag_rd_r[i]]) == ptr_t'(id_age(
              i
          ))) || (ptr_t'(alloc_count_r - env_ptr_r[i][u_dut.tag_rd_r[i]]) == ptr_t'(id_age(
              i
          ) + 6)));
        end
      end
      for (int t = 0; t < ROB_SLOTS; t++) begin
        assert (slot_owners[t] == 4'(slot_offset(t) < occupancy));
      end
      a_stage :
      assert (!u_dut.r_valid_r || ((u_dut.r_idx_r < RD_IDX_W'(RD_DMA_IDS)) &&
          (u_dut.tag_count_r[u_dut.r_idx_r] != '0)));
      a_stage_resp : assert (!u_dut.r_valid_r || is_response(u_dut.r_resp_r));
      a_stage_hit : assert (!hit_stage_r || u_dut.r_valid_r);
      // A discard waits for the beats still to come, and then frees every
      // slot in one cycle
      a_empty_wait : assert ((empty_wait_r == '0) || (!u_dut.r_valid_r && (u_dut.pending_r == '0)));
      // The progress proofs leave the data out, which the bounds do not need
`ifndef PROGRESS
      a_stage_data :
      assert (!u_dut.r_valid_r ||
          (u_dut.r_data_r == (hit_stage_r ? oracle_data_r : ~oracle_data_r)));
      a_hold :
      assert (!u_dut.u_ram.g_macro.wr_valid_r ||
          (u_dut.u_ram.g_macro.wr_data_r == (hit_hold_r ? oracle_data_r : ~oracle_data_r)));
      a_beat_data : assert (!beat_valid || (beat_data == beat_expect));
`endif
      a_hold_hit :
      assert (!hit_hold_r || (u_dut.u_ram.g_macro.wr_valid_r &&
          (u_dut.u_ram.g_macro.wr_addr_r == {oracle_slot, oracle_beat_r})));
`ifdef PROGRESS
      // Bursts ahead of the oracle in the queues, the oracle one included
      a_missing : assert ((state_r != ORACLE_IN) || (missing_r == count_t'(missing_count)));
      for (int i = 0; i < RD_DMA_IDS; i++) begin
        for (int k = 0; k < TAG_DEPTH; k++) begin
          if ((env_count_r[i] == 2'd2) || ((env_count_r[i] == 2'd1) && (k == int'(env_rd_r[i])))) begin
            if (state_r == ORACLE_IN) begin
              assert (env_ahead_r[i][k] == ((ptr_t'(oracle_ptr_r - env_ptr_r[i][k]) != '0) &&
                                            (ptr_t'(oracle_ptr_r - env_ptr_r[i][k]) <= ptr_t'(ROB_SLOTS))));
            end else if (state_r == ORACLE_WAIT) begin
              assert (!env_ahead_r[i][k]);
            end
          end
        end
      end
      // Without an error on the bursts up to the oracle one, no slot up to
      // the oracle slot is marked failed and no burst of them has seen an
      // error response
      if (((state_r == ORACLE_WAIT) && !discard_r) ||
          ((state_r == ORACLE_IN) && oracle_reserved)) begin
        if (!failed_before_r) begin
          for (int t = 0; t < ROB_SLOTS; t++) begin
            assert (!u_dut.filled_r[t] || !u_dut.failed_r[t] ||
                    ((state_r == ORACLE_IN) && (slot_offset(t) > ptr_t'(oracle_place))));
          end
          for (int i = 0; i < RD_DMA_IDS; i++) begin
            assert ((env_count_r[i] == '0) || (env_resp_r[i] == AXI_RESP_OKAY) ||
                    ((state_r == ORACLE_IN) && !env_ahead_r[i][env_rd_r[i]] &&
                     !env_oracle_r[i][env_rd_r[i]]));
          end
          assert (!u_dut.r_valid_r || (u_dut.burst_resp == AXI_RESP_OKAY) ||
                  ((state_r == ORACLE_IN) && (stage_place > oracle_place)));
        end
      end
      // Drain requests still needed once everything up to the oracle burst
      // has arrived
      if (arrived) begin
        a_budget :
        assert ((drains_left() <= int'(ROB_SLOTS * BURST_BEATS)) &&
            (int'(wait_r) + DRAIN_GAP * (drains_left() + int'(fill_pending && (drains_left() != 0))) -
             int'(drain_gap_r) + 2 <=
             DRAIN_LIMIT));
        for (int t = 0; t < ROB_SLOTS; t++) begin
          assert ((slot_offset(t) > ptr_t'(oracle_place)) || (drains_left() == 0) ||
                  u_dut.filled_r[t] || (u_dut.r_valid_r && (u_dut.wr_tag == ROB_SLOT_W'(t)) &&
                                        (u_dut.wr_beat == beat_t'(BURST_BEATS - 1))));
        end
      end
`endif

      // Where the oracle beat is
      a_live : assert ((state_r != ORACLE_IN) || oracle_live_r);
      a_in_quiet : assert ((state_r != ORACLE_IN) || !discard_r);
      if (state_r == ORACLE_WAIT) begin
        a_wait :
        assert (!beat_in_r && !hit_stage_r && !hit_hold_r && (oracle_entries == '0) &&
            !oracle_failed_r && !oracle_live_r);
      end
`ifndef PROGRESS
      if (state_r == ORACLE_WAIT) begin
        for (int w = 0; w < WORDS; w++) begin
          assert (!word_held[w]);
        end
      end else begin
        for (int w = 0; w < WORDS; w++) begin
          assert (!word_held[w] || (word_held_addr[w] == {1'b0, oracle_slot, oracle_beat_r}));
        end
      end
`endif
      if (holds) begin
        // The oracle burst holds its slot from a queue entry, the read data
        // stage or the filled bit until its last beat is drained, and a
        // dropped one holds it while the discard waits
        a_oracle_reserved :
        assert ((ptr_t'(oracle_ptr_r - u_dut.drain_ptr_r) < occupancy) ?
            ((oracle_entries != '0) || u_dut.filled_r[oracle_slot] ||
             (u_dut.r_valid_r && (u_dut.wr_beat == beat_t'(BURST_BEATS - 1)) &&
              (u_dut.wr_tag == oracle_slot))) :
            ((state_r == ORACLE_IN) && (ahead_r == '0) && u_dut.beat_valid_r &&
             (out_beat_r == beat_t'(BURST_BEATS - 1))));
`ifndef PROGRESS
        for (int w = 0; w < WORDS; w++) begin
          assert (word_held[w] == (beat_in_r && !hit_stage_r && !hit_hold_r));
        end
`endif
        a_filled_in : assert (!u_dut.filled_r[oracle_slot] || beat_in_r);
        // Only the oracle burst writes its slot
        a_stage_only :
        assert (!(u_dut.r_valid_r && (u_dut.wr_tag == oracle_slot) &&
                                 (u_dut.wr_beat == oracle_beat_r)) || hit_stage_r);
        a_hold_only : assert (!hold_rewrites || hit_hold_r);
        a_oracle_entries :
        assert ((oracle_entries <= 2'd1) &&
            (beat_in_r == ((oracle_entries == '0) || oracle_at_head_past)));
        a_stage_place :
        assert (!hit_stage_r || ((u_dut.wr_tag == oracle_slot) &&
            (u_dut.wr_beat == oracle_beat_r)));
        // The error state of the oracle burst, wherever it is
        a_oracle_failed :
        assert ((oracle_entries == '0) || (oracle_failed_r == oracle_head_failed));
        a_oracle_fail_stage :
        assert (!(u_dut.r_valid_r && (u_dut.wr_tag == oracle_slot) &&
                  (u_dut.wr_beat == beat_t'(BURST_BEATS - 1))) ||
                (u_dut.burst_failed == oracle_failed_r));
        a_oracle_fail_slot :
        assert (!u_dut.filled_r[oracle_slot] || (u_dut.failed_r[oracle_slot] == oracle_failed_r));
        if (state_r == ORACLE_IN) begin
          a_ahead :
          assert (ahead_r == count_t'(ptr_t'(oracle_ptr_r - out_ptr_r[BURST_BEAT_W+:ROB_SLOT_W+1])));
          a_failed_held :
          assert (!oracle_failed_r || (ahead_r != '0) ||
                  ((u_dut.drain_beat_r == '0) && !u_dut.beat_valid_r));
        end else begin
          a_dropped_waits : assert (discard_r);
        end
      end else if (stale) begin
        a_out : assert (!hit_stage_r && !hit_hold_r && (oracle_entries == '0));
        // The word is stale until the next burst in the slot rewrites it, and
        // that burst is not yet past it
`ifndef PROGRESS
        for (int w = 0; w < WORDS; w++) begin
          assert (!word_held[w] || ((!u_dut.filled_r[oracle_slot] || hold_rewrites) && !reuse_past));
        end
`endif
      end
    end
  end
`endif

  // Bursts issued since the last one on ID i, that one included
  function automatic int id_age(input int i);
    return ((int'(alloc_id_r) - i + 2 * RD_DMA_IDS - 1) % RD_DMA_IDS) + 1;
  endfunction

  // Place of slot t counted from the head
  function automatic ptr_t slot_offset(input int t);
    logic [ROB_SLOT_W-1:0] offset;
    offset = ROB_SLOT_W'(t) - u_dut.drain_ptr_r[ROB_SLOT_W-1:0];
    return ptr_t'(offset);
  endfunction

  // Drains still to be issued up to the last beat of the oracle burst
  function automatic int drains_left();
    beat_ptr_t last;
    last = {oracle_ptr_r, beat_t'(BURST_BEATS - 1)};
    if (ptr_t'(oracle_ptr_r - u_dut.drain_ptr_r) >= occupancy) begin
      return 0;
    end
    return int'(beat_ptr_t'(last - {u_dut.drain_ptr_r, u_dut.drain_beat_r})) + 1;
  endfunction

  function automatic logic stage_pop(input int i);
    return u_dut.r_valid_r && (u_dut.r_idx_r == RD_IDX_W'(i)) &&
        (u_dut.beat_r[i] == beat_t'(BURST_BEATS - 1));
  endfunction

  function automatic logic stage_beat(input int i);
    return u_dut.r_valid_r && (u_dut.r_idx_r == RD_IDX_W'(i));
  endfunction

  // First error response of the burst in the read data stage
  function automatic logic [1:0] stage_resp();
    return u_dut.burst_resp;
  endfunction

  // Responses of a read without exclusive access
  function automatic logic is_response(input logic [1:0] resp);
    return (resp == AXI_RESP_OKAY) || (resp == AXI_RESP_SLVERR) || (resp == AXI_RESP_DECERR);
  endfunction

  function automatic ptr_t alloc_ptr_r_minus_out();
    return alloc_count_r - out_ptr_r[BURST_BEAT_W+:ROB_SLOT_W+1];
  endfunction

  function automatic ptr_t filled_count();
    ptr_t total;
    total = '0;
    for (int t = 0; t < ROB_SLOTS; t++) begin
      total = total + ptr_t'(u_dut.filled_r[t]);
    end
    return total;
  endfunction

  always_comb begin
    m_reset : assume (i_rst_n == started_r);
    // The write holding register of the RAM wrapper has no reset, and a write
    // from it at the first edge would only put arbitrary data into a word that
    // is written before it is read
    if (!started_r) begin
      m_hold_empty : assume (!u_dut.u_ram.g_macro.wr_valid_r);
    end
    if (i_rst_n) begin
      m_unique : assume (!r_valid || (i_r_data == (r_hit ? oracle_data_r : ~oracle_data_r)));
      // Responses of a non-exclusive read, and a discard lowered only once
      // the buffer has been empty
      m_resp : assume (is_response(i_r_resp));
      m_discard_held : assume (!discard_r || i_discard || empty_r);
`ifdef PROGRESS
      m_drain : assume (drain_gap_r < WAIT_W'(DRAIN_GAP));
      a_progress : assert (wait_r <= WAIT_W'(DRAIN_LIMIT));
`else
      a_oracle : assert (!beat_valid || (state_r != ORACLE_IN) || out_exact);
      a_none : assert (!beat_valid || (state_r == ORACLE_IN) || out_none);
      a_report : assert ((err == report_r) && (!err || (err_resp == report_resp_r)));
      c_oracle_out : cover (o_oracle_out);
      c_dropped : cover ((state_r == ORACLE_DROPPED) && beat_in_r && empty);
      c_failed : cover (err && (state_r == ORACLE_IN) && oracle_failed_r);
`endif
      a_empty : assert (!empty_waits || (empty_wait_r < 2'(EMPTY_LIMIT)));
    end
  end
`else
  m_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid |-> r_exact);
  a_oracle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid && (state_r == ORACLE_IN) |-> out_exact);
  a_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid && (state_r != ORACLE_IN) |-> out_none);
  a_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (err == report_r) && (!err || (err_resp == report_resp_r)));
  a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      empty_waits |-> (empty_wait_r < 2'(EMPTY_LIMIT)));
`endif

endmodule
