// =============================================================================
// tb_reset_x.sv : control outputs known after reset from an unknown start
// =============================================================================

module tb_reset_x;

  import rdg_pkg::*;

  // ---------------------------------------------------------------------------
  // Run lengths
  // ---------------------------------------------------------------------------
  // Every register starts unknown, as no random start is drawn. Reset is held
  // for RESET_CYCLES rising edges, then the outputs are watched for
  // CHECK_CYCLES cycles with the AFE port framing and three APB accesses.
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 2000;
  localparam int NUM_CONTROLS = 8;

  localparam bit [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam bit [APB_ADDR_W-1:0] ADDR_UNMAPPED = 12'hFFC;

  // ---------------------------------------------------------------------------
  // Clock, ports and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  initial clk = 1'b0;
  always #6.25ns clk = ~clk;

  logic                               rst_n;
  logic [   AFE_LANES-1:0][ADC_W-1:0] afe_data;
  logic [   AFE_LANES-1:0]            afe_ovr;
  logic                               afe_frame;
  logic                               afe_acq_start;
  logic                               apb_psel;
  logic                               apb_penable;
  logic                               apb_pwrite;
  logic [  APB_ADDR_W-1:0]            apb_paddr;
  logic [  APB_DATA_W-1:0]            apb_pwdata;
  logic [APB_DATA_W/8-1:0]            apb_pstrb;
  logic                               apb_pready;
  logic [  APB_DATA_W-1:0]            apb_prdata;
  logic                               apb_pslverr;
  logic [    AXI_ID_W-1:0]            axi_awid;
  logic [  AXI_ADDR_W-1:0]            axi_awaddr;
  logic [   AXI_LEN_W-1:0]            axi_awlen;
  logic [             2:0]            axi_awsize;
  logic [             1:0]            axi_awburst;
  logic                               axi_awvalid;
  logic [  AXI_DATA_W-1:0]            axi_wdata;
  logic [  AXI_STRB_W-1:0]            axi_wstrb;
  logic                               axi_wlast;
  logic                               axi_wvalid;
  logic                               axi_bready;
  logic [    AXI_ID_W-1:0]            axi_arid;
  logic [  AXI_ADDR_W-1:0]            axi_araddr;
  logic [   AXI_LEN_W-1:0]            axi_arlen;
  logic [             2:0]            axi_arsize;
  logic [             1:0]            axi_arburst;
  logic                               axi_arvalid;
  logic                               axi_rready;
  logic                               irq;

  // A gate-level netlist (RDG_GATE) has the layout build's parameters built in
  rdg_top #(
`ifndef RDG_GATE
      .NUM_LANES   (2),
      .FFT_MAX_LOG2(9),
      .HEALTH_EN   (1'b1),
      .SINC_EN     (1'b1),
      .COMPOUND_EN (1'b1)
`endif
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_afe_data     (afe_data),
      .i_afe_ovr      (afe_ovr),
      .i_afe_frame    (afe_frame),
      .i_afe_acq_start(afe_acq_start),
      .i_apb_psel     (apb_psel),
      .i_apb_penable  (apb_penable),
      .i_apb_pwrite   (apb_pwrite),
      .i_apb_paddr    (apb_paddr),
      .i_apb_pwdata   (apb_pwdata),
      .i_apb_pstrb    (apb_pstrb),
      .i_apb_pprot    (3'b000),
      .o_apb_pready   (apb_pready),
      .o_apb_prdata   (apb_prdata),
      .o_apb_pslverr  (apb_pslverr),
      .o_axi_awid     (axi_awid),
      .o_axi_awaddr   (axi_awaddr),
      .o_axi_awlen    (axi_awlen),
      .o_axi_awsize   (axi_awsize),
      .o_axi_awburst  (axi_awburst),
      .o_axi_awvalid  (axi_awvalid),
      .i_axi_awready  (1'b1),
      .o_axi_wdata    (axi_wdata),
      .o_axi_wstrb    (axi_wstrb),
      .o_axi_wlast    (axi_wlast),
      .o_axi_wvalid   (axi_wvalid),
      .i_axi_wready   (1'b1),
      .i_axi_bid      ('0),
      .i_axi_bresp    (2'b00),
      .i_axi_bvalid   (1'b0),
      .o_axi_bready   (axi_bready),
      .o_axi_arid     (axi_arid),
      .o_axi_araddr   (axi_araddr),
      .o_axi_arlen    (axi_arlen),
      .o_axi_arsize   (axi_arsize),
      .o_axi_arburst  (axi_arburst),
      .o_axi_arvalid  (axi_arvalid),
      .i_axi_arready  (1'b1),
      .i_axi_rid      ('0),
      .i_axi_rdata    ('0),
      .i_axi_rresp    (2'b00),
      .i_axi_rlast    (1'b0),
      .i_axi_rvalid   (1'b0),
      .o_axi_rready   (axi_rready),
      .o_irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Control outputs
  // ---------------------------------------------------------------------------
  logic  [NUM_CONTROLS-1:0] control;
  string                    control_name[NUM_CONTROLS];

  assign control = {
    axi_awvalid, axi_wvalid, axi_bready, axi_arvalid, axi_rready, apb_pready, apb_pslverr, irq
  };

  initial begin
    control_name = '{
        "o_irq",
        "o_apb_pslverr",
        "o_apb_pready",
        "o_axi_rready",
        "o_axi_arvalid",
        "o_axi_bready",
        "o_axi_wvalid",
        "o_axi_awvalid"
    };
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int errors;
  int cycle;

  // Outputs are sampled at the falling edge, half a cycle after the inputs
  // and registers move
  task automatic check_known(string phase);
    for (int bit_index = 0; bit_index < NUM_CONTROLS; bit_index++) begin
      if ($isunknown(control[bit_index])) begin
        errors++;
        if (errors <= 20) begin
          $error("%s cycle %0d: %s is %b", phase, cycle, control_name[bit_index],
                 control[bit_index]);
        end
      end
    end
  endtask

  // Every output but PSLVERR is low while reset is sampled low
  task automatic check_reset_levels();
    logic [NUM_CONTROLS-1:0] must_be_low;
    must_be_low = 8'b1111_1101;
    for (int bit_index = 0; bit_index < NUM_CONTROLS; bit_index++) begin
      if (must_be_low[bit_index] && control[bit_index] !== 1'b0) begin
        errors++;
        if (errors <= 20) begin
          $error("reset cycle %0d: %s is %b, not 0", cycle, control_name[bit_index],
                 control[bit_index]);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // One frame strobe every four cycles, with zero samples
  always @(negedge clk) begin
    afe_frame <= (cycle % AFE_PHASES) == 0;
  end

  task automatic apb_access(bit write, bit [APB_ADDR_W-1:0] addr);
    @(negedge clk);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= addr;
    apb_pwdata  <= 32'h0000_0001;
    @(negedge clk);
    apb_penable <= 1'b1;
    @(negedge clk);
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
  endtask

  initial begin
    rst_n         = 1'b0;
    afe_data      = '0;
    afe_ovr       = '0;
    afe_frame     = 1'b0;
    afe_acq_start = 1'b0;
    apb_psel      = 1'b0;
    apb_penable   = 1'b0;
    apb_pwrite    = 1'b0;
    apb_paddr     = '0;
    apb_pwdata    = '0;
    apb_pstrb     = '1;
    errors        = 0;
    cycle         = 0;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    int reset_cycles;
    reset_cycles = RESET_CYCLES;
    void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));

    // Reset, checked from the first edge on
    repeat (reset_cycles) begin
      @(negedge clk);
      check_known("reset");
      check_reset_levels();
    end
    rst_n <= 1'b1;

    fork
      begin
        repeat (CHECK_CYCLES) begin
          @(negedge clk);
          check_known("run");
        end
      end
      begin
        repeat (20) @(negedge clk);
        apb_access(1'b0, ADDR_ID);
        apb_access(1'b0, ADDR_UNMAPPED);
        apb_access(1'b1, ADDR_ID);
      end
    join

    $display("RESET X: %0d reset cycles, %0d checked cycles, %0d unknown or wrong control bits",
             reset_cycles, CHECK_CYCLES, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
