// =============================================================================
// rdg_ram_1p_checker.sv : random traffic and model for one rdg_ram_1p
// =============================================================================

module rdg_ram_1p_checker #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 16,
    parameter int CYCLES = 20000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int NUM_HOT = 4;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  rdg_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  // ---------------------------------------------------------------------------
  // Reference array
  // ---------------------------------------------------------------------------
  logic [ WIDTH-1:0] model          [  DEPTH];
  bit                written        [  DEPTH];
  logic [ADDR_W-1:0] hot            [NUM_HOT];
  logic [ WIDTH-1:0] expected;
  bit                expected_known;
  bit                read_pending;
  int                reads_checked;
  int                fill_addr;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [     31:0] chunk;
    word = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0) begin
        chunk = $urandom;
      end
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom_range(0, 1) == 0) begin
      return hot[$urandom_range(0, NUM_HOT-1)];
    end
    return ADDR_W'($urandom_range(0, DEPTH - 1));
  endfunction

  task automatic check_read();
    if (read_pending && expected_known) begin
      reads_checked++;
      if (rdata !== expected) begin
        o_errors++;
        $error("%m: read data %h, expected %h", rdata, expected);
      end
    end else if (!read_pending && expected_known && rdata !== expected) begin
      o_errors++;
      $error("%m: read data changed to %h without a read, held %h", rdata, expected);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    en             = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;
    o_done         = 1'b0;
    o_errors       = 0;
    read_pending   = 1'b0;
    expected_known = 1'b0;
    reads_checked  = 0;
    for (int i = 0; i < NUM_HOT; i++) begin
      hot[i] = ADDR_W'($urandom_range(0, DEPTH - 1));
    end

    // Fill about half the array in address order
    fill_addr = 0;
    repeat ((DEPTH + 1) / 2) begin
      @(negedge i_clk);
      en                 = 1'b1;
      we                 = 1'b1;
      addr               = ADDR_W'(fill_addr);
      wdata              = random_word();
      model[fill_addr]   = wdata;
      written[fill_addr] = 1'b1;
      fill_addr += 2;
    end

    // Random reads and writes
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);
      check_read();
      en    = ($urandom_range(0, 99) < 85);
      we    = ($urandom_range(0, 1) == 1);
      addr  = random_addr();
      wdata = random_word();
      read_pending = en && !we;
      if (read_pending) begin
        expected       = model[addr];
        expected_known = written[addr];
      end
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
    end

    @(negedge i_clk);
    check_read();
    en = 1'b0;
    if (reads_checked < CYCLES / 4) begin
      o_errors++;
      $error("%m: only %0d reads checked", reads_checked);
    end
    $display("%m: WIDTH %0d DEPTH %0d, %0d reads checked, %0d errors", WIDTH, DEPTH, reads_checked,
             o_errors);
    o_done = 1'b1;
  end

endmodule
