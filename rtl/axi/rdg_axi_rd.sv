// =============================================================================
// rdg_axi_rd.sv : read arbitration and R routing
// =============================================================================

module rdg_axi_rd
  import rdg_pkg::*;
  import rdg_axi_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Clients
    input  logic    [NUM_RCLIENTS-1:0] i_ar_valid,
    input  axi_ax_t                    i_ar         [NUM_RCLIENTS],
    output logic    [NUM_RCLIENTS-1:0] o_ar_ready,
    output logic    [NUM_RCLIENTS-1:0] o_r_valid,
    output axi_r_t                     o_r,
    // AXI
    output logic    [    AXI_ID_W-1:0] o_axi_arid,
    output logic    [  AXI_ADDR_W-1:0] o_axi_araddr,
    output logic    [   AXI_LEN_W-1:0] o_axi_arlen,
    output logic    [             2:0] o_axi_arsize,
    output logic    [             1:0] o_axi_arburst,
    output logic                       o_axi_arvalid,
    input  logic                       i_axi_arready,
    input  logic    [    AXI_ID_W-1:0] i_axi_rid,
    input  logic    [  AXI_DATA_W-1:0] i_axi_rdata,
    input  logic    [             1:0] i_axi_rresp,
    input  logic                       i_axi_rlast,
    input  logic                       i_axi_rvalid,
    output logic                       o_axi_rready
);

  typedef logic [RCLIENT_W-1:0] client_t;
  typedef logic [OUT_W-1:0] out_count_t;

  // ---------------------------------------------------------------------------
  // Request arbitration
  // ---------------------------------------------------------------------------
  client_t                             grant;
  axi_ax_t                             grant_ar;
  logic                                accept_ok;
  logic                                ar_fire;
  logic                                arq_full;
  logic                                arq_empty;
  axi_ax_t                             arq_head;
  out_count_t                          rd_out_r;
  // Occupancy is not needed, the full flag holds requests back
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(AX_QUEUE+1)-1:0] arq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                r_fire;

  assign accept_ok = i_rst_n && (rd_out_r < out_count_t'(MAX_OUTSTANDING)) && !arq_full;
  assign ar_fire   = accept_ok && (i_ar_valid != '0);

  // Fixed priority, client 0 first
  always_comb begin
    grant = '0;
    for (int c = NUM_RCLIENTS - 1; c >= 0; c--) begin
      if (i_ar_valid[c]) begin
        grant = client_t'(c);
      end
    end
    grant_ar = i_ar[0];
    for (int c = 0; c < NUM_RCLIENTS; c++) begin
      o_ar_ready[c] = ar_fire && (grant == client_t'(c));
      if (grant == client_t'(c)) begin
        grant_ar = i_ar[c];
      end
    end
  end

  rdg_fifo #(
      .WIDTH($bits(axi_ax_t)),
      .DEPTH(AX_QUEUE)
  ) u_arq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ar_fire),
      .i_wdata(grant_ar),
      .o_full (arq_full),
      .i_pop  (o_axi_arvalid && i_axi_arready),
      .o_rdata(arq_head),
      .o_empty(arq_empty),
      .o_count(arq_count)
  );

  assign o_axi_arvalid = !arq_empty && i_rst_n;
  assign o_axi_arid    = arq_head.id;
  assign o_axi_araddr  = arq_head.addr;
  assign o_axi_arlen   = arq_head.len;
  assign o_axi_arsize  = AXI_SIZE_32B;
  assign o_axi_arburst = AXI_BURST_INCR;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic   r_valid_r;
  axi_r_t r_r;

  assign o_axi_rready = i_rst_n;
  assign r_fire       = i_axi_rvalid && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
      rd_out_r  <= '0;
    end else begin
      r_valid_r <= r_fire;
      rd_out_r  <= rd_out_r + out_count_t'(ar_fire) - out_count_t'(r_fire && i_axi_rlast);
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_fire) begin
      r_r <= '{id: i_axi_rid, data: i_axi_rdata, resp: i_axi_rresp, last: i_axi_rlast};
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_RCLIENTS; c++) begin
      o_r_valid[c] = r_valid_r && i_rst_n && (read_client(r_r.id) == client_t'(c));
    end
  end

  assign o_r = r_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_arvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_axi_arvalid && !i_axi_arready) |=> o_axi_arvalid &&
      $stable(
      {o_axi_arid, o_axi_araddr, o_axi_arlen}
  ))
  else $error("%m: ARVALID dropped or AR payload changed before ARREADY");

  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_out_r <= out_count_t'(MAX_OUTSTANDING))
  else $error("%m: %0d read bursts outstanding", rd_out_r);

  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_axi_rvalid && i_axi_rlast) |-> (rd_out_r != '0))
  else $error("%m: RLAST with no read burst outstanding");

  a_desc_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ar_valid[RCLIENT_DESC] |-> (i_ar[RCLIENT_DESC].id == RD_ID_DESC))
  else $error("%m: descriptor client uses ID %0d", i_ar[RCLIENT_DESC].id);

  a_comp_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ar_valid[RCLIENT_COMP] |-> (i_ar[RCLIENT_COMP].id == RD_ID_COMP))
  else $error("%m: compounder uses read ID %0d", i_ar[RCLIENT_COMP].id);

  a_dma_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ar_valid[RCLIENT_DMA] |-> (i_ar[RCLIENT_DMA].id >= RD_ID_DMA_BASE))
  else $error("%m: DMA uses read ID %0d", i_ar[RCLIENT_DMA].id);

  for (genvar c = 0; c < NUM_RCLIENTS; c++) begin : g_client_check
    axi_ax_t client_ar;

    assign client_ar = i_ar[c];

    // The previous value is kept in a register that only the assertion reads,
    // because Verilator 5.052 mis-samples $stable of this copy
    axi_ax_t client_ar_past_r;

    always_ff @(posedge i_clk) begin
      client_ar_past_r <= client_ar;
    end

    a_client_burst :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ar_valid[c] |-> (i_ar[c].len <= AXI_LEN_W'(MAX_LEN)) &&
        (i_ar[c].addr[BEAT_SHIFT-1:0] == '0) &&
        ((32'(i_ar[c].addr[PAGE_OFS_W-1:0]) + ((32'(i_ar[c].len) + 1) << BEAT_SHIFT)) <=
         PAGE_BYTES))
    else
      $error(
          "%m: read client %0d burst at %h length %0d is not legal", c, i_ar[c].addr, i_ar[c].len
      );

    a_client_ar_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_ar_valid[c] && !o_ar_ready[c]) |=> i_ar_valid[c] && (client_ar == client_ar_past_r))
    else $error("%m: read client %0d withdrew or changed its AR request", c);
  end

endmodule
