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
    input  logic                    i_r_go,
    input  logic [    RD_IDX_W-1:0] i_r_pick,
    input  logic [  AXI_DATA_W-1:0] i_r_data,
    input  logic                    i_drain_req,
    input  logic [BURST_BEAT_W-1:0] i_oracle_beat,
    input  logic [  AXI_DATA_W-1:0] i_oracle_data,
    output logic                    o_r_hit,
    output logic                    o_oracle_out
);

  localparam int WORDS = AXI_DATA_W / 32;
  localparam int COUNT_W = ROB_SLOT_W + 2;
  // Every slot ahead of the oracle burst drains, one beat within DRAIN_GAP
  // cycles, once every burst up to the oracle has arrived
  localparam int DRAIN_LIMIT = ROB_SLOTS * BURST_BEATS * DRAIN_GAP + 4;
  localparam int WAIT_W = $clog2(DRAIN_LIMIT + 2);

  typedef logic [BURST_BEAT_W-1:0] beat_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef enum logic [1:0] {
    ORACLE_WAIT,
    ORACLE_IN,
    ORACLE_OUT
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
  // The oracle burst is the first one issued while i_pick is high
  logic                   alloc_ready;
  logic                   alloc;
  logic    [RD_IDX_W-1:0] alloc_id_r;
  oracle_e                state_r;
  logic                   pick;

  assign alloc = i_alloc_req && alloc_ready;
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
  // issued ahead of it
  logic         env_oracle_r[RD_DMA_IDS] [TAG_DEPTH];
  logic         env_ahead_r [RD_DMA_IDS] [TAG_DEPTH];
  logic         env_wr_r    [RD_DMA_IDS];
  logic         env_rd_r    [RD_DMA_IDS];
  logic   [1:0] env_count_r [RD_DMA_IDS];
  beat_t        env_beat_r  [RD_DMA_IDS];
  logic         r_valid;
  axi_r_t       r;
  beat_t        r_beat;
  logic         r_oracle;
  logic         r_ahead;
  logic         r_hit;
  logic         r_exact;

  assign r_valid  = i_r_go && (i_r_pick < RD_IDX_W'(RD_DMA_IDS)) && (env_count_r[i_r_pick] != '0);
  assign r_oracle = env_oracle_r[i_r_pick][env_rd_r[i_r_pick]];
  assign r_ahead  = env_ahead_r[i_r_pick][env_rd_r[i_r_pick]];
  assign r_beat   = env_beat_r[i_r_pick];
  assign r_hit    = r_oracle && (r_beat == oracle_beat_r);
  assign r.id     = RD_ID_DMA_BASE + AXI_ID_W'(i_r_pick);
  assign r.data   = i_r_data;
  assign r.resp   = AXI_RESP_OKAY;
  assign r.last   = (r_beat == beat_t'(BURST_BEATS - 1));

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
    logic pop;

    assign push = alloc && (alloc_id_r == RD_IDX_W'(i));
    assign pop  = r_valid && r.last && (i_r_pick == RD_IDX_W'(i));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        env_wr_r[i]    <= 1'b0;
        env_rd_r[i]    <= 1'b0;
        env_count_r[i] <= '0;
        env_beat_r[i]  <= '0;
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
          env_ahead_r[i][env_wr_r[i]]  <= 1'b0;
          env_wr_r[i]                  <= !env_wr_r[i];
        end
        if (pop) begin
          env_oracle_r[i][env_rd_r[i]] <= 1'b0;
          env_ahead_r[i][env_rd_r[i]]  <= 1'b0;
          env_rd_r[i]                  <= !env_rd_r[i];
        end
        env_count_r[i] <= env_count_r[i] + 2'(push) - 2'(pop);
        if (r_valid && (i_r_pick == RD_IDX_W'(i))) begin
          env_beat_r[i] <= env_beat_r[i] + 1'b1;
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
      .i_discard    (1'b0),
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
  // outstanding_r counts bursts issued and not yet drained, ahead_r those of
  // them issued before the oracle, and missing_r those of the oracle and the
  // bursts ahead of it that have not fully arrived
  beat_t  out_beat_r;
  count_t outstanding_r;
  count_t ahead_r;
  count_t missing_r;
  logic   out_burst_end;
  logic   out_hit;
  logic   out_exact;
  logic   out_none;

  assign out_burst_end = beat_valid && (out_beat_r == beat_t'(BURST_BEATS - 1));
  assign out_hit = (state_r == ORACLE_IN) && (ahead_r == '0) && (out_beat_r == oracle_beat_r);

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
      out_beat_r    <= '0;
      outstanding_r <= '0;
      ahead_r       <= '0;
      missing_r     <= '0;
      state_r       <= ORACLE_WAIT;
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
      end else if (out_burst_end && (state_r == ORACLE_IN)) begin
        state_r <= ORACLE_OUT;
      end
      if (pick) begin
        missing_r <= count_t'(1) + ahead_missing(r_valid && r.last && r_ahead);
      end else if (r_valid && r.last && (r_ahead || r_oracle) && (missing_r != '0)) begin
        missing_r <= missing_r - 1'b1;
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
  // Progress
  // ---------------------------------------------------------------------------
  logic [WAIT_W-1:0] drain_gap_r;
  logic [WAIT_W-1:0] wait_r;
  logic              arrived;

  assign arrived = (state_r == ORACLE_IN) && (missing_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_gap_r <= '0;
      wait_r      <= '0;
    end else begin
      drain_gap_r <= i_drain_req ? '0 : drain_gap_r + 1'b1;
      if (!arrived) begin
        wait_r <= '0;
      end else if (wait_r != '1) begin
        wait_r <= wait_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The oracle beat arrives once with the datum, and every other beat differs
  // from it in every word. It must be drained at its place in issue order and
  // nowhere else. The proofs give every other beat the complement of the
  // datum, which stands for any other value because the unit never looks at
  // data.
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

  always_comb begin
    m_reset : assume (i_rst_n == started_r);
    if (i_rst_n) begin
      m_unique : assume (!r_valid || (i_r_data == (r_hit ? oracle_data_r : ~oracle_data_r)));
`ifdef PROGRESS
      m_drain : assume (drain_gap_r < WAIT_W'(DRAIN_GAP));
      a_progress : assert (wait_r <= WAIT_W'(DRAIN_LIMIT));
`else
      a_oracle : assert (!beat_valid || (state_r != ORACLE_IN) || out_exact);
      a_none : assert (!beat_valid || (state_r == ORACLE_IN) || out_none);
      a_no_error : assert (!err);
      c_oracle_out : cover (o_oracle_out);
`endif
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
  a_no_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !err);
`endif

endmodule
