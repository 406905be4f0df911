// =============================================================================
// rdg_port_x_checker.sv : unknown values on the top-level handshakes
// =============================================================================

module rdg_port_x_checker
  import rdg_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [  AXI_ID_W-1:0] i_awid,
    input logic [AXI_ADDR_W-1:0] i_awaddr,
    input logic [ AXI_LEN_W-1:0] i_awlen,
    input logic                  i_awvalid,
    input logic                  i_awready,
    input logic [AXI_STRB_W-1:0] i_wstrb,
    input logic                  i_wlast,
    input logic                  i_wvalid,
    input logic                  i_wready,
    input logic                  i_bvalid,
    input logic                  i_bready,
    input logic [  AXI_ID_W-1:0] i_arid,
    input logic [AXI_ADDR_W-1:0] i_araddr,
    input logic [ AXI_LEN_W-1:0] i_arlen,
    input logic                  i_arvalid,
    input logic                  i_arready,
    input logic                  i_rvalid,
    input logic                  i_rready,
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_DATA_W-1:0] i_prdata,
    input logic                  i_pready,
    input logic                  i_pslverr,
    input logic                  i_irq
);

  // The reset is low from time 0, so every edge with it high is after a reset.
  // The messages print the sampled values, which the action block would
  // otherwise read after the edge.
  a_axi_handshake_known :
  assert property (@(posedge i_clk) i_rst_n |-> !$isunknown(
      {i_awvalid, i_awready, i_wvalid, i_wready, i_bvalid, i_bready, i_arvalid, i_arready, i_rvalid, i_rready}))
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("X: AXI valid or ready unknown (AW %b%b W %b%b B %b%b AR %b%b R %b%b)", $sampled(i_awvalid),
           $sampled(i_awready), $sampled(i_wvalid), $sampled(i_wready), $sampled(i_bvalid), $sampled(i_bready),
           $sampled(i_arvalid), $sampled(i_arready), $sampled(i_rvalid), $sampled(i_rready));
  end
  a_apb_response_known :
  assert property (@(posedge i_clk) i_rst_n |-> !$isunknown({i_pready, i_pslverr}))
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("X: PREADY %b or PSLVERR %b unknown", $sampled(i_pready), $sampled(i_pslverr));
  end
  a_irq_known :
  assert property (@(posedge i_clk) i_rst_n |-> !$isunknown(i_irq))
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("X: o_irq %b unknown", $sampled(i_irq));
  end

  // Request fields that a valid makes meaningful
  a_aw_known :
  assert property (@(posedge i_clk) i_rst_n && i_awvalid === 1'b1 |-> !$isunknown({i_awid, i_awaddr, i_awlen}))
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("X: AW request unknown (id %h addr %h len %h)", $sampled(i_awid), $sampled(i_awaddr),
           $sampled(i_awlen));
  end
  a_w_control_known :
  assert property (@(posedge i_clk) i_rst_n && i_wvalid === 1'b1 |-> !$isunknown({i_wstrb, i_wlast}))
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("X: WSTRB %h or WLAST %b unknown", $sampled(i_wstrb), $sampled(i_wlast));
  end
  a_ar_known :
  assert property (@(posedge i_clk) i_rst_n && i_arvalid === 1'b1 |-> !$isunknown({i_arid, i_araddr, i_arlen}))
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("X: AR request unknown (id %h addr %h len %h)", $sampled(i_arid), $sampled(i_araddr),
           $sampled(i_arlen));
  end
  a_apb_read_known :
  assert property (@(posedge i_clk) i_rst_n && i_psel === 1'b1 && i_penable === 1'b1 && i_pwrite === 1'b0 &&
                   i_pready === 1'b1 |-> !$isunknown(i_prdata))
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("X: PRDATA %h unknown in a read access", $sampled(i_prdata));
  end

endmodule
