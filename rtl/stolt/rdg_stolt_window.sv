// =============================================================================
// rdg_stolt_window.sv : Stolt column buffer and sliding source window
// =============================================================================

module rdg_stolt_window
  import rdg_pkg::*;
  import rdg_stolt_pkg::*;
#(
    parameter  int NUM_LANES    = 4,
    parameter  int FFT_MAX_LOG2 = 10,
    parameter  int WIN          = 6,
    localparam int LINE_SLOTS   = LINES_IN_FLIGHT / NUM_LANES,
    localparam int LINE_SLOT_W  = $clog2(LINE_SLOTS),
    localparam int BAND_W       = FFT_MAX_LOG2 + 2,
    localparam int BANKS        = LOAD_BANKS,
    localparam int TAG_W        = LOAD_STRIP_W + POS_W + LINE_SLOT_W
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_flush,
    input  logic                      i_en_up,
    input  logic                      i_en_down,
    input  logic                      i_sinc,
    input  logic    [     BAND_W-2:0] i_band_last,
    // Entry to the read stage
    input  logic    [LINE_SLOT_W-1:0] i_slot_pre,
    input  logic                      i_first_pre,
    input  logic                      i_valid_pre,
    input  logic    [     BAND_W-1:0] i_top_pre,
    // Read stage
    input  logic                      i_v_rd,
    input  logic                      i_prefetch,
    output logic    [      POS_W-1:0] o_need_pos_pre,
    output logic                      o_valid_rd,
    output logic                      o_reload_rd,
    output logic    [      POS_W-1:0] o_need_pos,
    // Column load
    input  logic                      i_wr_en,
    input  logic    [      POS_W-1:0] i_wr_pos,
    input  logic    [LINE_SLOT_W-1:0] i_wr_slot,
    input  cplx16_t [            1:0] i_wr_data,
    input  logic    [      TAG_W-1:0] i_wr_tag,
    output logic    [      TAG_W-1:0] o_wr_front,
    output logic    [      BANKS-1:0] o_wr_full,
    output logic                      o_wr_idle,
    // Taps, three stages after the read stage
    output cplx16_t [        WIN-1:0] o_taps
);

  localparam int BANK_W = $clog2(BANKS);
  localparam int COLUMN_W = FFT_MAX_LOG2 - BANK_W;
  localparam int ADDR_W = LINE_SLOT_W + COLUMN_W;
  localparam int BANK_DEPTH = LINE_SLOTS << COLUMN_W;
  localparam int READ_ROWS = 4;
  localparam int QUEUE_DEPTH = 4;
  localparam int ENTRY_W = TAG_W + ADDR_W + 4 * SAMPLE_W;
  localparam int SROW_W = BAND_W + 1;
  localparam int TOP_POS = WIN - 1;
  localparam int PREFETCH_TOP = 1;
  localparam int PREFETCH_ROWS = 2;
  localparam int SINC_RELOAD_ROWS = 4;
  localparam int LINEAR_ROWS = 2;
  localparam int SINC_RELOAD_STEP = 5;

  // ---------------------------------------------------------------------------
  // Slot state and read stage entry
  // ---------------------------------------------------------------------------
  logic [    BAND_W-1:0] end_r        [LINE_SLOTS];
  logic [LINE_SLOTS-1:0] fresh_r;
  logic                  first_pre;
  logic [    BAND_W-1:0] step_pre;
  logic                  reload_pre;
  logic [           2:0] count_pre;
  logic [    BAND_W-1:0] need_row_pre;

  assign first_pre = i_first_pre || fresh_r[i_slot_pre];
  assign step_pre = i_top_pre - end_r[i_slot_pre];
  assign reload_pre = first_pre
      || (step_pre >= (i_sinc ? BAND_W'(SINC_RELOAD_STEP) : BAND_W'(LINEAR_ROWS)));

  always_comb begin
    if (!reload_pre) begin
      count_pre = 3'(step_pre);
    end else if (i_sinc) begin
      count_pre = 3'(SINC_RELOAD_ROWS);
    end else begin
      count_pre = 3'(LINEAR_ROWS);
    end
  end

  assign need_row_pre   = (i_top_pre > {1'b0, i_band_last}) ? {1'b0, i_band_last} : i_top_pre;
  assign o_need_pos_pre = POS_W'(need_row_pre >> 1);

  logic [LINE_SLOT_W-1:0] slot_rd_r;
  logic                   valid_rd_r;
  logic                   first_rd_r;
  logic                   reload_rd_r;
  logic [            2:0] count_rd_r;
  logic [     BAND_W-1:0] top_rd_r;
  logic [      POS_W-1:0] need_pos_rd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_rd_r <= 1'b0;
    end else if (i_en_up) begin
      valid_rd_r <= i_valid_pre;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en_up) begin
      slot_rd_r     <= i_slot_pre;
      first_rd_r    <= first_pre;
      reload_rd_r   <= reload_pre;
      count_rd_r    <= count_pre;
      top_rd_r      <= i_top_pre;
      need_pos_rd_r <= o_need_pos_pre;
    end
  end

  assign o_valid_rd  = valid_rd_r;
  assign o_reload_rd = valid_rd_r && reload_rd_r && i_sinc;
  assign o_need_pos  = need_pos_rd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '1;
    end else if (i_en_up && i_v_rd) begin
      fresh_r[slot_rd_r] <= first_rd_r && !valid_rd_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en_up && i_v_rd && valid_rd_r) begin
      end_r[slot_rd_r] <= top_rd_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  // A normal read fetches the rows that the window lacks, the highest ones.
  // The prefetch of a sinc reload fetches the two lowest rows a cycle ahead.
  // A word holds an even row and the odd row above it, and word w of slot s
  // sits in bank (w + s) mod 4, so the up to three words of a read and the
  // words of successive beats of the load fall in different banks.
  logic                          read_normal;
  logic                          read_prefetch;
  logic signed [SROW_W-1:0]      read_top;
  logic        [       2:0]      read_count;
  logic        [ BANKS-1:0]      rd_en;
  logic        [ADDR_W-1:0]      rd_addr       [BANKS];
  cplx16_t     [ BANKS-1:0][1:0] rdata;

  // Both kinds of read, normal and prefetch, are planned from the read stage
  // registers, and the enables of the stage, which come late from the other
  // lanes and the output queue, only pick one plan
  localparam int PLANS = 2;

  logic signed [SROW_W-1:0] plan_top  [PLANS];
  logic        [       2:0] plan_count[PLANS];
  logic        [ BANKS-1:0] plan_en   [PLANS];
  logic        [ADDR_W-1:0] plan_addr [PLANS] [BANKS];

  assign plan_top[0]   = $signed({1'b0, top_rd_r});
  assign plan_top[1]   = plan_top[0] - SROW_W'(SINC_RELOAD_ROWS);
  assign plan_count[0] = count_rd_r;
  assign plan_count[1] = 3'(PREFETCH_ROWS);

  always_comb begin
    for (int plan = 0; plan < PLANS; plan++) begin
      logic signed [SROW_W-2:0] plan_word;
      plan_en[plan] = '0;
      for (int k = 0; k < READ_ROWS; k++) begin
        logic signed [SROW_W-1:0] row;
        logic        [BANK_W-1:0] bank;
        row  = plan_top[plan] - SROW_W'(k);
        bank = BANK_W'((row >>> 1) + SROW_W'(slot_rd_r));
        if ((3'(k) < plan_count[plan]) && (row >= 0) && (row <= $signed({2'b0, i_band_last}))) begin
          plan_en[plan][bank] = 1'b1;
        end
      end
      plan_word = (SROW_W - 1)'(plan_top[plan] >>> 1);
      for (int b = 0; b < BANKS; b++) begin
        logic signed [SROW_W-2:0] word;
        word = plan_word - (SROW_W - 1)'(BANK_W'(plan_word + (SROW_W - 1)'(slot_rd_r)
            - (SROW_W - 1)'(b)));
        plan_addr[plan][b] = {slot_rd_r, COLUMN_W'(word >>> BANK_W)};
      end
    end
  end

  assign read_normal   = i_en_up && i_v_rd && valid_rd_r;
  assign read_prefetch = i_prefetch && o_reload_rd;
  assign read_top      = read_prefetch ? plan_top[1] : plan_top[0];
  assign read_count    = read_prefetch ? plan_count[1] : plan_count[0];
  assign rd_en         = read_prefetch ? plan_en[1] : (read_normal ? plan_en[0] : '0);

  for (genvar b = 0; b < BANKS; b++) begin : g_read_address
    assign rd_addr[b] = read_prefetch ? plan_addr[1][b] : plan_addr[0][b];
  end

  // ---------------------------------------------------------------------------
  // Load queues and banks
  // ---------------------------------------------------------------------------
  // The banks have one port, so a load write waits in its bank's queue until
  // the bank is not read. The front is the oldest beat not yet written, and
  // a read waits for the front to pass the beat that holds its highest row.
  logic    [BANK_W-1:0] wr_bank;
  logic    [ADDR_W-1:0] wr_addr;
  logic    [ BANKS-1:0] queue_empty;
  logic    [ BANKS-1:0] drain;
  logic    [ TAG_W-1:0] head_tag    [BANKS];
  logic    [ADDR_W-1:0] head_addr   [BANKS];
  cplx16_t [       1:0] head_data   [BANKS];

  assign wr_bank = BANK_W'(i_wr_pos + POS_W'(i_wr_slot));
  assign wr_addr = {i_wr_slot, COLUMN_W'(i_wr_pos >> BANK_W)};

  for (genvar b = 0; b < BANKS; b++) begin : g_bank

    rdg_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n && !i_flush),
        .i_push (i_wr_en && (wr_bank == BANK_W'(b))),
        .i_wdata({i_wr_tag, wr_addr, i_wr_data}),
        .o_full (o_wr_full[b]),
        .i_pop  (drain[b]),
        .o_rdata({head_tag[b], head_addr[b], head_data[b]}),
        .o_empty(queue_empty[b]),
        // Occupancy is not needed, o_full holds the column load back
        /* verilator lint_off PINCONNECTEMPTY */
        .o_count()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign drain[b] = !queue_empty[b] && !rd_en[b];

    rdg_ram_1p #(
        .WIDTH(4 * SAMPLE_W),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (rd_en[b] || drain[b]),
        .i_we   (!rd_en[b]),
        .i_addr (rd_en[b] ? rd_addr[b] : head_addr[b]),
        .i_wdata(head_data[b]),
        .o_rdata(rdata[b])
    );
  end

  assign o_wr_idle = &queue_empty;

  // Oldest head, or the next beat of the load when every queue is empty. The
  // front is registered, which only delays a read that waits for it. The
  // tag of a new pass reaches it long before the first read of that pass.
  // Every pair of heads is compared side by side, equal tags going to the
  // higher bank, and the head that comes first against all others is taken.
  logic [BANKS-1:0] oldest;
  logic [TAG_W-1:0] front;

  always_comb begin
    logic [BANKS-1:0] earlier[BANKS];
    for (int i = 0; i < BANKS; i++) begin
      for (int j = 0; j < BANKS; j++) begin
        earlier[i][j] = (i < j) ? (head_tag[i] < head_tag[j]) : 1'b0;
      end
    end
    for (int i = 0; i < BANKS; i++) begin
      oldest[i] = !queue_empty[i];
      for (int j = 0; j < BANKS; j++) begin
        if (i < j) begin
          oldest[i] &= queue_empty[j] || earlier[i][j];
        end else if (i > j) begin
          oldest[i] &= queue_empty[j] || !earlier[j][i];
        end
      end
    end
    front = (queue_empty == '1) ? i_wr_tag : '0;
    for (int i = 0; i < BANKS; i++) begin
      front |= oldest[i] ? head_tag[i] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_front <= '0;
    end else begin
      o_wr_front <= front;
    end
  end

  // ---------------------------------------------------------------------------
  // Window write plan
  // ---------------------------------------------------------------------------
  // Each token writes the positions from its top position down by its row
  // count and shifts the rest of the window down by its step.
  logic                          tok1_v_r;
  logic                          tok1_real_r;
  logic                          tok1_prefetch_r;
  logic        [LINE_SLOT_W-1:0] tok1_slot_r;
  logic signed [     SROW_W-1:0] tok1_top_r;
  logic        [            2:0] tok1_count_r;
  logic        [            2:0] tok1_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok1_v_r    <= 1'b0;
      tok1_real_r <= 1'b0;
    end else begin
      if (i_en_down) begin
        tok1_v_r    <= read_normal || read_prefetch;
        tok1_real_r <= read_normal;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en_down) begin
      tok1_prefetch_r <= read_prefetch;
      tok1_slot_r     <= slot_rd_r;
      tok1_top_r      <= read_top;
      tok1_count_r    <= read_count;
      tok1_shift_r    <= (read_prefetch || reload_rd_r) ? 3'd0 : count_rd_r;
    end
  end

  logic signed [SROW_W-1:0] base_row;
  logic        [   WIN-1:0] in_band_pos;
  logic        [   WIN-1:0] write_pos;

  assign base_row = tok1_top_r - (tok1_prefetch_r ? SROW_W'(PREFETCH_TOP) : SROW_W'(TOP_POS));

  always_comb begin
    for (int p = 0; p < WIN; p++) begin
      logic signed [SROW_W-1:0] row;
      int top_pos;
      top_pos = tok1_prefetch_r ? PREFETCH_TOP : TOP_POS;
      row = base_row + SROW_W'(p);
      in_band_pos[p] = (row >= 0) && (row <= $signed({2'b0, i_band_last}));
      write_pos[p] = (p <= top_pos) && (p + int'(tok1_count_r) > top_pos);
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // The one-port wrapper holds its read data until the next read, and no
  // read is issued while the downstream stages stall, so the words are taken
  // straight from the banks. The eight rows of the four bank words are
  // indexed by twice the bank plus the row parity.
  cplx16_t [      BANKS-1:0][1:0] word_r;
  cplx16_t [    2*BANKS-1:0]      word_rows;
  logic                           tok2_v_r;
  logic                           tok2_real_r;
  logic    [LINE_SLOT_W-1:0]      tok2_slot_r;
  logic    [            2:0]      tok2_base_r;
  logic    [            2:0]      tok2_shift_r;
  logic    [        WIN-1:0]      tok2_in_band_r;
  logic    [        WIN-1:0]      tok2_write_r;

  always_ff @(posedge i_clk) begin
    if (i_en_down) begin
      word_r <= rdata;
    end
  end

  assign word_rows = word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok2_v_r    <= 1'b0;
      tok2_real_r <= 1'b0;
    end else if (i_en_down) begin
      tok2_v_r    <= tok1_v_r;
      tok2_real_r <= tok1_real_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en_down) begin
      tok2_slot_r    <= tok1_slot_r;
      tok2_base_r    <= 3'(base_row + SROW_W'({tok1_slot_r, 1'b0}));
      tok2_shift_r   <= tok1_shift_r;
      tok2_in_band_r <= in_band_pos;
      tok2_write_r   <= write_pos;
    end
  end

  // ---------------------------------------------------------------------------
  // Window update and taps
  // ---------------------------------------------------------------------------
  cplx16_t [WIN-1:0] window_r[LINE_SLOTS];
  cplx16_t [WIN-1:0] window_nxt;
  cplx16_t [WIN-1:0] taps_r;

  // Linear interpolation holds the positions below its two rows at zero, so
  // that their zero weights never meet a sample that was not loaded.
  always_comb begin
    for (int p = 0; p < WIN; p++) begin
      window_nxt[p] = '0;
      if (tok2_write_r[p]) begin
        window_nxt[p] = tok2_in_band_r[p] ? word_rows[3'(tok2_base_r+3'(p))] : '0;
      end else if (i_sinc || (p >= WIN - LINEAR_ROWS)) begin
        for (int k = 0; k < WIN; k++) begin
          if ((p + k < WIN) && (tok2_shift_r == 3'(k))) begin
            window_nxt[p] = window_r[tok2_slot_r][(p+k<WIN)?p+k : WIN-1];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en_down && tok2_v_r) begin
      window_r[tok2_slot_r] <= window_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en_down && tok2_real_r) begin
      taps_r <= window_nxt;
    end
  end

  assign o_taps = taps_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_window_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (read_normal && !reload_rd_r) |-> (count_rd_r <= 3'(SINC_RELOAD_ROWS)));

  a_prefetch_sinc_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_prefetch |-> i_sinc);

  a_queue_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_wr_en |-> !o_wr_full[wr_bank]);

  a_no_read_in_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|rd_en) |-> i_en_down);
`endif

endmodule
