// =============================================================================
// rdg_axi_checker.sv : AXI4 manager protocol assertions
// =============================================================================

module rdg_axi_checker
  import rdg_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [  AXI_ID_W-1:0] i_awid,
    input logic [AXI_ADDR_W-1:0] i_awaddr,
    input logic [ AXI_LEN_W-1:0] i_awlen,
    input logic [           2:0] i_awsize,
    input logic [           1:0] i_awburst,
    input logic                  i_awvalid,
    input logic                  i_awready,
    input logic [AXI_DATA_W-1:0] i_wdata,
    input logic [AXI_STRB_W-1:0] i_wstrb,
    input logic                  i_wlast,
    input logic                  i_wvalid,
    input logic                  i_wready,
    input logic [  AXI_ID_W-1:0] i_bid,
    input logic [           1:0] i_bresp,
    input logic                  i_bvalid,
    input logic                  i_bready,
    input logic [  AXI_ID_W-1:0] i_arid,
    input logic [AXI_ADDR_W-1:0] i_araddr,
    input logic [ AXI_LEN_W-1:0] i_arlen,
    input logic [           2:0] i_arsize,
    input logic [           1:0] i_arburst,
    input logic                  i_arvalid,
    input logic                  i_arready,
    input logic [  AXI_ID_W-1:0] i_rid,
    input logic [AXI_DATA_W-1:0] i_rdata,
    input logic [           1:0] i_rresp,
    input logic                  i_rlast,
    input logic                  i_rvalid,
    input logic                  i_rready
);

  localparam int CNT_W = 8;
  localparam logic [2:0] SIZE_32B = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int PAGE_BYTES = 4096;

  // ---------------------------------------------------------------------------
  // Outstanding bursts
  // ---------------------------------------------------------------------------
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  logic [CNT_W-1:0] rd_outstanding_r;
  logic [CNT_W-1:0] wr_outstanding_r;

  assign aw_fire = i_awvalid && i_awready;
  assign w_fire  = i_wvalid && i_wready;
  assign b_fire  = i_bvalid && i_bready;
  assign ar_fire = i_arvalid && i_arready;
  assign r_fire  = i_rvalid && i_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_outstanding_r <= '0;
      wr_outstanding_r <= '0;
    end else begin
      rd_outstanding_r <= rd_outstanding_r + CNT_W'(ar_fire) - CNT_W'(r_fire && i_rlast);
      wr_outstanding_r <= wr_outstanding_r + CNT_W'(aw_fire) - CNT_W'(b_fire);
    end
  end

  // ---------------------------------------------------------------------------
  // Write data beats against accepted bursts
  // ---------------------------------------------------------------------------
  // W may run ahead of AW, so beat counts of bursts that closed before their
  // AW arrived are kept and compared once the AW is seen.
  int          aw_len_q     [$];
  int          w_len_q      [$];
  int          w_beat_r;
  logic        wlast_known;
  logic        wlast_expected;
  logic        early_len_bad_r;

  always_comb begin
    wlast_known    = aw_len_q.size() > 0;
    wlast_expected = wlast_known && (w_beat_r == aw_len_q[0]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_len_q.delete();
      w_len_q.delete();
      w_beat_r        <= 0;
      early_len_bad_r <= 1'b0;
    end else begin
      early_len_bad_r <= 1'b0;
      if (aw_fire) begin
        if (w_len_q.size() > 0) begin
          if (w_len_q[0] != int'(i_awlen)) early_len_bad_r <= 1'b1;
          void'(w_len_q.pop_front());
        end else begin
          aw_len_q.push_back(int'(i_awlen));
        end
      end
      if (w_fire) begin
        if (i_wlast) begin
          w_beat_r <= 0;
          if (aw_len_q.size() > 0) void'(aw_len_q.pop_front());
          else w_len_q.push_back(w_beat_r);
        end else begin
          w_beat_r <= w_beat_r + 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Handshake stability
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_awvalid && !i_awready |=> i_awvalid && $stable({i_awid, i_awaddr, i_awlen, i_awsize, i_awburst}))
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("AXI: AW changed before AWREADY");
  end
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_wvalid && !i_wready |=> i_wvalid && $stable({i_wdata, i_wstrb, i_wlast}))
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("AXI: W changed before WREADY");
  end
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_arvalid && !i_arready |=> i_arvalid && $stable({i_arid, i_araddr, i_arlen, i_arsize, i_arburst}))
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("AXI: AR changed before ARREADY");
  end
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_rvalid && !i_rready |=> i_rvalid && $stable({i_rid, i_rdata, i_rresp, i_rlast}))
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("AXI: memory model changed R before RREADY");
  end
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_bvalid && !i_bready |=> i_bvalid && $stable({i_bid, i_bresp}))
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("AXI: memory model changed B before BREADY");
  end

  // Burst shape
  a_aw_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_awvalid |-> i_awsize == SIZE_32B && i_awburst == BURST_INCR && int'(i_awlen) < BURST_BEATS
                  && i_awaddr[4:0] == 5'd0)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("AXI: AW burst shape (addr %h len %0d)", i_awaddr, i_awlen);
  end
  a_ar_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_arvalid |-> i_arsize == SIZE_32B && i_arburst == BURST_INCR && int'(i_arlen) < BURST_BEATS
                  && i_araddr[4:0] == 5'd0)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("AXI: AR burst shape (addr %h len %0d)", i_araddr, i_arlen);
  end
  a_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_awvalid |-> int'(i_awaddr[11:0]) + (int'(i_awlen) + 1) * AXI_BEAT_BYTES <= PAGE_BYTES)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("AXI: write burst crosses 4 KiB (addr %h len %0d)", i_awaddr, i_awlen);
  end
  a_ar_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_arvalid |-> int'(i_araddr[11:0]) + (int'(i_arlen) + 1) * AXI_BEAT_BYTES <= PAGE_BYTES)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("AXI: read burst crosses 4 KiB (addr %h len %0d)", i_araddr, i_arlen);
  end

  // Write last
  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_fire && wlast_known |-> i_wlast == wlast_expected)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("AXI: WLAST on beat %0d", w_beat_r);
  end
  a_wlast_early_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !early_len_bad_r)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("AXI: W burst ahead of its AW has the wrong length");
  end
  a_w_beats_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |-> w_beat_r < BURST_BEATS)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("AXI: W burst longer than 16 beats");
  end

  // Outstanding limits
  a_rd_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(rd_outstanding_r) <= MAX_OUTSTANDING)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("AXI: %0d reads outstanding", rd_outstanding_r);
  end
  a_wr_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(wr_outstanding_r) <= MAX_OUTSTANDING)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("AXI: %0d writes outstanding", wr_outstanding_r);
  end
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> rd_outstanding_r != '0)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("AXI: memory model sent R with no read outstanding");
  end

  // Quiet in reset
  a_valid_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !i_awvalid && !i_wvalid && !i_arvalid)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("AXI: manager valid in the cycle after a reset edge");
  end
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> !i_rready && !i_bready)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("AXI: manager ready while in reset");
  end

  // Cover points
  c_aw_wait : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid && !i_awready);
  c_w_wait : cover property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid && !i_wready);
  c_rd_full : cover property (@(posedge i_clk) disable iff (!i_rst_n) int'(rd_outstanding_r) == MAX_OUTSTANDING);
  c_wr_full : cover property (@(posedge i_clk) disable iff (!i_rst_n) int'(wr_outstanding_r) == MAX_OUTSTANDING);

endmodule
