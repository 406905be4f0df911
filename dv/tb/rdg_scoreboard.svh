// =============================================================================
// rdg_scoreboard.svh : memory write and status scoreboard
// =============================================================================

class rdg_scoreboard;

  typedef bit [AXI_ADDR_W-1:0] addr_t;

  typedef struct {
    addr_t base;
    addr_t limit;
    string name;
  } window_t;

  byte unsigned exp_mem  [addr_t];
  bit           exp_seen [addr_t];
  byte unsigned exp_next [addr_t][$];
  window_t      free_windows[$];
  int           errors;
  int           max_reports = 16;
  longint       bytes_checked;
  longint       values_checked;

  // ---------------------------------------------------------------------------
  // Expectations
  // ---------------------------------------------------------------------------
  function void expect_byte(addr_t addr, byte unsigned value);
    exp_mem[addr]  = value;
    exp_seen[addr] = 1'b0;
  endfunction

  function void expect_word(addr_t addr, bit [31:0] value);
    for (int i = 0; i < 4; i++) expect_byte(addr + addr_t'(i), value[8*i+:8]);
  endfunction

  // Later values of an address that is written more than once, such as
  // scratch A, which holds M1 and then M3. Each takes effect once the value
  // before it has been written.
  function void expect_word_later(addr_t addr, bit [31:0] value);
    for (int i = 0; i < 4; i++) begin
      addr_t byte_addr = addr + addr_t'(i);
      if (exp_mem.exists(byte_addr)) exp_next[byte_addr].push_back(value[8*i+:8]);
      else expect_byte(byte_addr, value[8*i+:8]);
    end
  endfunction

  // Keys are collected before any is deleted, because Verilator's next()
  // finds nothing after the key it starts from has been deleted
  function void forget(addr_t base, addr_t limit);
    addr_t addr;
    addr_t doomed[$];
    if (exp_mem.first(addr) != 0) begin
      do begin
        if (addr >= base && addr < limit) doomed.push_back(addr);
      end while (exp_mem.next(addr) != 0);
    end
    foreach (doomed[i]) begin
      exp_mem.delete(doomed[i]);
      exp_seen.delete(doomed[i]);
      exp_next.delete(doomed[i]);
    end
  endfunction

  // Writes into a free window are legal and left unchecked
  function void allow(addr_t base, addr_t limit, string name);
    window_t window;
    window.base  = base;
    window.limit = limit;
    window.name  = name;
    free_windows.push_back(window);
  endfunction

  function void clear_windows();
    free_windows.delete();
  endfunction

  function bit in_free_window(addr_t addr);
    foreach (free_windows[i])
      if (addr >= free_windows[i].base && addr < free_windows[i].limit) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function void fail(string text);
    errors++;
    if (errors <= max_reports) $error("SCOREBOARD: %s", text);
  endfunction

  function void on_write(addr_t addr, byte unsigned value, bit [1:0] resp);
    if (exp_seen.exists(addr) && exp_seen[addr] && exp_next.exists(addr)) begin
      exp_mem[addr]  = exp_next[addr].pop_front();
      exp_seen[addr] = 1'b0;
      if (exp_next[addr].size() == 0) exp_next.delete(addr);
    end
    if (exp_mem.exists(addr)) begin
      bytes_checked++;
      exp_seen[addr] = 1'b1;
      if (exp_mem[addr] != value)
        fail($sformatf("byte %h written %h, expected %h (resp %0d)", addr, value, exp_mem[addr], resp));
    end else if (!in_free_window(addr)) begin
      fail($sformatf("byte %h written %h outside every expected region", addr, value));
    end
  endfunction

  // Every expected byte in [base, limit) must have been written
  function int check_complete(addr_t base, addr_t limit, string name);
    int missing = 0;
    addr_t addr;
    if (exp_mem.first(addr) != 0) begin
      do begin
        if (addr >= base && addr < limit && (!exp_seen[addr] || exp_next.exists(addr))) begin
          if (missing == 0) fail($sformatf("%s: byte %h never written", name, addr));
          missing++;
        end
      end while (exp_mem.next(addr) != 0);
    end
    if (missing > 0) fail($sformatf("%s: %0d expected bytes never written", name, missing));
    return missing;
  endfunction

  function void check(string name, longint got, longint expected);
    values_checked++;
    if (got != expected) fail($sformatf("%s: %0h, expected %0h", name, got, expected));
  endfunction

  function void report();
    $display("SCOREBOARD: %0d bytes and %0d values checked, %0d errors", bytes_checked,
             values_checked, errors);
  endfunction

endclass
