// =============================================================================
// rdg_fifo_checker.sv : random traffic, resets and model for one rdg_fifo
// =============================================================================

module rdg_fifo_checker #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 4,
    parameter int CYCLES = 20000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int PHASE_CYCLES = 400;
  localparam int RESET_PERIOD = 3000;

  logic               rst_n;
  logic               push;
  logic [  WIDTH-1:0] wdata;
  logic               full;
  logic               pop;
  logic [  WIDTH-1:0] rdata;
  logic               empty;
  logic [COUNT_W-1:0] count;

  rdg_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_wdata(wdata),
      .o_full (full),
      .i_pop  (pop),
      .o_rdata(rdata),
      .o_empty(empty),
      .o_count(count)
  );

  // ---------------------------------------------------------------------------
  // Reference queue
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] queue        [$];
  int               push_rate;
  int               pop_rate;
  int               pops_checked;
  int               full_seen;
  int               empty_seen;
  int               resets;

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

  task automatic fail(input string what);
    o_errors++;
    $error("%m: %s", what);
  endtask

  task automatic check_flags();
    if (empty !== (queue.size() == 0)) begin
      fail($sformatf("empty %b with %0d entries", empty, queue.size()));
    end
    if (full !== (queue.size() == DEPTH)) begin
      fail($sformatf("full %b with %0d entries", full, queue.size()));
    end
    if (count !== COUNT_W'(queue.size())) begin
      fail($sformatf("count %0d with %0d entries", count, queue.size()));
    end
    if (queue.size() != 0 && rdata !== queue[0]) begin
      fail($sformatf("head %h, expected %h", rdata, queue[0]));
    end
  endtask

  // Reset in the middle of traffic, with pushes and pops still requested
  task automatic apply_reset();
    int length;
    length = $urandom_range(1, 3);
    rst_n  = 1'b0;
    for (int i = 0; i < length; i++) begin
      push  = ($urandom_range(0, 1) == 1);
      pop   = ($urandom_range(0, 1) == 1);
      wdata = random_word();
      @(negedge i_clk);
    end
    rst_n = 1'b1;
    queue.delete();
    resets++;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    rst_n        = 1'b0;
    push         = 1'b0;
    pop          = 1'b0;
    wdata        = '0;
    o_done       = 1'b0;
    o_errors     = 0;
    pops_checked = 0;
    full_seen    = 0;
    empty_seen   = 0;
    resets       = 0;
    push_rate    = 50;
    pop_rate     = 50;
    repeat (2) @(negedge i_clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE_CYCLES == 0) begin
        push_rate = 10 + 40 * $urandom_range(0, 2);
        pop_rate  = 10 + 40 * $urandom_range(0, 2);
      end
      if (cycle % RESET_PERIOD == RESET_PERIOD - 1) begin
        apply_reset();
        // The first cycle after reset always pushes
        check_flags();
        push  = 1'b1;
        pop   = 1'b0;
        wdata = random_word();
        queue.push_back(wdata);
        @(negedge i_clk);
        continue;
      end

      check_flags();
      full_seen += int'(full);
      empty_seen += int'(empty);
      push  = !full && ($urandom_range(0, 99) < push_rate);
      pop   = !empty && ($urandom_range(0, 99) < pop_rate);
      wdata = random_word();
      if (pop) begin
        void'(queue.pop_front());
        pops_checked++;
      end
      if (push) begin
        queue.push_back(wdata);
      end
      @(negedge i_clk);
    end

    check_flags();
    push = 1'b0;
    pop  = 1'b0;
    if (full_seen == 0 || empty_seen == 0 || resets == 0) begin
      fail($sformatf(
           "too little coverage: full %0d, empty %0d, resets %0d", full_seen, empty_seen, resets));
    end
    $display("%m: WIDTH %0d DEPTH %0d, %0d pops, %0d cycles full, %0d resets, %0d errors", WIDTH,
             DEPTH, pops_checked, full_seen, resets, o_errors);
    o_done = 1'b1;
  end

endmodule
