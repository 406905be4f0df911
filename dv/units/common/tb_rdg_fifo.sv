// =============================================================================
// tb_rdg_fifo.sv : testbench of the common FIFO
// =============================================================================

module tb_rdg_fifo;

  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int NUM_CHECKERS = 6;

  logic i_clk;
  logic done  [NUM_CHECKERS];
  int   errors[NUM_CHECKERS];

  // ---------------------------------------------------------------------------
  // Clock and watchdog
  // ---------------------------------------------------------------------------
  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = !i_clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge i_clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  // ---------------------------------------------------------------------------
  // Sizes under test
  // ---------------------------------------------------------------------------
  rdg_fifo_checker #(
      .WIDTH (8),
      .DEPTH (4),
      .CYCLES(CYCLES)
  ) u_check_8x4 (
      .i_clk   (i_clk),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  rdg_fifo_checker #(
      .WIDTH (8),
      .DEPTH (5),
      .CYCLES(CYCLES)
  ) u_check_8x5 (
      .i_clk   (i_clk),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  rdg_fifo_checker #(
      .WIDTH (32),
      .DEPTH (16),
      .CYCLES(CYCLES)
  ) u_check_32x16 (
      .i_clk   (i_clk),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  rdg_fifo_checker #(
      .WIDTH (36),
      .DEPTH (200),
      .CYCLES(CYCLES)
  ) u_check_36x200 (
      .i_clk   (i_clk),
      .o_done  (done[3]),
      .o_errors(errors[3])
  );

  rdg_fifo_checker #(
      .WIDTH (40),
      .DEPTH (130),
      .CYCLES(CYCLES)
  ) u_check_40x130 (
      .i_clk   (i_clk),
      .o_done  (done[4]),
      .o_errors(errors[4])
  );

  rdg_fifo_checker #(
      .WIDTH (20),
      .DEPTH (300),
      .CYCLES(CYCLES)
  ) u_check_20x300 (
      .i_clk   (i_clk),
      .o_done  (done[5]),
      .o_errors(errors[5])
  );

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------
  initial begin
    int total;
    for (int i = 0; i < NUM_CHECKERS; i++) begin
      wait (done[i] === 1'b1);
    end
    total = 0;
    for (int i = 0; i < NUM_CHECKERS; i++) begin
      total += errors[i];
    end
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
      $error("%0d errors", total);
    end
    $finish;
  end

endmodule
