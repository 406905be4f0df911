// =============================================================================
// rdg_dma_rob_fv.sv : oracle harness for the read reorder buffer
// =============================================================================

module rdg_dma_rob_fv
  import rdg_pkg::*;
  import rdg_dma_pkg::*;
#(
    parameter int BURST_NUM_W = 4
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_alloc_req,
    input  logic                    i_r_go,
    input  logic [    RD_IDX_W-1:0] i_r_pick,
    input  logic [  AXI_DATA_W-1:0] i_r_data,
    input  logic                    i_drain_req,
    input  logic [ BURST_NUM_W-1:0] i_oracle_burst,
    input  logic [BURST_BEAT_W-1:0] i_oracle_beat,
    input  logic [  AXI_DATA_W-1:0] i_oracle_data,
    output logic                    o_r_hit,
    output logic                    o_oracle_out
);

  typedef logic [BURST_NUM_W-1:0] burst_num_t;
  typedef logic [BURST_BEAT_W-1:0] beat_t;

  // ---------------------------------------------------------------------------
  // Oracle, fixed in reset
  // ---------------------------------------------------------------------------
  // The units never look at data, so the proofs use a fixed marker as the
  // oracle data, the value that the proof RAM model tracks
  localparam logic [AXI_DATA_W-1:0] ORACLE_MARK = AXI_DATA_W'({(AXI_DATA_W + 31) / 32{32'hC0DE_5EED}});

  // ---------------------------------------------------------------------------
  // Oracle capture
  // ---------------------------------------------------------------------------
  burst_num_t                  oracle_burst_r;
  beat_t                       oracle_beat_r;
  logic       [AXI_DATA_W-1:0] oracle_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oracle_burst_r <= i_oracle_burst;
      oracle_beat_r  <= i_oracle_beat;
`ifdef FORMAL
      oracle_data_r <= ORACLE_MARK;
`else
      oracle_data_r <= i_oracle_data;
`endif
    end
  end

  // ---------------------------------------------------------------------------
  // Bursts issued on the IDs in turn, as the read walk does
  // ---------------------------------------------------------------------------
  logic                      alloc_ready;
  logic                      alloc;
  logic       [RD_IDX_W-1:0] alloc_id_r;
  burst_num_t                alloc_num_r;
  logic                      alloc_sat_r;

  assign alloc = i_alloc_req && alloc_ready && !alloc_sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_id_r  <= '0;
      alloc_num_r <= '0;
      alloc_sat_r <= 1'b0;
    end else if (alloc) begin
      alloc_id_r  <= (alloc_id_r == RD_IDX_W'(RD_DMA_IDS - 1)) ? '0 : alloc_id_r + 1'b1;
      alloc_num_r <= alloc_num_r + 1'b1;
      alloc_sat_r <= (alloc_num_r == '1);
    end
  end

  // ---------------------------------------------------------------------------
  // Memory: in order per ID, any order across IDs, beats may interleave
  // ---------------------------------------------------------------------------
  burst_num_t       env_q_r    [RD_DMA_IDS] [TAG_DEPTH];
  logic             env_wr_r   [RD_DMA_IDS];
  logic             env_rd_r   [RD_DMA_IDS];
  logic       [1:0] env_count_r[RD_DMA_IDS];
  beat_t            env_beat_r [RD_DMA_IDS];
  logic             r_valid;
  axi_r_t           r;
  burst_num_t       r_num;
  beat_t            r_beat;
  logic             r_hit;

  assign r_valid = i_r_go && (env_count_r[i_r_pick] != '0) && (i_r_pick < RD_IDX_W'(RD_DMA_IDS));
  assign r_num   = env_q_r[i_r_pick][env_rd_r[i_r_pick]];
  assign r_beat  = env_beat_r[i_r_pick];
  assign r_hit   = (r_num == oracle_burst_r) && (r_beat == oracle_beat_r);
  assign r.id    = RD_ID_DMA_BASE + AXI_ID_W'(i_r_pick);
  assign r.data  = i_r_data;
  assign r.resp  = AXI_RESP_OKAY;
  assign r.last  = (r_beat == beat_t'(BURST_BEATS - 1));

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
      end else begin
        if (push) begin
          env_q_r[i][env_wr_r[i]] <= alloc_num_r;
          env_wr_r[i]             <= !env_wr_r[i];
        end
        if (pop) begin
          env_rd_r[i] <= !env_rd_r[i];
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
  logic [BURST_NUM_W+BURST_BEAT_W-1:0] out_count_r;
  logic                                out_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_count_r <= '0;
    end else if (beat_valid) begin
      out_count_r <= out_count_r + 1'b1;
    end
  end

  assign out_hit      = (out_count_r == {oracle_burst_r, oracle_beat_r});
  assign o_r_hit      = r_hit;
  assign o_oracle_out = beat_valid && out_hit;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The oracle beat arrives once with the oracle data, and every other beat
  // differs from it. It must be drained at its place in issue order and
  // nowhere else.
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  m_reset :
  assume property (@(posedge i_clk) i_rst_n == started_r);
  // Bursts are issued and beats returned in every cycle that allows it, to
  // keep the depth in reach. The choice of ID for each beat stays free, so
  // reorder and interleave are covered. Stalls are exercised by the
  // simulation of the same properties.
  m_no_stall :
  assume property (@(posedge i_clk) !i_rst_n || (i_alloc_req && i_r_go));
  m_unique :
  assume property (@(posedge i_clk)
      !i_rst_n || !r_valid || (i_r_data == (r_hit ? oracle_data_r : ~oracle_data_r)));
  a_oracle :
  assert property (@(posedge i_clk)
      !i_rst_n || !beat_valid || (out_hit == (beat_data == oracle_data_r)));
  a_no_error :
  assert property (@(posedge i_clk) !i_rst_n || !err);
`else
  m_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_valid |-> (r_hit == (i_r_data == oracle_data_r)));
  a_oracle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid |-> (out_hit == (beat_data == oracle_data_r)));
  a_no_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !err);
`endif

endmodule
