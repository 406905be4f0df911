// =============================================================================
// tb_selftest.sv : testbench components checked against each other
// =============================================================================

module tb_selftest;

  import rdg_pkg::*;
  import rdg_tb_pkg::*;

  localparam int STUB_REGS = 16;
  localparam int STUB_MAPPED = STUB_REGS * 4;

  // ---------------------------------------------------------------------------
  // Clock and interfaces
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

  // ---------------------------------------------------------------------------
  // APB completer stub
  // ---------------------------------------------------------------------------
  logic [APB_DATA_W-1:0] stub_regs[STUB_REGS];
  logic                  stub_mapped;
  logic [$clog2(STUB_REGS)-1:0] stub_index;

  assign stub_mapped  = int'(apb.paddr) < STUB_MAPPED;
  assign stub_index   = apb.paddr[2+:$clog2(STUB_REGS)];
  assign apb.pready   = ctl.rst_n;
  assign apb.pslverr  = apb.psel && apb.penable && !stub_mapped;
  assign apb.prdata   = stub_mapped ? stub_regs[stub_index] : '0;

  always_ff @(posedge clk) begin
    if (!ctl.rst_n) begin
      foreach (stub_regs[i]) stub_regs[i] <= APB_DATA_W'(i);
    end else if (apb.psel && apb.penable && apb.pwrite && stub_mapped) begin
      for (int b = 0; b < APB_DATA_W / 8; b++)
        if (apb.pstrb[b]) stub_regs[stub_index][8*b+:8] <= apb.pwdata[8*b+:8];
    end
  end

  // ---------------------------------------------------------------------------
  // AFE monitor
  // ---------------------------------------------------------------------------
  afe_instant_t seen[$];
  afe_instant_t current;
  int           current_cycles;
  bit           current_valid;

  initial forever begin
    @(posedge clk);
    if (afe.frame) begin
      if (current_valid) begin
        current.frame_cycles = current_cycles;
        seen.push_back(current);
      end
      current        = rdg_afe_drv::quiet();
      current_cycles = 0;
      current_valid  = 1'b1;
    end
    if (current_valid) begin
      for (int lane = 0; lane < AFE_LANES; lane++) begin
        current.sample[AFE_PHASES*lane+current_cycles] = afe.data[lane];
        current.ovr[AFE_PHASES*lane+current_cycles]    = afe.ovr[lane];
      end
      if (afe.acq_start) current.start_phase = current_cycles;
      current_cycles++;
      if (current_cycles == 2 * AFE_PHASES) begin
        // missing strobe: the monitor's instant spans two
        current.frame_cycles = current_cycles;
        seen.push_back(current);
        current_valid = 1'b0;
      end
    end
  end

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

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  rdg_tb_env        env;
  rdg_axi_requester req;
  int               errors;

  typedef bit [AXI_ADDR_W-1:0] addr_t;

  localparam addr_t REGION_OK  = 40'h00_1000_0000;
  localparam addr_t REGION_SLV = 40'h00_2000_0000;
  localparam addr_t REGION_DEC = 40'h00_3000_0000;
  localparam addr_t REGION_RST = 40'h00_4000_0000;

  function automatic addr_t burst_addr(addr_t region, int len);
    int page = $urandom_range(3, 0);
    int max_beat = 128 - (len + 1);
    return region + addr_t'(page * 4096 + $urandom_range(max_beat, 0) * AXI_BEAT_BYTES);
  endfunction

  task automatic axi_round(addr_t region, bit [1:0] resp, int bursts);
    for (int i = 0; i < bursts; i++) begin
      int len = $urandom_range(BURST_BEATS - 1, 0);
      req.queue_write(AXI_ID_W'($urandom), burst_addr(region, len), len, resp);
    end
    while (!req.idle()) @(posedge clk);
    for (int i = 0; i < bursts; i++) begin
      int len = $urandom_range(BURST_BEATS - 1, 0);
      req.queue_read(AXI_ID_W'($urandom), burst_addr(region, len), len, resp);
    end
    while (!req.idle()) @(posedge clk);
  endtask

  task automatic test_axi();
    env.sb.allow('0, '1, "self-test");
    env.mem.add_error(REGION_SLV, REGION_SLV + 40'h10000, AXI_RESP_SLVERR, 1'b1, 1'b1);
    env.mem.add_error(REGION_DEC, REGION_DEC + 40'h10000, AXI_RESP_DECERR, 1'b1, 1'b1);
    axi_round(REGION_OK, AXI_RESP_OKAY, 200);
    axi_round(REGION_SLV, AXI_RESP_SLVERR, 40);
    axi_round(REGION_DEC, AXI_RESP_DECERR, 40);
    env.mem.set_throughput_mode();
    axi_round(REGION_OK, AXI_RESP_OKAY, 100);

    // Reset with bursts in flight drops them all
    for (int i = 0; i < 60; i++) begin
      int len = $urandom_range(BURST_BEATS - 1, 0);
      req.queue_write(AXI_ID_W'($urandom), burst_addr(REGION_RST, len), len, AXI_RESP_OKAY);
      req.queue_read(AXI_ID_W'($urandom), burst_addr(REGION_OK, len), len, AXI_RESP_OKAY);
    end
    env.wait_cycles($urandom_range(400, 100));
    if (req.outstanding_reads() == 0) begin
      errors++;
      $error("self-test: no read in flight when reset was applied");
    end
    // The queues are cleared inside reset, because the requester may present
    // a queued request in the first cycle after the release. They are
    // cleared one edge into reset, so that a response taken at the edge
    // before it still finds its request in whichever order the processes run.
    env.assert_reset();
    env.wait_cycles(1);
    req.clear();
    env.release_reset(4);
    env.wait_cycles(200);
    axi_round(REGION_OK, AXI_RESP_OKAY, 50);
    $display("AXI self-test: %0d writes, %0d reads, %0d responses out of issue order",
             req.wr_done, req.rd_done, req.out_of_order);
    if (req.out_of_order == 0) begin
      errors++;
      $error("self-test: the memory model never reordered responses across IDs");
    end
  endtask

  task automatic test_apb();
    bit [APB_DATA_W-1:0] value;
    bit [APB_DATA_W-1:0] model[STUB_REGS];
    foreach (model[i]) model[i] = APB_DATA_W'(i);
    for (int n = 0; n < 300; n++) begin
      int index = $urandom_range(STUB_REGS - 1, 0);
      bit [3:0] strb = 4'($urandom);
      bit [31:0] data = $urandom;
      case ($urandom_range(2, 0))
        0: begin
          env.apb.write(12'(4 * index), data, strb);
          for (int b = 0; b < 4; b++) if (strb[b]) model[index][8*b+:8] = data[8*b+:8];
        end
        1: env.apb.read_check(12'(4 * index), model[index]);
        default: env.apb.write(12'(STUB_MAPPED + 4 * $urandom_range(100, 0)), data, strb, 1'b1);
      endcase
    end

    // Access phase in the first cycle out of reset
    env.reset(3);
    env.apb.read_check(12'h004, 32'd1, '1, 1'b0, "first cycle after reset");
    fork
      env.apb.read(12'h008, value);
      begin
        @(posedge clk);
        env.reset(3);
      end
    join
    if (value != 32'd2) begin
      errors++;
      $error("self-test: APB read held over reset gave %h", value);
    end
  endtask

  task automatic test_afe();
    afe_instant_t instant;
    afe_instant_t sent[$];
    int first;
    int k0;
    env.afe.drain();
    env.wait_cycles(8);
    seen.delete();
    first = env.afe.played.size();
    for (int n = 0; n < 64; n++) begin
      instant = rdg_afe_drv::noise(8000);
      foreach (instant.ovr[ch]) instant.ovr[ch] = ($urandom_range(15, 0) == 0);
      if (n == 5) instant.start_phase = 2;
      if (n == 20) instant.frame_cycles = 3;
      if (n == 40) instant.strobe = 1'b0;
      env.afe.push(instant);
      sent.push_back(instant);
    end
    env.afe.drain();
    env.wait_cycles(12);
    k0 = -1;
    foreach (seen[k]) if (k0 < 0 && seen[k].sample == sent[0].sample) k0 = k;
    if (k0 < 0) begin
      errors++;
      $error("self-test: AFE monitor never saw the first instant");
      return;
    end
    for (int n = 0, k = k0; n < 64; n++, k++) begin
      afe_instant_t expected = sent[n];
      if (k >= seen.size()) begin
        errors++;
        $error("self-test: AFE monitor saw %0d instants", seen.size());
        break;
      end
      if (n == 39) begin
        // the instant without a strobe is folded into this one by the monitor
        if (seen[k].frame_cycles != 2 * AFE_PHASES) begin
          errors++;
          $error("self-test: missing strobe not seen");
        end
        n++;
        continue;
      end
      if (seen[k].frame_cycles != expected.frame_cycles || seen[k].start_phase != expected.start_phase) begin
        errors++;
        $error("self-test: AFE instant %0d framing %0d/%0d", n, seen[k].frame_cycles, seen[k].start_phase);
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (ch % AFE_PHASES >= expected.frame_cycles) continue;
        if (seen[k].sample[ch] != expected.sample[ch] || seen[k].ovr[ch] != expected.ovr[ch]) begin
          errors++;
          $error("self-test: AFE instant %0d channel %0d", n, ch);
          break;
        end
      end
    end
    if (env.afe.played.size() - first < 64) begin
      errors++;
      $error("self-test: AFE log holds %0d instants", env.afe.played.size() - first);
    end
  endtask

  initial begin
    ctl.rst_n = 1'b0;
    env = new(ctl, axi, apb, afe);
    env.max_cycles = 100_000;
    env.mon.block_rules = 1'b0;
    req = new(axi);
    env.start();
    req.run();
    env.reset(8);
    test_axi();
    test_apb();
    test_afe();
    env.finish(errors + req.errors);
  end

endmodule
