// =============================================================================
// tb_rdg_ram_macros.sv : testbench of every SRAM macro shape the wrappers pick
// =============================================================================

module tb_rdg_ram_macros;

  localparam int CYCLES = 4000;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int NUM_CHECKERS = 20;

  logic i_clk;
  logic done   [NUM_CHECKERS];
  int   errors [NUM_CHECKERS];
  int   mapping_errors;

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

  task automatic check_shape(input string name, input int width, input int depth,
                             input int expected_width, input int expected_depth);
    if (width != expected_width || depth != expected_depth) begin
      mapping_errors++;
      $error("%s maps to %0dx%0d, expected %0dx%0d", name, depth, width, expected_depth,
             expected_width);
    end
  endtask

  // ---------------------------------------------------------------------------
  // One size per macro shape
  // ---------------------------------------------------------------------------
  rdg_ram_1p_checker #(
      .WIDTH (65),
      .DEPTH (64),
      .CYCLES(CYCLES)
  ) u_check_1p_65x64 (
      .i_clk   (i_clk),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  rdg_ram_1p_checker #(
      .WIDTH (65),
      .DEPTH (65),
      .CYCLES(CYCLES)
  ) u_check_1p_65x65 (
      .i_clk   (i_clk),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  rdg_ram_1p_checker #(
      .WIDTH (17),
      .DEPTH (241),
      .CYCLES(CYCLES)
  ) u_check_1p_17x241 (
      .i_clk   (i_clk),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  rdg_ram_1p_checker #(
      .WIDTH (33),
      .DEPTH (125),
      .CYCLES(CYCLES)
  ) u_check_1p_33x125 (
      .i_clk   (i_clk),
      .o_done  (done[3]),
      .o_errors(errors[3])
  );

  rdg_ram_1p_checker #(
      .WIDTH (49),
      .DEPTH (84),
      .CYCLES(CYCLES)
  ) u_check_1p_49x84 (
      .i_clk   (i_clk),
      .o_done  (done[4]),
      .o_errors(errors[4])
  );

  rdg_ram_1p_checker #(
      .WIDTH (2),
      .DEPTH (2049),
      .CYCLES(CYCLES)
  ) u_check_1p_2x2049 (
      .i_clk   (i_clk),
      .o_done  (done[5]),
      .o_errors(errors[5])
  );

  rdg_ram_1p_checker #(
      .WIDTH (9),
      .DEPTH (456),
      .CYCLES(CYCLES)
  ) u_check_1p_9x456 (
      .i_clk   (i_clk),
      .o_done  (done[6]),
      .o_errors(errors[6])
  );

  rdg_ram_1p_checker #(
      .WIDTH (25),
      .DEPTH (257),
      .CYCLES(CYCLES)
  ) u_check_1p_25x257 (
      .i_clk   (i_clk),
      .o_done  (done[7]),
      .o_errors(errors[7])
  );

  rdg_ram_1p_checker #(
      .WIDTH (49),
      .DEPTH (257),
      .CYCLES(CYCLES)
  ) u_check_1p_49x257 (
      .i_clk   (i_clk),
      .o_done  (done[8]),
      .o_errors(errors[8])
  );

  rdg_ram_1p_checker #(
      .WIDTH (2),
      .DEPTH (2561),
      .CYCLES(CYCLES)
  ) u_check_1p_2x2561 (
      .i_clk   (i_clk),
      .o_done  (done[9]),
      .o_errors(errors[9])
  );

  rdg_ram_1p_checker #(
      .WIDTH (9),
      .DEPTH (513),
      .CYCLES(CYCLES)
  ) u_check_1p_9x513 (
      .i_clk   (i_clk),
      .o_done  (done[10]),
      .o_errors(errors[10])
  );

  rdg_ram_1p_checker #(
      .WIDTH (17),
      .DEPTH (513),
      .CYCLES(CYCLES)
  ) u_check_1p_17x513 (
      .i_clk   (i_clk),
      .o_done  (done[11]),
      .o_errors(errors[11])
  );

  rdg_ram_1p_checker #(
      .WIDTH (49),
      .DEPTH (513),
      .CYCLES(CYCLES)
  ) u_check_1p_49x513 (
      .i_clk   (i_clk),
      .o_done  (done[12]),
      .o_errors(errors[12])
  );

  rdg_ram_2p_checker #(
      .WIDTH (65),
      .DEPTH (64),
      .CYCLES(CYCLES)
  ) u_check_2p_65x64 (
      .i_clk   (i_clk),
      .o_done  (done[13]),
      .o_errors(errors[13])
  );

  rdg_ram_2p_checker #(
      .WIDTH (33),
      .DEPTH (125),
      .CYCLES(CYCLES)
  ) u_check_2p_33x125 (
      .i_clk   (i_clk),
      .o_done  (done[14]),
      .o_errors(errors[14])
  );

  rdg_ram_2p_checker #(
      .WIDTH (17),
      .DEPTH (241),
      .CYCLES(CYCLES)
  ) u_check_2p_17x241 (
      .i_clk   (i_clk),
      .o_done  (done[15]),
      .o_errors(errors[15])
  );

  rdg_ram_2p_checker #(
      .WIDTH (2),
      .DEPTH (2049),
      .CYCLES(CYCLES)
  ) u_check_2p_2x2049 (
      .i_clk   (i_clk),
      .o_done  (done[16]),
      .o_errors(errors[16])
  );

  rdg_ram_2p_checker #(
      .WIDTH (17),
      .DEPTH (257),
      .CYCLES(CYCLES)
  ) u_check_2p_17x257 (
      .i_clk   (i_clk),
      .o_done  (done[17]),
      .o_errors(errors[17])
  );

  rdg_ram_2p_checker #(
      .WIDTH (2),
      .DEPTH (2561),
      .CYCLES(CYCLES)
  ) u_check_2p_2x2561 (
      .i_clk   (i_clk),
      .o_done  (done[18]),
      .o_errors(errors[18])
  );

  rdg_ram_2p_checker #(
      .WIDTH (17),
      .DEPTH (513),
      .CYCLES(CYCLES)
  ) u_check_2p_17x513 (
      .i_clk   (i_clk),
      .o_done  (done[19]),
      .o_errors(errors[19])
  );

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  initial begin
    mapping_errors = 0;
    check_shape("1p 65x64", u_check_1p_65x64.u_dut.g_macro.MACRO_WIDTH,
                u_check_1p_65x64.u_dut.g_macro.MACRO_DEPTH, 64, 64);
    check_shape("1p 65x65", u_check_1p_65x65.u_dut.g_macro.MACRO_WIDTH,
                u_check_1p_65x65.u_dut.g_macro.MACRO_DEPTH, 16, 256);
    check_shape("1p 17x241", u_check_1p_17x241.u_dut.g_macro.MACRO_WIDTH,
                u_check_1p_17x241.u_dut.g_macro.MACRO_DEPTH, 32, 256);
    check_shape("1p 33x125", u_check_1p_33x125.u_dut.g_macro.MACRO_WIDTH,
                u_check_1p_33x125.u_dut.g_macro.MACRO_DEPTH, 48, 256);
    check_shape("1p 49x84", u_check_1p_49x84.u_dut.g_macro.MACRO_WIDTH,
                u_check_1p_49x84.u_dut.g_macro.MACRO_DEPTH, 64, 256);
    check_shape("1p 2x2049", u_check_1p_2x2049.u_dut.g_macro.MACRO_WIDTH,
                u_check_1p_2x2049.u_dut.g_macro.MACRO_DEPTH, 8, 512);
    check_shape("1p 9x456", u_check_1p_9x456.u_dut.g_macro.MACRO_WIDTH,
                u_check_1p_9x456.u_dut.g_macro.MACRO_DEPTH, 16, 512);
    check_shape("1p 25x257", u_check_1p_25x257.u_dut.g_macro.MACRO_WIDTH,
                u_check_1p_25x257.u_dut.g_macro.MACRO_DEPTH, 32, 512);
    check_shape("1p 49x257", u_check_1p_49x257.u_dut.g_macro.MACRO_WIDTH,
                u_check_1p_49x257.u_dut.g_macro.MACRO_DEPTH, 64, 512);
    check_shape("1p 2x2561", u_check_1p_2x2561.u_dut.g_macro.MACRO_WIDTH,
                u_check_1p_2x2561.u_dut.g_macro.MACRO_DEPTH, 8, 1024);
    check_shape("1p 9x513", u_check_1p_9x513.u_dut.g_macro.MACRO_WIDTH,
                u_check_1p_9x513.u_dut.g_macro.MACRO_DEPTH, 16, 1024);
    check_shape("1p 17x513", u_check_1p_17x513.u_dut.g_macro.MACRO_WIDTH,
                u_check_1p_17x513.u_dut.g_macro.MACRO_DEPTH, 32, 1024);
    check_shape("1p 49x513", u_check_1p_49x513.u_dut.g_macro.MACRO_WIDTH,
                u_check_1p_49x513.u_dut.g_macro.MACRO_DEPTH, 64, 1024);
    check_shape("2p 65x64", u_check_2p_65x64.u_dut.g_macro.MACRO_WIDTH,
                u_check_2p_65x64.u_dut.g_macro.MACRO_DEPTH, 32, 64);
    check_shape("2p 33x125", u_check_2p_33x125.u_dut.g_macro.MACRO_WIDTH,
                u_check_2p_33x125.u_dut.g_macro.MACRO_DEPTH, 16, 256);
    check_shape("2p 17x241", u_check_2p_17x241.u_dut.g_macro.MACRO_WIDTH,
                u_check_2p_17x241.u_dut.g_macro.MACRO_DEPTH, 32, 256);
    check_shape("2p 2x2049", u_check_2p_2x2049.u_dut.g_macro.MACRO_WIDTH,
                u_check_2p_2x2049.u_dut.g_macro.MACRO_DEPTH, 16, 512);
    check_shape("2p 17x257", u_check_2p_17x257.u_dut.g_macro.MACRO_WIDTH,
                u_check_2p_17x257.u_dut.g_macro.MACRO_DEPTH, 32, 512);
    check_shape("2p 2x2561", u_check_2p_2x2561.u_dut.g_macro.MACRO_WIDTH,
                u_check_2p_2x2561.u_dut.g_macro.MACRO_DEPTH, 16, 1024);
    check_shape("2p 17x513", u_check_2p_17x513.u_dut.g_macro.MACRO_WIDTH,
                u_check_2p_17x513.u_dut.g_macro.MACRO_DEPTH, 32, 1024);
  end

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------
  initial begin
    int total;
    for (int i = 0; i < NUM_CHECKERS; i++) begin
      wait (done[i] === 1'b1);
    end
    total = mapping_errors;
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
