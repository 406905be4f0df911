// =============================================================================
// rdg_axi_wr_m018_fv.sv : miter of the write side and mutant M018
// =============================================================================

module rdg_axi_wr_m018_fv
  import rdg_pkg::*;
  import rdg_axi_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic       [NUM_WCLIENTS-1:0] i_aw_valid,
    input axi_ax_t                       i_aw         [NUM_WCLIENTS],
    input logic       [NUM_WCLIENTS-1:0] i_w_valid,
    input axi_w_t                        i_w          [NUM_WCLIENTS],
    input guard_win_t                    i_guard      [NUM_WCLIENTS][GUARD_WINS],
    input logic                          i_axi_awready,
    input logic                          i_axi_wready,
    input logic       [    AXI_ID_W-1:0] i_axi_bid,
    input logic       [             1:0] i_axi_bresp,
    input logic                          i_axi_bvalid
);

  // ---------------------------------------------------------------------------
  // Outputs of one copy
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [NUM_WCLIENTS-1:0]   aw_ready;
    logic [NUM_WCLIENTS-1:0]   w_ready;
    logic [NUM_WCLIENTS-1:0]   b_valid;
    axi_b_t [NUM_WCLIENTS-1:0] b;
    logic                      guard_fault;
    wclient_e                  guard_client;
    logic [AXI_ID_W-1:0]       awid;
    logic [AXI_ADDR_W-1:0]     awaddr;
    logic [AXI_LEN_W-1:0]      awlen;
    logic [2:0]                awsize;
    logic [1:0]                awburst;
    logic                      awvalid;
    logic [AXI_DATA_W-1:0]     wdata;
    logic [AXI_STRB_W-1:0]     wstrb;
    logic                      wlast;
    logic                      wvalid;
    logic                      bready;
  } ports_t;

  ports_t gold;
  ports_t mutant;
  axi_b_t gold_b  [NUM_WCLIENTS];
  axi_b_t mutant_b[NUM_WCLIENTS];

  for (genvar c = 0; c < NUM_WCLIENTS; c++) begin : g_b
    assign gold.b[c]   = gold_b[c];
    assign mutant.b[c] = mutant_b[c];
  end

  // ---------------------------------------------------------------------------
  // Both copies on the same inputs
  // ---------------------------------------------------------------------------
  rdg_axi_wr u_gold (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_aw_valid    (i_aw_valid),
      .i_aw          (i_aw),
      .o_aw_ready    (gold.aw_ready),
      .i_w_valid     (i_w_valid),
      .i_w           (i_w),
      .o_w_ready     (gold.w_ready),
      .o_b_valid     (gold.b_valid),
      .o_b           (gold_b),
      .i_guard       (i_guard),
      .o_guard_fault (gold.guard_fault),
      .o_guard_client(gold.guard_client),
      .o_axi_awid    (gold.awid),
      .o_axi_awaddr  (gold.awaddr),
      .o_axi_awlen   (gold.awlen),
      .o_axi_awsize  (gold.awsize),
      .o_axi_awburst (gold.awburst),
      .o_axi_awvalid (gold.awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_wdata   (gold.wdata),
      .o_axi_wstrb   (gold.wstrb),
      .o_axi_wlast   (gold.wlast),
      .o_axi_wvalid  (gold.wvalid),
      .i_axi_wready  (i_axi_wready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (gold.bready)
  );

  rdg_axi_wr_m018 u_mutant (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_aw_valid    (i_aw_valid),
      .i_aw          (i_aw),
      .o_aw_ready    (mutant.aw_ready),
      .i_w_valid     (i_w_valid),
      .i_w           (i_w),
      .o_w_ready     (mutant.w_ready),
      .o_b_valid     (mutant.b_valid),
      .o_b           (mutant_b),
      .i_guard       (i_guard),
      .o_guard_fault (mutant.guard_fault),
      .o_guard_client(mutant.guard_client),
      .o_axi_awid    (mutant.awid),
      .o_axi_awaddr  (mutant.awaddr),
      .o_axi_awlen   (mutant.awlen),
      .o_axi_awsize  (mutant.awsize),
      .o_axi_awburst (mutant.awburst),
      .o_axi_awvalid (mutant.awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_wdata   (mutant.wdata),
      .o_axi_wstrb   (mutant.wstrb),
      .o_axi_wlast   (mutant.wlast),
      .o_axi_wvalid  (mutant.wvalid),
      .i_axi_wready  (i_axi_wready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (mutant.bready)
  );

  // ---------------------------------------------------------------------------
  // Register state compared between the copies
  // ---------------------------------------------------------------------------
  // Every register except act_fault_r must match, which makes the equality
  // of the ports inductive. Registers that reset leaves alone (request and
  // check stages, B payload, FIFO words) are part of it, so both copies power
  // up alike.
  logic                    same_request;
  logic                    same_select;
  logic                    same_response;
  logic [NUM_WCLIENTS-1:0] same_pend;
  logic                    same_awq;
  logic                    same_wq;
  logic                    same_state;
  logic                    same_fault;

  assign same_request = (u_gold.req_valid_r == u_mutant.req_valid_r) &&
                        (u_gold.req_client_r == u_mutant.req_client_r) &&
                        (u_gold.req_addr_r == u_mutant.req_addr_r) &&
                        (u_gold.req_len_r == u_mutant.req_len_r) &&
                        (u_gold.req_last_r == u_mutant.req_last_r) &&
                        (u_gold.req_cross_r == u_mutant.req_cross_r) &&
                        (u_gold.req_guard_r == u_mutant.req_guard_r) &&
                        (u_gold.chk_valid_r == u_mutant.chk_valid_r) &&
                        (u_gold.chk_client_r == u_mutant.chk_client_r) &&
                        (u_gold.chk_addr_r == u_mutant.chk_addr_r) &&
                        (u_gold.chk_len_r == u_mutant.chk_len_r) &&
                        (u_gold.chk_ok_r == u_mutant.chk_ok_r);

  assign same_select = (u_gold.act_valid_r == u_mutant.act_valid_r) &&
                       (u_gold.act_client_r == u_mutant.act_client_r) &&
                       (u_gold.act_len_r == u_mutant.act_len_r) &&
                       (u_gold.wbeat_r == u_mutant.wbeat_r);

  assign same_response = (u_gold.fault_hold_r == u_mutant.fault_hold_r) &&
                         (u_gold.fault_wdone_r == u_mutant.fault_wdone_r) &&
                         (u_gold.axi_out_r == u_mutant.axi_out_r) &&
                         (u_gold.b_valid_r == u_mutant.b_valid_r) &&
                         (u_gold.b_r == u_mutant.b_r) &&
                         (u_gold.guard_fault_r == u_mutant.guard_fault_r) &&
                         (u_gold.guard_client_r == u_mutant.guard_client_r) &&
                         (u_gold.wr_out_r == u_mutant.wr_out_r);

  for (genvar c = 0; c < NUM_WCLIENTS; c++) begin : g_same_pend
    assign same_pend[c] =
        (u_gold.g_pend[c].u_pend.count_r == u_mutant.g_pend[c].u_pend.count_r) &&
        (u_gold.g_pend[c].u_pend.g_flop.wr_ptr_r == u_mutant.g_pend[c].u_pend.g_flop.wr_ptr_r) &&
        (u_gold.g_pend[c].u_pend.g_flop.rd_ptr_r == u_mutant.g_pend[c].u_pend.g_flop.rd_ptr_r) &&
        (u_gold.g_pend[c].u_pend.g_flop.mem_r == u_mutant.g_pend[c].u_pend.g_flop.mem_r);
  end

  assign same_awq = (u_gold.u_awq.count_r == u_mutant.u_awq.count_r) &&
                    (u_gold.u_awq.g_flop.wr_ptr_r == u_mutant.u_awq.g_flop.wr_ptr_r) &&
                    (u_gold.u_awq.g_flop.rd_ptr_r == u_mutant.u_awq.g_flop.rd_ptr_r) &&
                    (u_gold.u_awq.g_flop.mem_r == u_mutant.u_awq.g_flop.mem_r);

  assign same_wq = (u_gold.u_wq.count_r == u_mutant.u_wq.count_r) &&
                   (u_gold.u_wq.g_flop.wr_ptr_r == u_mutant.u_wq.g_flop.wr_ptr_r) &&
                   (u_gold.u_wq.g_flop.rd_ptr_r == u_mutant.u_wq.g_flop.rd_ptr_r) &&
                   (u_gold.u_wq.g_flop.mem_r == u_mutant.u_wq.g_flop.mem_r);

  assign same_state = same_request && same_select && same_response && (&same_pend) &&
                      same_awq && same_wq;
  assign same_fault = (u_gold.act_fault_r == u_mutant.act_fault_r);

  // ---------------------------------------------------------------------------
  // Power-up state
  // ---------------------------------------------------------------------------
  // The copies start in the same arbitrary state and the reset input is free,
  // so the proof covers a reset in any cycle, the first one included.
  logic power_up_r = 1'b1;

  always_ff @(posedge i_clk) begin
    power_up_r <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  always_comb begin
    if (power_up_r) begin
      assume (same_state && same_fault);
    end
  end

  always_comb begin
    a_same_ports : assert (gold == mutant);
    a_same_state : assert (same_state);
    a_same_fault : assert (!u_gold.act_valid_r || same_fault);
  end

endmodule
