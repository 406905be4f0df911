// =============================================================================
// rdg_ram_2p_checker.sv : random traffic and model for one rdg_ram_2p
// =============================================================================

module rdg_ram_2p_checker #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 16,
    parameter int CYCLES = 20000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int NUM_HOT = 2;

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wdata;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rdata;

  rdg_ram_2p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wdata  (wdata),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rdata  (rdata)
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
  int                same_cycle;
  int                next_cycle;
  logic [ADDR_W-1:0] last_wr_addr;
  bit                last_wr_en;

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
    wr_en          = 1'b0;
    wr_addr        = '0;
    wdata          = '0;
    rd_en          = 1'b0;
    rd_addr        = '0;
    o_done         = 1'b0;
    o_errors       = 0;
    read_pending   = 1'b0;
    expected_known = 1'b0;
    reads_checked  = 0;
    same_cycle     = 0;
    next_cycle     = 0;
    last_wr_en     = 1'b0;
    last_wr_addr   = '0;
    for (int i = 0; i < NUM_HOT; i++) begin
      hot[i] = ADDR_W'($urandom_range(0, DEPTH - 1));
    end

    // Fill about half the array in address order
    fill_addr = 0;
    repeat ((DEPTH + 1) / 2) begin
      @(negedge i_clk);
      wr_en              = 1'b1;
      wr_addr            = ADDR_W'(fill_addr);
      wdata              = random_word();
      model[fill_addr]   = wdata;
      written[fill_addr] = 1'b1;
      fill_addr += 2;
    end

    // Random traffic on both ports
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);
      check_read();
      last_wr_en   = wr_en;
      last_wr_addr = wr_addr;
      wr_en        = ($urandom_range(0, 99) < 70);
      wr_addr      = random_addr();
      wdata        = random_word();
      rd_en        = ($urandom_range(0, 99) < 70);
      rd_addr      = random_addr();
      read_pending = rd_en;

      // Read before this cycle's write
      if (rd_en) begin
        expected       = model[rd_addr];
        expected_known = written[rd_addr];
        if (wr_en && wr_addr == rd_addr && expected_known) begin
          same_cycle++;
        end
        if (last_wr_en && last_wr_addr == rd_addr) begin
          next_cycle++;
        end
      end
      if (wr_en) begin
        model[wr_addr]   = wdata;
        written[wr_addr] = 1'b1;
      end
    end

    @(negedge i_clk);
    check_read();
    wr_en = 1'b0;
    rd_en = 1'b0;
    if (reads_checked < CYCLES / 4 || same_cycle < 100 || next_cycle < 100) begin
      o_errors++;
      $error("%m: too little traffic: %0d reads, %0d same-cycle, %0d next-cycle", reads_checked,
             same_cycle, next_cycle);
    end
    $display(
        "%m: WIDTH %0d DEPTH %0d, %0d reads checked (%0d same-cycle, %0d next-cycle), %0d errors",
        WIDTH, DEPTH, reads_checked, same_cycle, next_cycle, o_errors);
    o_done = 1'b1;
  end

endmodule
