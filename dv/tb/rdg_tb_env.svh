// =============================================================================
// rdg_tb_env.svh : testbench components, reset and watchdog
// =============================================================================

class rdg_tb_env;

  virtual rdg_tb_ctl_if ctl;
  rdg_axi_mem           mem;
  rdg_apb_drv           apb;
  rdg_afe_drv           afe;
  rdg_scoreboard        sb;
  rdg_bus_monitor       mon;
  longint               max_cycles = 200_000;
  int                   resets;
  // Read by the tests through the class handle
  /* verilator lint_off UNUSEDSIGNAL */
  longint               release_cycle;
  /* verilator lint_on UNUSEDSIGNAL */

  function new(virtual rdg_tb_ctl_if control, virtual rdg_axi_if axi, virtual rdg_apb_if apb_vif,
               virtual rdg_afe_if afe_vif);
    ctl      = control;
    sb       = new();
    mem      = new(axi);
    mem.sb   = sb;
    apb      = new(apb_vif);
    afe      = new(afe_vif);
    afe.ctl  = control;
    mon      = new(axi, apb_vif, afe_vif);
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    void'($value$plusargs("SB_REPORTS=%d", sb.max_reports));
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Reset is asserted right after a clock edge and released half a cycle
  // before the edge that samples it high. Releasing it in the same time step
  // as an edge would let concurrent assertions see it high in that edge's
  // observed region while the registers still took their reset values.
  // release_reset() returns right after the edge that samples the reset high,
  // so the caller drives the first normal cycle.
  task reset(int cycles = 8);
    assert_reset();
    release_reset(cycles);
  endtask

  function void assert_reset();
    ctl.rst_n <= 1'b0;
  endfunction

  // With start_pulse the AFE start input is high in the first normal cycle
  task release_reset(int cycles, bit start_pulse = 1'b0);
    repeat (cycles) @(posedge ctl.i_clk);
    @(negedge ctl.i_clk);
    ctl.rst_n <= 1'b1;
    afe.force_start = start_pulse;
    @(posedge ctl.i_clk);
    release_cycle = ctl.cycle;
    resets++;
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge ctl.i_clk);
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog and result
  // ---------------------------------------------------------------------------
  task watchdog();
    wait (ctl.cycle >= max_cycles);
    $display("TEST FAILED: watchdog expired after %0d cycles", max_cycles);
    $fatal(1, "cycle watchdog");
  endtask

  function int error_count();
    return sb.errors + apb.errors + mem.errors + mon.errors + assert_fails;
  endfunction

  function void finish(int extra_errors = 0);
    int total = error_count() + extra_errors;
    sb.report();
    $display("AXI memory: %0d read and %0d write bursts (%0d and %0d with error responses)",
             mem.rd_bursts, mem.wr_bursts, mem.rd_err_bursts, mem.wr_err_bursts);
    $display("Job end: %0d status writes, the latest %0d cycles after its last response or event",
             mon.status_writes, mon.worst_gap);
    $display("Ended at cycle %0d", ctl.cycle);
    if (total == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", total);
      $fatal(1, "test failed");
    end
  endfunction

  task start();
    apb.drive_idle();
    fork
      mem.run();
      afe.run();
      mon.run();
      watchdog();
    join_none
  endtask

endclass
