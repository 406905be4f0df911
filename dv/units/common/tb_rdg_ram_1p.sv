// =============================================================================
// tb_rdg_ram_1p.sv : testbench of the one-port RAM wrapper
// =============================================================================

module tb_rdg_ram_1p;

  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int NUM_CHECKERS = 10;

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
  rdg_ram_1p_checker #(
      .WIDTH (8),
      .DEPTH (16),
      .CYCLES(CYCLES)
  ) u_check_8x16 (
      .i_clk   (i_clk),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  rdg_ram_1p_checker #(
      .WIDTH (36),
      .DEPTH (100),
      .CYCLES(CYCLES)
  ) u_check_36x100 (
      .i_clk   (i_clk),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  rdg_ram_1p_checker #(
      .WIDTH (16),
      .DEPTH (256),
      .CYCLES(CYCLES)
  ) u_check_16x256 (
      .i_clk   (i_clk),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  rdg_ram_1p_checker #(
      .WIDTH (36),
      .DEPTH (3000),
      .CYCLES(CYCLES)
  ) u_check_36x3000 (
      .i_clk   (i_clk),
      .o_done  (done[3]),
      .o_errors(errors[3])
  );

  rdg_ram_1p_checker #(
      .WIDTH (32),
      .DEPTH (8192),
      .CYCLES(CYCLES)
  ) u_check_32x8192 (
      .i_clk   (i_clk),
      .o_done  (done[4]),
      .o_errors(errors[4])
  );

  rdg_ram_1p_checker #(
      .WIDTH (100),
      .DEPTH (600),
      .CYCLES(CYCLES)
  ) u_check_100x600 (
      .i_clk   (i_clk),
      .o_done  (done[5]),
      .o_errors(errors[5])
  );

  rdg_ram_1p_checker #(
      .WIDTH (64),
      .DEPTH (1024),
      .CYCLES(CYCLES)
  ) u_check_64x1024 (
      .i_clk   (i_clk),
      .o_done  (done[6]),
      .o_errors(errors[6])
  );

  // Shapes of the FFT delay lines, output buffers and exponent tables
  rdg_ram_1p_checker #(
      .WIDTH (72),
      .DEPTH (1024),
      .CYCLES(CYCLES)
  ) u_check_72x1024 (
      .i_clk   (i_clk),
      .o_done  (done[7]),
      .o_errors(errors[7])
  );

  rdg_ram_1p_checker #(
      .WIDTH (72),
      .DEPTH (64),
      .CYCLES(CYCLES)
  ) u_check_72x64 (
      .i_clk   (i_clk),
      .o_done  (done[8]),
      .o_errors(errors[8])
  );

  rdg_ram_1p_checker #(
      .WIDTH (8),
      .DEPTH (1024),
      .CYCLES(CYCLES)
  ) u_check_8x1024 (
      .i_clk   (i_clk),
      .o_done  (done[9]),
      .o_errors(errors[9])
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
