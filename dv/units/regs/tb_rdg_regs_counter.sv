// =============================================================================
// tb_rdg_regs_counter.sv : global counter saturation testbench
// =============================================================================

module tb_rdg_regs_counter;

  import rdg_reg_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam longint unsigned FULL = (64'd1 << GCNT_W) - 1;
  localparam int unsigned MAX_INC = (1 << SAT_INC_W) - 1;

  // Full-rate increments reach all ones after this many cycles
  localparam int unsigned FILL_CYCLES = int'(FULL / longint'(MAX_INC)) + 1;

  logic                            clk;
  logic                            rst_n;
  logic                            clear;
  logic            [SAT_INC_W-1:0] inc;
  logic            [   GCNT_W-1:0] count;
  longint unsigned                 expected;
  int unsigned                     errors;
  int unsigned                     cycle;
  int unsigned                     held_at_full;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Device under test, as the register file builds its global counters
  // ---------------------------------------------------------------------------
  rdg_regs_counter #(
      .WIDTH(GCNT_W),
      .INC_W(SAT_INC_W)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_clear(clear),
      .i_inc  (inc),
      .o_count(count)
  );

  // ---------------------------------------------------------------------------
  // Model and watchdog
  // ---------------------------------------------------------------------------
  // The count is known from the first edge with reset low
  always @(posedge clk) begin
    longint unsigned next;
    if (cycle > 0 && count !== GCNT_W'(expected)) begin
      errors <= errors + 1;
      $error("count 0x%08h, expected 0x%08h at cycle %0d", count, expected, cycle);
    end
    next = expected + longint'(inc);
    if (next > FULL) next = FULL;
    if (!rst_n || clear) next = 0;
    if (rst_n && !clear && expected == FULL && inc != 0) held_at_full <= held_at_full + 1;
    expected <= next;
    cycle    <= cycle + 1;
    if (cycle > FILL_CYCLES + 10_000) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    rst_n        = 1'b0;
    clear        = 1'b0;
    inc          = '0;
    expected     = 0;
    errors       = 0;
    cycle        = 0;
    held_at_full = 0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;

    // Random increments, a clear that meets an increment, then full rate
    repeat (1000) begin
      @(posedge clk);
      inc <= SAT_INC_W'($urandom);
    end
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    inc   <= SAT_INC_W'(MAX_INC);
    wait (count == GCNT_W'(FULL));
    repeat (100) begin
      @(posedge clk);
      inc <= SAT_INC_W'($urandom_range(MAX_INC, 1));
    end
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    inc   <= '0;
    repeat (3) @(posedge clk);

    if (held_at_full < 50) begin
      errors = errors + 1;
      $error("the counter was not held at all ones");
    end
    $display("tb: %0d cycles, %0d increments at all ones", cycle, held_at_full);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d mismatches", errors);
    end
    $finish;
  end

endmodule
