// =============================================================================
// tb_top.sv : top-level testbench of rdg_top
// =============================================================================

module tb_top;

  import rdg_pkg::*;
  import rdg_tb_pkg::*;
  import rdg_model_pkg::*;

  typedef bit [AXI_ADDR_W-1:0] addr_t;

  // ---------------------------------------------------------------------------
  // Build under test
  // ---------------------------------------------------------------------------
  // The build's file list defines RDG_BUILD_NOOPT or RDG_BUILD_LAYOUT
`ifdef RDG_BUILD_NOOPT
  localparam int BUILD_NUM_LANES    = 4;
  localparam int BUILD_FFT_MAX_LOG2 = 10;
  localparam bit BUILD_HEALTH_EN    = 1'b0;
  localparam bit BUILD_SINC_EN      = 1'b0;
  localparam bit BUILD_COMPOUND_EN  = 1'b0;
`elsif RDG_BUILD_LAYOUT
  localparam int BUILD_NUM_LANES    = 2;
  localparam int BUILD_FFT_MAX_LOG2 = 9;
  localparam bit BUILD_HEALTH_EN    = 1'b1;
  localparam bit BUILD_SINC_EN      = 1'b1;
  localparam bit BUILD_COMPOUND_EN  = 1'b1;
`else
  localparam int BUILD_NUM_LANES    = 4;
  localparam int BUILD_FFT_MAX_LOG2 = 10;
  localparam bit BUILD_HEALTH_EN    = 1'b1;
  localparam bit BUILD_SINC_EN      = 1'b1;
  localparam bit BUILD_COMPOUND_EN  = 1'b1;
`endif

  localparam bit [31:0] BUILD_WORD = {
    21'd0, BUILD_COMPOUND_EN, BUILD_SINC_EN, BUILD_HEALTH_EN, 4'(BUILD_FFT_MAX_LOG2), 1'b0, 3'(BUILD_NUM_LANES)
  };

  // ---------------------------------------------------------------------------
  // Register addresses
  // ---------------------------------------------------------------------------
  localparam bit [11:0] REG_ID           = 12'h000;
  localparam bit [11:0] REG_BUILD        = 12'h004;
  localparam bit [11:0] REG_CTRL         = 12'h008;
  localparam bit [11:0] REG_STATUS       = 12'h00C;
  localparam bit [11:0] REG_IRQ_STATUS   = 12'h010;
  localparam bit [11:0] REG_IRQ_ENABLE   = 12'h014;
  localparam bit [11:0] REG_RING_BASE_LO = 12'h040;
  localparam bit [11:0] REG_RING_BASE_HI = 12'h044;
  localparam bit [11:0] REG_RING_STRIDE  = 12'h048;
  localparam bit [11:0] REG_RING_SLOTS   = 12'h04C;
  localparam bit [11:0] REG_ACQ_LEN      = 12'h050;
  localparam bit [11:0] REG_ACQ_BLANK    = 12'h054;
  localparam bit [11:0] REG_ACQ_DC_SHIFT = 12'h058;
  localparam bit [11:0] REG_ACQ_NEXT_NUM = 12'h05C;
  localparam bit [11:0] REG_SLOT_STATE   = 12'h060;
  localparam bit [11:0] REG_FIR_COEF     = 12'h100;
  localparam bit [11:0] REG_CNT_ACQ_DONE = 12'h208;
  localparam bit [11:0] REG_CNT_ACQ_DROP = 12'h20C;
  localparam bit [11:0] REG_CNT_ACQ_DMG  = 12'h210;
  localparam bit [11:0] REG_CNT_SHORT    = 12'h218;
  localparam bit [11:0] REG_CNT_LOST     = 12'h21C;
  localparam bit [11:0] REG_CNT_DC_SAT   = 12'h220;
  localparam bit [11:0] REG_CNT_DDC_SAT  = 12'h224;
  localparam bit [11:0] REG_CH_SEL       = 12'h300;
  localparam bit [11:0] REG_CH_OVR       = 12'h304;
  localparam bit [11:0] REG_CH_DDC_SAT   = 12'h308;
  localparam bit [11:0] REG_CH_DC_SAT    = 12'h30C;

  localparam bit [31:0] CTRL_ACQ_EN      = 32'h0000_0002;
  localparam bit [31:0] CTRL_CNT_CLEAR   = 32'h0000_0400;

  // ---------------------------------------------------------------------------
  // Clock, interfaces and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  initial clk = 1'b0;
  always #6.25ns clk = ~clk;

  rdg_tb_ctl_if ctl (.i_clk(clk));
  rdg_axi_if axi (
      .i_clk  (clk),
      .i_rst_n(ctl.rst_n)
  );
  rdg_apb_if apb (
      .i_clk  (clk),
      .i_rst_n(ctl.rst_n)
  );
  rdg_afe_if afe (
      .i_clk  (clk),
      .i_rst_n(ctl.rst_n)
  );
  logic irq;

  // A gate-level netlist (RDG_GATE) has the build's parameters built in
  rdg_top #(
`ifndef RDG_GATE
      .NUM_LANES   (BUILD_NUM_LANES),
      .FFT_MAX_LOG2(BUILD_FFT_MAX_LOG2),
      .HEALTH_EN   (BUILD_HEALTH_EN),
      .SINC_EN     (BUILD_SINC_EN),
      .COMPOUND_EN (BUILD_COMPOUND_EN)
`endif
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (ctl.rst_n),
      .i_afe_data     (afe.data),
      .i_afe_ovr      (afe.ovr),
      .i_afe_frame    (afe.frame),
      .i_afe_acq_start(afe.acq_start),
      .i_apb_psel     (apb.psel),
      .i_apb_penable  (apb.penable),
      .i_apb_pwrite   (apb.pwrite),
      .i_apb_paddr    (apb.paddr),
      .i_apb_pwdata   (apb.pwdata),
      .i_apb_pstrb    (apb.pstrb),
      .i_apb_pprot    (apb.pprot),
      .o_apb_pready   (apb.pready),
      .o_apb_prdata   (apb.prdata),
      .o_apb_pslverr  (apb.pslverr),
      .o_axi_awid     (axi.awid),
      .o_axi_awaddr   (axi.awaddr),
      .o_axi_awlen    (axi.awlen),
      .o_axi_awsize   (axi.awsize),
      .o_axi_awburst  (axi.awburst),
      .o_axi_awvalid  (axi.awvalid),
      .i_axi_awready  (axi.awready),
      .o_axi_wdata    (axi.wdata),
      .o_axi_wstrb    (axi.wstrb),
      .o_axi_wlast    (axi.wlast),
      .o_axi_wvalid   (axi.wvalid),
      .i_axi_wready   (axi.wready),
      .i_axi_bid      (axi.bid),
      .i_axi_bresp    (axi.bresp),
      .i_axi_bvalid   (axi.bvalid),
      .o_axi_bready   (axi.bready),
      .o_axi_arid     (axi.arid),
      .o_axi_araddr   (axi.araddr),
      .o_axi_arlen    (axi.arlen),
      .o_axi_arsize   (axi.arsize),
      .o_axi_arburst  (axi.arburst),
      .o_axi_arvalid  (axi.arvalid),
      .i_axi_arready  (axi.arready),
      .i_axi_rid      (axi.rid),
      .i_axi_rdata    (axi.rdata),
      .i_axi_rresp    (axi.rresp),
      .i_axi_rlast    (axi.rlast),
      .i_axi_rvalid   (axi.rvalid),
      .o_axi_rready   (axi.rready),
      .o_irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Checkers
  // ---------------------------------------------------------------------------
  rdg_axi_checker u_axi_checker (
      .i_clk    (clk),
      .i_rst_n  (ctl.rst_n),
      .i_awid   (axi.awid),
      .i_awaddr (axi.awaddr),
      .i_awlen  (axi.awlen),
      .i_awsize (axi.awsize),
      .i_awburst(axi.awburst),
      .i_awvalid(axi.awvalid),
      .i_awready(axi.awready),
      .i_wdata  (axi.wdata),
      .i_wstrb  (axi.wstrb),
      .i_wlast  (axi.wlast),
      .i_wvalid (axi.wvalid),
      .i_wready (axi.wready),
      .i_bid    (axi.bid),
      .i_bresp  (axi.bresp),
      .i_bvalid (axi.bvalid),
      .i_bready (axi.bready),
      .i_arid   (axi.arid),
      .i_araddr (axi.araddr),
      .i_arlen  (axi.arlen),
      .i_arsize (axi.arsize),
      .i_arburst(axi.arburst),
      .i_arvalid(axi.arvalid),
      .i_arready(axi.arready),
      .i_rid    (axi.rid),
      .i_rdata  (axi.rdata),
      .i_rresp  (axi.rresp),
      .i_rlast  (axi.rlast),
      .i_rvalid (axi.rvalid),
      .i_rready (axi.rready)
  );

  rdg_apb_checker u_apb_checker (
      .i_clk    (clk),
      .i_rst_n  (ctl.rst_n),
      .i_psel   (apb.psel),
      .i_penable(apb.penable),
      .i_pwrite (apb.pwrite),
      .i_paddr  (apb.paddr),
      .i_pwdata (apb.pwdata),
      .i_pstrb  (apb.pstrb),
      .i_pready (apb.pready),
      .i_pslverr(apb.pslverr)
  );

  rdg_port_x_checker u_x_checker (
      .i_clk    (clk),
      .i_rst_n  (ctl.rst_n),
      .i_awid   (axi.awid),
      .i_awaddr (axi.awaddr),
      .i_awlen  (axi.awlen),
      .i_awvalid(axi.awvalid),
      .i_awready(axi.awready),
      .i_wstrb  (axi.wstrb),
      .i_wlast  (axi.wlast),
      .i_wvalid (axi.wvalid),
      .i_wready (axi.wready),
      .i_bvalid (axi.bvalid),
      .i_bready (axi.bready),
      .i_arid   (axi.arid),
      .i_araddr (axi.araddr),
      .i_arlen  (axi.arlen),
      .i_arvalid(axi.arvalid),
      .i_arready(axi.arready),
      .i_rvalid (axi.rvalid),
      .i_rready (axi.rready),
      .i_psel   (apb.psel),
      .i_penable(apb.penable),
      .i_pwrite (apb.pwrite),
      .i_prdata (apb.prdata),
      .i_pready (apb.pready),
      .i_pslverr(apb.pslverr),
      .i_irq    (irq)
  );

  // Port rules of the top level
  a_irq_in_reset :
  assert property (@(posedge clk) !ctl.rst_n |=> !irq)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("TOP: o_irq high after a reset edge");
  end
  a_ready_out_of_reset :
  assert property (@(posedge clk) ctl.rst_n && $past(ctl.rst_n) |-> axi.rready && axi.bready)
  else begin
    rdg_tb_pkg::assert_fails++;
    $error("TOP: RREADY or BREADY low out of reset");
  end

`ifdef VERILATOR
  // Assertions are held off until the first reset is released, because this
  // simulator starts the reset pin itself from a random value. $assertoff here
  // turns every assertion off, not only the DUT's.
  initial begin
    $assertoff(0, u_dut);
    @(posedge ctl.rst_n);
    $asserton(0, u_dut);
  end
`endif

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  rdg_tb_env    env;
  rdg_acq_model acq;
  rdg_tb_cov    cov;
  int           errors;
  int           wr_outstanding_peak;
  int           reset_cycles = 8;
  int           idle_cycles = 4000;
  string        test_name = "reg_reset";

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // The tests are methods of a class, not tasks of the module. Verilator
  // inlines every module task into its caller, which put all of them into one
  // C++ function too large to compile optimized, and it keeps each class
  // method a function of its own.
  class top_tests;
    `include "rdg_top_tests.svh"
    `include "rdg_top_tests_grid.svh"
    `include "rdg_top_tests_health.svh"
    `include "rdg_top_random.svh"
    `include "rdg_top_tests_limits.svh"
    `include "rdg_top_tests_review.svh"
    `include "rdg_top_tests_err.svh"
    `include "rdg_top_tests_corner.svh"
  endclass

  top_tests tests;

  // ---------------------------------------------------------------------------
  // Cover points of the test plan, sampled in every test
  // ---------------------------------------------------------------------------
  logic  rst_n_prev;
  int    afe_phase;
  addr_t acq_aw_addr[$];
  addr_t acq_b_addr;
  bit    acq_b_error;
  bit    acq_b_header;
  addr_t wr_aw_addr[$];
  bit    wr_aw_acq[$];
  bit    wr_first_short[$];
  bit    w_in_burst;
  bit    header_short;
  bit    irq_drop_read;

  // Lost sync in a record has no port event of its own (section 4 of the
  // test plan), so it is taken from the block, which a netlist does not name
  logic lost_in_record;
`ifdef RDG_GATE
  assign lost_in_record = 1'b0;
`else
  assign lost_in_record = u_dut.evt_lost_sync && u_dut.acq_active;
`endif

  function automatic bit slot_base(addr_t addr);
    return acq.ring_stride != 0 && addr >= acq.ring_base && (addr - acq.ring_base) % acq.ring_stride == 0;
  endfunction

  always @(posedge clk) begin
    if (cov != null) begin
      cov.sample_ports(ctl.rst_n && axi.awvalid && !axi.awready, ctl.rst_n && axi.wvalid && !axi.wready,
                       int'(u_axi_checker.rd_outstanding_r) == MAX_OUTSTANDING,
                       int'(u_axi_checker.wr_outstanding_r) == MAX_OUTSTANDING,
                       ctl.rst_n && !rst_n_prev && apb.psel && apb.penable,
                       ctl.rst_n && !rst_n_prev && apb.psel && !apb.penable,
                       apb.psel && apb.penable && apb.pready && apb.pslverr);
      cov.sample_plan(ctl.rst_n && afe.acq_start && !afe.frame && afe_phase == AFE_PHASES - 2,
                      header_short, lost_in_record, irq_drop_read, acq_b_error && !acq_b_header,
                      acq_b_error && acq_b_header,
                      !ctl.rst_n && rst_n_prev && apb.psel,
                      !ctl.rst_n && rst_n_prev && (u_axi_checker.rd_outstanding_r != 0 ||
                                                   u_axi_checker.wr_outstanding_r != 0));
    end
    if (int'(u_axi_checker.wr_outstanding_r) > wr_outstanding_peak)
      wr_outstanding_peak <= int'(u_axi_checker.wr_outstanding_r);
    afe_phase  <= afe.frame ? 0 : afe_phase + 1;
    rst_n_prev <= ctl.rst_n;
  end

  initial begin
    ctl.rst_n = 1'b0;
    cov = new();
    env = new(ctl, axi, apb, afe);
    acq = new();
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));
    void'($value$plusargs("IDLE_CYCLES=%d", idle_cycles));
    env.start();
    env.reset(reset_cycles);
    if (test_name == "idle") run_idle();
    else tests.run_test(test_name);
    env.finish(errors);
  end

  // ---------------------------------------------------------------------------
  // Idle block after reset
  // ---------------------------------------------------------------------------
  // Only quiet AFE frames reach the block, and no register is written, so the
  // AXI outputs and the interrupt must stay low (datasheet 2.2)
  task automatic run_idle();
    $display("TEST idle");
    repeat (idle_cycles) begin
      @(negedge clk);
      if (axi.awvalid || axi.wvalid || axi.arvalid || irq) begin
        errors++;
        $error("IDLE: AXI valid or o_irq high in cycle %0d without a register write", ctl.cycle);
      end
    end
  endtask

  // Made in a process of its own, after the one above, so that making it
  // leaves the random sequence of the test's own process unchanged. Poppy
  // also seeds that process differently when the module holds no variable
  // with an initial value, which test_name keeps.
  initial tests = new();

  // Address of each acquisition write burst, in the order of its response
  always @(posedge clk) begin
    acq_b_error  = 1'b0;
    acq_b_header = 1'b0;
    if (!ctl.rst_n) begin
      acq_aw_addr.delete();
    end else begin
      if (axi.bvalid && axi.bready && axi.bid == WR_ID_ACQ && acq_aw_addr.size() > 0) begin
        acq_b_addr   = acq_aw_addr.pop_front();
        acq_b_error  = axi.bresp == AXI_RESP_SLVERR;
        acq_b_header = slot_base(acq_b_addr);
      end
      if (axi.awvalid && axi.awready && axi.awid == WR_ID_ACQ) acq_aw_addr.push_back(axi.awaddr);
    end
  end

  // Short-frame flag (bit 0 of header word 1) in the first beat of each
  // header burst. W bursts follow the AW order, and a first beat may come
  // before its address.
  always @(posedge clk) begin
    header_short = 1'b0;
    if (!ctl.rst_n) begin
      wr_aw_addr.delete();
      wr_aw_acq.delete();
      wr_first_short.delete();
      w_in_burst = 1'b0;
    end else begin
      if (axi.awvalid && axi.awready) begin
        wr_aw_addr.push_back(axi.awaddr);
        wr_aw_acq.push_back(axi.awid == WR_ID_ACQ);
      end
      if (axi.wvalid && axi.wready) begin
        if (!w_in_burst) wr_first_short.push_back(axi.wstrb[4] && axi.wdata[32]);
        w_in_burst = !axi.wlast;
      end
      while (wr_aw_addr.size() > 0 && wr_first_short.size() > 0) begin
        if (wr_aw_acq[0] && wr_first_short[0] && slot_base(wr_aw_addr[0])) header_short = 1'b1;
        void'(wr_aw_addr.pop_front());
        void'(wr_aw_acq.pop_front());
        void'(wr_first_short.pop_front());
      end
    end
  end

  // A completed read of IRQ_STATUS that shows ACQ_DROP
  always @(posedge clk) begin
    irq_drop_read = ctl.rst_n && apb.psel && apb.penable && apb.pready && !apb.pwrite &&
                    apb.paddr == REG_IRQ_STATUS && apb.prdata[3];
  end

endmodule
