// =============================================================================
// rdg_fifo.sv : synchronous first-word fall-through FIFO
// =============================================================================

module rdg_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 16,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_wdata,
    output logic               o_full,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_rdata,
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count
);

  import rdg_common_pkg::*;

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  if (DEPTH < 2) begin : g_bad_depth
    $error("rdg_fifo: DEPTH must be at least 2");
  end

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  assign o_full  = (count_r == FULL_COUNT);
  assign push    = i_push && !o_full;
  assign o_count = count_r;

  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + COUNT_W'(1);
    end else if (pop && !push) begin
      count_nxt = count_r - COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flop
    // -------------------------------------------------------------------------
    // Flip-flop storage, head read directly
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] mem_r      [DEPTH];
    logic [PTR_W-1:0] wr_ptr_r;
    logic [PTR_W-1:0] wr_ptr_nxt;
    logic [PTR_W-1:0] rd_ptr_r;
    logic [PTR_W-1:0] rd_ptr_nxt;

    assign o_empty = (count_r == '0);
    assign pop     = i_pop && !o_empty;
    if ((1 << PTR_W) == DEPTH) begin : g_read_full
      assign o_rdata = mem_r[rd_ptr_r];
    end else begin : g_read_clamp
      // The pointers wrap at DEPTH, so the clamp only removes reads past the
      // last entry that never happen
      assign o_rdata = mem_r[(rd_ptr_r>LAST_PTR)?LAST_PTR : rd_ptr_r];
    end

    always_comb begin
      wr_ptr_nxt = wr_ptr_r;
      rd_ptr_nxt = rd_ptr_r;
      if (push) begin
        wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + PTR_W'(1);
      end
      if (pop) begin
        rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + PTR_W'(1);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
      end else begin
        wr_ptr_r <= wr_ptr_nxt;
        rd_ptr_r <= rd_ptr_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (push) begin
        mem_r[wr_ptr_r] <= i_wdata;
      end
    end

  end else begin : g_ram
    // -------------------------------------------------------------------------
    // RAM storage with a two-entry head buffer
    // -------------------------------------------------------------------------
    // The RAM answers one cycle after a read, so the head of the queue is kept
    // in a two-entry buffer that reads ahead. A push goes straight to the
    // buffer while the RAM holds nothing, which keeps the one-cycle
    // fall-through of the flip-flop version and o_empty exact.
    localparam int HEAD_DEPTH = 2;
    localparam int HEAD_W = 2;

    logic [  PTR_W-1:0] wr_ptr_r;
    logic [  PTR_W-1:0] wr_ptr_nxt;
    logic [  PTR_W-1:0] rd_ptr_r;
    logic [  PTR_W-1:0] rd_ptr_nxt;
    logic [COUNT_W-1:0] ram_count_r;
    logic [COUNT_W-1:0] ram_count_nxt;
    logic               read_pending_r;
    logic [ HEAD_W-1:0] head_count_r;
    logic [ HEAD_W-1:0] head_count_nxt;
    logic [  WIDTH-1:0] head_r         [HEAD_DEPTH];
    logic [  WIDTH-1:0] head_nxt       [HEAD_DEPTH];
    logic [  WIDTH-1:0] ram_rdata;
    logic [ HEAD_W-1:0] head_kept;
    logic [ HEAD_W-1:0] head_fill;
    logic               push_head;
    logic               push_ram;
    logic               ram_read;

    assign o_empty = (head_count_r == '0);
    assign pop = i_pop && !o_empty;
    assign o_rdata = head_r[0];

    // Routing of pushes and reads
    // Data arriving from the RAM is older than any push, so it enters the
    // head buffer first and a push may follow it in the same cycle.
    assign head_kept = head_count_r - HEAD_W'(pop);
    assign head_fill = head_kept + HEAD_W'(read_pending_r);
    assign push_head = push && (ram_count_r == '0) && (head_fill < HEAD_W'(HEAD_DEPTH));
    assign push_ram = push && !push_head;
    assign ram_read = (ram_count_r != '0) && (head_fill < HEAD_W'(HEAD_DEPTH));

    // The RAM is not touched during reset
    rdg_ram_2p #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (push_ram && i_rst_n),
        .i_wr_addr(wr_ptr_r),
        .i_wdata  (i_wdata),
        .i_rd_en  (ram_read && i_rst_n),
        .i_rd_addr(rd_ptr_r),
        .o_rdata  (ram_rdata)
    );

    // RAM pointers
    always_comb begin
      wr_ptr_nxt    = wr_ptr_r;
      rd_ptr_nxt    = rd_ptr_r;
      ram_count_nxt = ram_count_r;
      if (push_ram) begin
        wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + PTR_W'(1);
      end
      if (ram_read) begin
        rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + PTR_W'(1);
      end
      if (push_ram && !ram_read) begin
        ram_count_nxt = ram_count_r + COUNT_W'(1);
      end else if (ram_read && !push_ram) begin
        ram_count_nxt = ram_count_r - COUNT_W'(1);
      end
    end

    // Head buffer
    always_comb begin
      head_nxt       = head_r;
      head_count_nxt = head_fill + HEAD_W'(push_head);
      if (pop) begin
        head_nxt[0] = head_r[1];
      end
      if (read_pending_r) begin
        head_nxt[head_kept[0]] = ram_rdata;
      end
      if (push_head) begin
        head_nxt[head_fill[0]] = i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r       <= '0;
        rd_ptr_r       <= '0;
        ram_count_r    <= '0;
        read_pending_r <= 1'b0;
        head_count_r   <= '0;
      end else begin
        wr_ptr_r       <= wr_ptr_nxt;
        rd_ptr_r       <= rd_ptr_nxt;
        ram_count_r    <= ram_count_nxt;
        read_pending_r <= ram_read;
        head_count_r   <= head_count_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      head_r <= head_nxt;
    end

    // Buffer bookkeeping
    a_head_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        (head_count_r + HEAD_W'(read_pending_r)) <= HEAD_W'(HEAD_DEPTH))
    else $error("%m: head buffer overrun");

    a_count_split :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        count_r == ram_count_r + COUNT_W'(head_count_r) + COUNT_W'(read_pending_r))
    else $error("%m: occupancy does not match the RAM and head buffer");
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The reset can come from a register, which rises at the edge where it
  // first resets this unit, so every check also waits for the sampled reset
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n)) o_full |-> !i_push)
  else $error("%m: push while full");

  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n)) o_empty |-> !i_pop)
  else $error("%m: pop while empty");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      count_r <= FULL_COUNT)
  else $error("%m: count past depth");

  a_empty_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      o_empty == (count_r == '0))
  else $error("%m: empty flag disagrees with the count");

  a_ctrl_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      !$isunknown({i_push, i_pop}))
  else $error("%m: push or pop unknown");

endmodule
