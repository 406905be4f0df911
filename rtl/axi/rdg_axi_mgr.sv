// =============================================================================
// rdg_axi_mgr.sv : AXI4 manager shared by every client
// =============================================================================

module rdg_axi_mgr
  import rdg_pkg::*;
  import rdg_axi_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Write clients
    input  logic       [NUM_WCLIENTS-1:0] i_aw_valid,
    input  axi_ax_t                       i_aw          [NUM_WCLIENTS],
    output logic       [NUM_WCLIENTS-1:0] o_aw_ready,
    input  logic       [NUM_WCLIENTS-1:0] i_w_valid,
    input  axi_w_t                        i_w           [NUM_WCLIENTS],
    output logic       [NUM_WCLIENTS-1:0] o_w_ready,
    output logic       [NUM_WCLIENTS-1:0] o_b_valid,
    output axi_b_t                        o_b           [NUM_WCLIENTS],
    input  guard_win_t                    i_guard       [NUM_WCLIENTS][GUARD_WINS],
    output logic                          o_guard_fault,
    output wclient_e                      o_guard_client,
    // Read clients
    input  logic       [NUM_RCLIENTS-1:0] i_ar_valid,
    input  axi_ax_t                       i_ar          [NUM_RCLIENTS],
    output logic       [NUM_RCLIENTS-1:0] o_ar_ready,
    output logic       [NUM_RCLIENTS-1:0] o_r_valid,
    output axi_r_t                        o_r,
    // AXI4 manager port
    output logic       [    AXI_ID_W-1:0] o_axi_awid,
    output logic       [  AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic       [   AXI_LEN_W-1:0] o_axi_awlen,
    output logic       [             2:0] o_axi_awsize,
    output logic       [             1:0] o_axi_awburst,
    output logic                          o_axi_awvalid,
    input  logic                          i_axi_awready,
    output logic       [  AXI_DATA_W-1:0] o_axi_wdata,
    output logic       [  AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                          o_axi_wlast,
    output logic                          o_axi_wvalid,
    input  logic                          i_axi_wready,
    input  logic       [    AXI_ID_W-1:0] i_axi_bid,
    input  logic       [             1:0] i_axi_bresp,
    input  logic                          i_axi_bvalid,
    output logic                          o_axi_bready,
    output logic       [    AXI_ID_W-1:0] o_axi_arid,
    output logic       [  AXI_ADDR_W-1:0] o_axi_araddr,
    output logic       [   AXI_LEN_W-1:0] o_axi_arlen,
    output logic       [             2:0] o_axi_arsize,
    output logic       [             1:0] o_axi_arburst,
    output logic                          o_axi_arvalid,
    input  logic                          i_axi_arready,
    input  logic       [    AXI_ID_W-1:0] i_axi_rid,
    input  logic       [  AXI_DATA_W-1:0] i_axi_rdata,
    input  logic       [             1:0] i_axi_rresp,
    input  logic                          i_axi_rlast,
    input  logic                          i_axi_rvalid,
    output logic                          o_axi_rready
);

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  rdg_axi_wr u_wr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_aw_valid    (i_aw_valid),
      .i_aw          (i_aw),
      .o_aw_ready    (o_aw_ready),
      .i_w_valid     (i_w_valid),
      .i_w           (i_w),
      .o_w_ready     (o_w_ready),
      .o_b_valid     (o_b_valid),
      .o_b           (o_b),
      .i_guard       (i_guard),
      .o_guard_fault (o_guard_fault),
      .o_guard_client(o_guard_client),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (i_axi_wready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (o_axi_bready)
  );

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  rdg_axi_rd u_rd (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ar_valid   (i_ar_valid),
      .i_ar         (i_ar),
      .o_ar_ready   (o_ar_ready),
      .o_r_valid    (o_r_valid),
      .o_r          (o_r),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_idle_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !(o_axi_awvalid || o_axi_wvalid || o_axi_arvalid || o_axi_bready ||
                     o_axi_rready || (o_aw_ready != '0) || (o_w_ready != '0) ||
                     (o_ar_ready != '0)))
  else $error("%m: handshake output high in reset");

endmodule
