// =============================================================================
// rdg_top_tests.svh : top-level test sequences
// =============================================================================

// -----------------------------------------------------------------------------
// Register table
// -----------------------------------------------------------------------------
typedef struct {
  string     name;
  bit [11:0] addr;
  bit [31:0] reset;
  bit [31:0] rw_mask;
  bit        read_only;
} reg_entry_t;

reg_entry_t reg_table[$];

function automatic void add_reg(string name, bit [11:0] addr, bit [31:0] reset,
                                bit [31:0] rw_mask, bit read_only);
  reg_entry_t entry;
  entry.name      = name;
  entry.addr      = addr;
  entry.reset     = reset;
  entry.rw_mask   = rw_mask;
  entry.read_only = read_only;
  reg_table.push_back(entry);
endfunction

function automatic void build_reg_table();
  reg_table.delete();
  add_reg("ID",              12'h000, 32'h5244_4746, 32'h0,         1'b1);
  add_reg("BUILD",           12'h004, BUILD_WORD,    32'h0,         1'b1);
  add_reg("CTRL",            12'h008, 32'h0,         32'h0000_0003, 1'b0);
  add_reg("STATUS",          12'h00C, 32'h0,         32'h0,         1'b1);
  add_reg("IRQ_STATUS",      12'h010, 32'h0,         32'h0,         1'b0);
  add_reg("IRQ_ENABLE",      12'h014, 32'h0,         32'h0000_01FF, 1'b0);
  add_reg("DESC_BASE_LO",    12'h020, 32'h0,         32'hFFFF_FF80, 1'b0);
  add_reg("DESC_BASE_HI",    12'h024, 32'h0,         32'h0000_00FF, 1'b0);
  add_reg("DESC_COUNT",      12'h028, 32'h0,         32'h0000_1FFF, 1'b0);
  add_reg("DESC_HEAD",       12'h02C, 32'h0,         32'h0,         1'b1);
  add_reg("DESC_TAIL",       12'h030, 32'h0,         32'h0000_1FFF, 1'b0);
  add_reg("RING_BASE_LO",    12'h040, 32'h0,         32'hFFFF_FC00, 1'b0);
  add_reg("RING_BASE_HI",    12'h044, 32'h0,         32'h0000_00FF, 1'b0);
  add_reg("RING_STRIDE",     12'h048, 32'h0,         32'h00FF_FC00, 1'b0);
  add_reg("RING_SLOTS",      12'h04C, 32'h0,         32'h0000_001F, 1'b0);
  add_reg("ACQ_LEN",         12'h050, 32'd64,        32'h0000_07FF, 1'b0);
  add_reg("ACQ_BLANK",       12'h054, 32'h0,         32'h0000_0FFF, 1'b0);
  add_reg("ACQ_DC_SHIFT",    12'h058, 32'd8,         32'h0000_000F, 1'b0);
  add_reg("ACQ_NEXT_NUM",    12'h05C, 32'h0,         32'h0,         1'b1);
  add_reg("SLOT_STATE",      12'h060, 32'h0,         32'h0,         1'b1);
  add_reg("ARRAY_PITCH",     12'h064, 32'd5033,      32'h0000_FFFF, 1'b0);
  add_reg("ADC_RATE",        12'h068, 32'd19531,     32'h0000_FFFF, 1'b0);
  add_reg("HEALTH_OVR",      12'h06C, 32'h0000_FFFF, 32'h0000_FFFF, 1'b0);
  add_reg("HEALTH_DEAD",     12'h070, 32'h0,         32'h0000_FFFF, 1'b0);
  add_reg("HEALTH_HOT",      12'h074, 32'h0,         32'h0000_FFFF, 1'b0);
  add_reg("HEALTH_IMPULSE",  12'h078, 32'h0,         32'h0000_FFFF, 1'b0);
  add_reg("HEALTH_FLOOR",    12'h07C, 32'h0,         32'hFFFF_FFFF, 1'b0);
  add_reg("DET_GAIN",        12'h080, 32'h0000_FAF7, 32'h0000_FFFF, 1'b0);
  add_reg("DET_RANGE",       12'h084, 32'h0000_1996, 32'h0000_FFFF, 1'b0);
  add_reg("CPLX_SHIFT",      12'h088, 32'h0,         32'h0000_001F, 1'b0);
  add_reg("OUT_EXP",         12'h08C, 32'h0,         32'h0000_00FF, 1'b0);
  add_reg("FFT_SCHED_P1",    12'h090, 32'h3E0,       32'h0000_03FF, 1'b0);
  add_reg("FFT_SCHED_P2",    12'h094, 32'h3F8,       32'h0000_03FF, 1'b0);
  add_reg("FFT_SCHED_P3",    12'h098, 32'h3F8,       32'h0000_03FF, 1'b0);
  add_reg("FFT_SCHED_P4",    12'h09C, 32'h3FC,       32'h0000_03FF, 1'b0);
  add_reg("JOB_CYCLES",      12'h0A0, 32'h0,         32'h0,         1'b1);
  add_reg("LAST_STATUS_LO",  12'h0A8, 32'h0,         32'h0,         1'b1);
  add_reg("LAST_STATUS_HI",  12'h0AC, 32'h0,         32'h0,         1'b1);
  add_reg("FATAL_STATUS",    12'h0B0, 32'h0,         32'h0,         1'b1);
  for (int k = 0; k < FIR_TAPS; k++)
    add_reg($sformatf("FIR_COEF%0d", k), 12'(12'h100 + 4 * k), 32'h0, 32'h0000_FFFF, 1'b0);
  for (int k = 0; k < 16; k++)
    add_reg($sformatf("CNT_%0d", k), 12'(12'h200 + 4 * k), 32'h0, 32'h0, 1'b1);
  add_reg("CH_SEL",          12'h300, 32'h0,         32'h0000_003F, 1'b0);
  for (int k = 1; k <= 6; k++)
    add_reg($sformatf("CH_%0d", k), 12'(12'h300 + 4 * k), 32'h0, 32'h0, 1'b1);
endfunction

function automatic bit is_mapped(bit [11:0] addr);
  foreach (reg_table[i]) if (reg_table[i].addr == addr) return 1'b1;
  return 1'b0;
endfunction

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
task automatic fail(string text);
  errors++;
  $error("%s", text);
endtask

task automatic check_reset_values(string when);
  foreach (reg_table[i])
    env.apb.read_check(reg_table[i].addr, reg_table[i].reset, '1, 1'b0, {reg_table[i].name, " ", when});
endtask

task automatic configure_ring(addr_t base, addr_t stride, int slots, int len);
  env.apb.write(REG_RING_BASE_LO, base[31:0]);
  env.apb.write(REG_RING_BASE_HI, 32'(base[39:32]));
  env.apb.write(REG_RING_STRIDE, stride[31:0]);
  env.apb.write(REG_RING_SLOTS, 32'(slots));
  env.apb.write(REG_ACQ_LEN, 32'(len));
  acq.ring_base   = base;
  acq.ring_stride = stride;
  acq.ring_slots  = slots;
  acq.acq_len     = len;
endtask

task automatic write_fir(bit random_taps);
  for (int k = 0; k < FIR_TAPS; k++) begin
    acq.fir_coef[k] = random_taps ? shortint'($urandom_range(2048, 0) - 1024) : 16'sd0;
    env.apb.write(12'(REG_FIR_COEF + 4 * k), 32'(unsigned'(acq.fir_coef[k])));
  end
endtask

// Queues one acquisition: the start pulse in a quiet instant, then the record's
// sampling instants.
function automatic void queue_acquisition(int start_phase, int amplitude, int fault_at = -1,
                                          int fault_kind = 0);
  afe_instant_t instant = rdg_afe_drv::quiet();
  instant.start_phase = start_phase;
  env.afe.push(instant);
  for (int n = 0; n < AFE_PHASES * acq.acq_len; n++) begin
    instant = (amplitude == 0) ? rdg_afe_drv::quiet() : rdg_afe_drv::noise(amplitude);
    if (n == fault_at) begin
      if (fault_kind == 1) instant.strobe = 1'b0;
      else instant.frame_cycles = 2;
    end
    env.afe.push(instant);
  end
endfunction

// Predicts every acquisition of the stimulus queued so far and sets the
// expected memory image of each new one. Must run before the record is
// written, because the scoreboard checks every write as it happens.
rdg_acq_model::acq_result_t results[$];
int                         result_slot[$];
int                         mapped;
int                         settled;
bit                         bus_error[MAX_SLOTS];

function automatic void predict();
  afe_instant_t stream[$];
  foreach (env.afe.played[i]) if (env.afe.played[i].cycle >= env.release_cycle) stream.push_back(env.afe.played[i]);
  foreach (env.afe.pending[i]) stream.push_back(env.afe.pending[i]);
  repeat (8) stream.push_back(rdg_afe_drv::quiet());
  acq.run_front(stream, results);
  while (mapped < results.size()) begin
    int slot = acq.start();
    result_slot.push_back(slot);
    if (slot >= 0) begin
      acq.expect_record(env.sb, slot, results[mapped].record);
      if (results[mapped].complete)
        acq.expect_header(env.sb, slot, 16'(acq.number[slot]), results[mapped].flags, results[mapped].ovr);
    end
    mapped++;
  end
endfunction

function automatic void forget_predictions();
  results.delete();
  result_slot.delete();
  mapped  = 0;
  settled = 0;
endfunction

// Waits for every mapped acquisition and checks its slot
task automatic settle_acquisitions();
  for (int n = settled; n < result_slot.size(); n++) begin
    int slot = result_slot[n];
    bit discarded;
    if (slot < 0) continue;
    wait_slot_done(slot, 16 * AFE_PHASES * results[n].len + 8000);
    discarded = acq.discard[slot];
    acq.finish(slot, results[n].complete && results[n].flags == 0 && !bus_error[slot]);
    if (results[n].complete && !bus_error[slot] && !discarded) check_slot_written(slot);
  end
  settled = result_slot.size();
endtask

task automatic wait_slot_done(int slot, int max_cycles);
  bit [31:0] value;
  int waited = 0;
  do begin
    env.wait_cycles(32);
    waited += 32;
    env.apb.read(REG_SLOT_STATE, value);
  end while (value[2*slot+:2] == SLOT_FILLING && waited < max_cycles);
  if (value[2*slot+:2] == SLOT_FILLING) fail($sformatf("slot %0d still FILLING after %0d cycles", slot, waited));
endtask

task automatic check_acq_registers();
  env.apb.read_check(REG_SLOT_STATE, 32'(acq.slot_state_word()), '1, 1'b0, "SLOT_STATE");
  env.apb.read_check(REG_ACQ_NEXT_NUM, 32'(acq.next_num), '1, 1'b0, "ACQ_NEXT_NUM");
  env.apb.read_check(REG_CNT_ACQ_DONE, 32'(acq.cnt_done), '1, 1'b0, "CNT_ACQ_DONE");
  env.apb.read_check(REG_CNT_ACQ_DROP, 32'(acq.cnt_drop), '1, 1'b0, "CNT_ACQ_DROP");
  env.apb.read_check(REG_CNT_ACQ_DMG, 32'(acq.cnt_damaged), '1, 1'b0, "CNT_ACQ_DAMAGED");
  env.apb.read_check(REG_CNT_SHORT, 32'(acq.cnt_short_frame), '1, 1'b0, "CNT_SHORT_FRAME");
  env.apb.read_check(REG_CNT_LOST, 32'(acq.cnt_lost_sync), '1, 1'b0, "CNT_LOST_SYNC");
  env.apb.read_check(REG_CNT_DC_SAT, 32'(acq.cnt_dc_sat), '1, 1'b0, "CNT_DC_SAT");
  env.apb.read_check(REG_CNT_DDC_SAT, 32'(acq.cnt_ddc_sat), '1, 1'b0, "CNT_DDC_SAT");
  env.apb.read_check(REG_IRQ_STATUS, 32'(acq.irq), '1, 1'b0, "IRQ_STATUS");
  for (int n = 0; n < 3; n++) begin
    int ch = $urandom_range(NUM_CH - 1, 0);
    env.apb.write(REG_CH_SEL, 32'(ch));
    env.apb.read_check(REG_CH_OVR, 32'(acq.ch_ovr[ch]), '1, 1'b0, $sformatf("CH_OVR %0d", ch));
    env.apb.read_check(REG_CH_DDC_SAT, 32'(acq.ch_ddc_sat[ch]), '1, 1'b0, $sformatf("CH_DDC_SAT %0d", ch));
    env.apb.read_check(REG_CH_DC_SAT, 32'(acq.ch_dc_sat[ch]), '1, 1'b0, $sformatf("CH_DC_SAT %0d", ch));
  end
endtask

task automatic check_slot_written(int slot);
  void'(env.sb.check_complete(acq.slot_addr(slot), acq.slot_limit(slot), $sformatf("slot %0d", slot)));
endtask

// -----------------------------------------------------------------------------
// Register tests
// -----------------------------------------------------------------------------
task automatic test_reg_reset();
  bit [31:0] value;
  build_reg_table();
  env.apb.read_check(REG_BUILD, BUILD_WORD, '1, 1'b0, "BUILD of the build under test");
  check_reset_values("after reset");

  // Write and read back every writable field, with random strobes. The
  // tail is kept below the random ring size, which refuses any other value.
  foreach (reg_table[i]) begin
    bit [31:0] data = $urandom;
    bit [3:0]  strb = 4'($urandom);
    bit [31:0] byte_mask;
    if (reg_table[i].read_only || reg_table[i].rw_mask == 0) continue;
    if (reg_table[i].addr >= REG_RING_BASE_LO && reg_table[i].addr <= REG_RING_SLOTS) data = data & 32'hFFFF_FFF0;
    if (reg_table[i].addr == REG_DESC_TAIL) begin
      env.apb.read(REG_DESC_COUNT, value);
      if (value == 0) begin
        env.apb.write(REG_DESC_TAIL, data, 4'hF, 1'b1);
        continue;
      end
      data = $urandom_range(value - 1, 0);
      strb = 4'hF;
    end
    byte_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    env.apb.write(reg_table[i].addr, data, strb);
    env.apb.read_check(reg_table[i].addr,
                       ((data & byte_mask) | (reg_table[i].reset & ~byte_mask)) & reg_table[i].rw_mask,
                       '1, 1'b0, {reg_table[i].name, " write"});

    // SEQ_EN and ACQ_EN are cleared again at once, so that the ring registers
    // stay writable and no descriptor is fetched from the random ring
    if (reg_table[i].addr == REG_CTRL) env.apb.write(REG_CTRL, 32'h0);
  end

  // Read-only and unmapped addresses
  foreach (reg_table[i])
    if (reg_table[i].read_only) env.apb.write(reg_table[i].addr, $urandom, 4'hF, 1'b1);
  for (int n = 0; n < 64; n++) begin
    bit [11:0] addr = 12'($urandom) & 12'hFFC;
    if (is_mapped(addr)) continue;
    env.apb.read(addr, value, 1'b1);
    env.apb.write(addr, $urandom, 4'hF, 1'b1);
  end

  // Ring registers are locked while acquisitions are enabled
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  env.apb.write(REG_RING_SLOTS, 32'd3, 4'hF, 1'b1);
  env.apb.write(REG_RING_BASE_LO, 32'h0010_0000, 4'hF, 1'b1);
  env.apb.write(REG_CTRL, 32'd0);

  // Every register returns to its reset value
  env.reset(4);
  check_reset_values("after second reset");
endtask

// Reset values of the detection registers, from the compounder arithmetic
task automatic test_reg_det_reset();
  env.apb.read_check(12'h080, 32'h0000_FAF7, '1, 1'b0, "DET_GAIN after reset");
  env.apb.read_check(12'h084, 32'h0000_1996, '1, 1'b0, "DET_RANGE after reset");
  env.apb.write(12'h080, 32'h1234);
  env.apb.write(12'h084, 32'h5678);
  env.reset(4);
  env.apb.read_check(12'h080, 32'h0000_FAF7, '1, 1'b0, "DET_GAIN after a second reset");
  env.apb.read_check(12'h084, 32'h0000_1996, '1, 1'b0, "DET_RANGE after a second reset");
endtask

// -----------------------------------------------------------------------------
// APB in the first cycle out of reset and in mid-traffic
// -----------------------------------------------------------------------------
task automatic test_apb_reset();
  bit [31:0] value;
  build_reg_table();

  // Setup phase in the first cycle after the release
  env.reset(5);
  env.apb.read_check(REG_STATUS, 32'h0, '1, 1'b0, "STATUS in the first cycle");
  env.reset(5);
  env.apb.read_check(REG_ID, 32'h5244_4746, '1, 1'b0, "ID in the first cycle");
  env.reset(5);
  env.apb.write(REG_IRQ_ENABLE, 32'h1A5);
  env.apb.read_check(REG_IRQ_ENABLE, 32'h1A5, '1, 1'b0, "IRQ_ENABLE written in the first cycle");

  // Setup phase sampled by the edge that ends reset, as from a requester
  // whose own reset was released earlier
  env.assert_reset();
  fork
    env.release_reset(5);
    begin
      env.wait_cycles(5);
      env.apb.write(REG_IRQ_ENABLE, 32'h0C3);
    end
  join
  env.apb.read_check(REG_IRQ_ENABLE, 32'h0C3, '1, 1'b0, "IRQ_ENABLE written at the release edge");
  env.assert_reset();
  fork
    env.release_reset(5);
    begin
      env.wait_cycles(5);
      env.apb.read_check(REG_ID, 32'h5244_4746, '1, 1'b0, "ID read at the release edge");
    end
  join

  // An access waiting in reset completes in the first cycle after the release
  env.wait_cycles(3);
  fork
    env.apb.read(REG_ACQ_DC_SHIFT, value);
    env.reset(6);
  join
  if (value != 32'd8) fail($sformatf("ACQ_DC_SHIFT read across the release gave %h", value));

  // Reset in the middle of a burst of accesses. The requester shares the
  // reset, so the transfer in flight is abandoned while reset is asserted.
  for (int round = 0; round < 8; round++) begin
    fork
      begin
        fork
          begin
            for (int n = 0; n < 20; n++) begin
              env.apb.write(REG_IRQ_ENABLE, $urandom);
              env.apb.write(REG_ACQ_BLANK, $urandom);
            end
          end
        join_none
        env.wait_cycles($urandom_range(40, 2));
        env.assert_reset();
        disable fork;
        env.apb.drive_idle();
      end
    join
    env.release_reset($urandom_range(4, 1));
    env.apb.read_check(REG_IRQ_ENABLE, 32'h0, '1, 1'b0, "IRQ_ENABLE after reset in traffic");
    env.apb.read_check(REG_ACQ_BLANK, 32'h0, '1, 1'b0, "ACQ_BLANK after reset in traffic");
  end
  check_reset_values("after resets in traffic");
endtask

// -----------------------------------------------------------------------------
// Acquisition tests
// -----------------------------------------------------------------------------
localparam addr_t RING_BASE = 40'h00_4000_0000;

function automatic addr_t stride_for(int len);
  int bytes = SLOT_HDR_BYTES + 256 * len;
  return addr_t'(bytes);
endfunction

task automatic run_acquisitions(int len, int count, int slots, bit random_data);
  configure_ring(RING_BASE, stride_for(len), slots, len);
  write_fir(random_data);
  env.apb.write(REG_IRQ_ENABLE, 32'h1FF);
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  for (int n = 0; n < count; n++) queue_acquisition($urandom_range(AFE_PHASES - 1, 0), random_data ? 4000 : 0);
  predict();
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();
  if (irq !== 1'b1) fail("o_irq low with enabled sources pending");
  env.apb.write(REG_IRQ_STATUS, 32'h1FF);
  env.wait_cycles(2);
  if (irq !== 1'b0) fail("o_irq still high after the sources were cleared");
  env.apb.write(REG_CTRL, CTRL_ACQ_EN | CTRL_CNT_CLEAR);
  env.apb.read_check(REG_CNT_ACQ_DONE, 32'h0, '1, 1'b0, "CNT_ACQ_DONE after CNT_CLEAR");
endtask

task automatic test_acq_zero();
  run_acquisitions(64, 2, 4, 1'b0);
endtask

task automatic test_acq_64();
  run_acquisitions(64, 2, 4, 1'b1);
endtask

task automatic test_acq_128();
  run_acquisitions(128, 2, 4, 1'b1);
endtask

// Write responses slower than two tile groups of the writer, so that 16
// bursts are outstanding before the first response returns
task automatic test_acq_slow_b();
  env.mem.b_lat_min = 400;
  env.mem.b_lat_max = 440;
  run_acquisitions(64, 2, 4, 1'b1);
  if (wr_outstanding_peak < MAX_OUTSTANDING)
    fail($sformatf("at most %0d write bursts outstanding, so the case was not reached", wr_outstanding_peak));
endtask

// Two slots, three acquisitions and no job: the third is dropped
task automatic test_acq_ring_full();
  run_acquisitions(64, 3, 2, 1'b1);
endtask

// Fault in the AFE framing part way through a record
task automatic run_afe_fault(int fault_kind);
  configure_ring(RING_BASE, stride_for(64), 2, 64);
  write_fir(1'b1);
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  queue_acquisition(1, 4000, $urandom_range(AFE_PHASES * 64 - 20, 80), fault_kind);
  queue_acquisition(2, 4000);
  predict();
  if (results.size() < 1 || results[0].complete == (fault_kind == 1))
    fail("model: the fault did not end the first record as specified");
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();
endtask

task automatic test_acq_short_frame();
  run_afe_fault(0);
endtask

task automatic test_acq_lost_sync();
  run_afe_fault(1);
endtask

// Error response on one data burst, or on the first header burst
task automatic run_acq_bus_error(bit on_header);
  addr_t hit;
  configure_ring(RING_BASE, stride_for(64), 2, 64);
  write_fir(1'b1);
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  hit = on_header ? acq.slot_addr(0) : acq.element_addr(0, 16, 16);
  env.mem.add_error(hit, hit + 512, AXI_RESP_SLVERR, 1'b0, 1'b1);
  bus_error[0] = 1'b1;
  queue_acquisition(0, 4000);
  predict();
  if (!on_header) begin
    // Bursts after the failed one are not issued, so the header is never written
    env.sb.forget(acq.slot_addr(0), acq.slot_addr(0) + addr_t'(SLOT_HDR_BYTES));
  end
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();

  // A later acquisition into the other slot is unaffected
  env.mem.clear_errors();
  queue_acquisition(2, 4000);
  predict();
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();
endtask

task automatic test_acq_slverr_data();
  run_acq_bus_error(1'b0);
endtask

task automatic test_acq_slverr_header();
  run_acq_bus_error(1'b1);
endtask

// Plane-wave channel data from the stimulus generator, DDC taps included
task automatic test_acq_planewave(string case_name);
  localparam int SAMPLES = AFE_PHASES * 64 * NUM_CH;
  logic [ADC_W-1:0] stream[SAMPLES];
  logic [15:0]      taps[FIR_TAPS];
  afe_instant_t     instant;
  $readmemh({"dv/tests/cases/", case_name, "_afe.hex"}, stream);
  $readmemh("dv/tests/cases/fir_taps.hex", taps);
  if ($isunknown(stream[SAMPLES-1]) || $isunknown(taps[FIR_TAPS-1])) begin
    fail($sformatf("case %s could not be read", case_name));
    return;
  end
  configure_ring(RING_BASE, stride_for(64), 2, 64);
  for (int k = 0; k < FIR_TAPS; k++) begin
    acq.fir_coef[k] = shortint'(taps[k]);
    env.apb.write(12'(REG_FIR_COEF + 4 * k), 32'(taps[k]));
  end
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  instant = rdg_afe_drv::quiet();
  instant.start_phase = 0;
  env.afe.push(instant);
  for (int n = 0; n < AFE_PHASES * 64; n++) begin
    instant = rdg_afe_drv::quiet();
    for (int ch = 0; ch < NUM_CH; ch++) instant.sample[ch] = stream[n*NUM_CH+ch];
    env.afe.push(instant);
  end
  predict();
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();
endtask

// Reset in mid-acquisition, then a clean acquisition into the same ring
task automatic test_acq_reset();
  afe_instant_t instant;
  build_reg_table();
  configure_ring(RING_BASE, stride_for(64), 2, 64);
  write_fir(1'b1);
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  env.sb.allow(RING_BASE, RING_BASE + 2 * stride_for(64), "slot written before the reset");
  queue_acquisition(0, 4000);
  env.wait_cycles($urandom_range(12 * 64, 4 * 64));
  env.reset(4);

  // First cycle out of reset: an APB read, and a start pulse that ACQ_EN = 0 refuses
  env.afe.pending.delete();
  instant = rdg_afe_drv::quiet();
  instant.start_phase = 0;
  env.afe.push(instant);
  env.apb.read_check(REG_ACQ_NEXT_NUM, 32'h0, '1, 1'b0, "ACQ_NEXT_NUM in the first cycle");
  env.afe.drain();
  env.wait_cycles(16);
  check_reset_values("after reset in an acquisition");

  // A clean acquisition into the same ring
  acq.reset();
  forget_predictions();
  env.release_cycle = ctl.cycle;
  env.sb.clear_windows();
  env.sb.forget(RING_BASE, RING_BASE + 2 * stride_for(64));
  configure_ring(RING_BASE, stride_for(64), 2, 64);
  write_fir(1'b1);
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  queue_acquisition(3, 4000);
  predict();
  env.afe.drain();
  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();
endtask

// -----------------------------------------------------------------------------
// Job path
// -----------------------------------------------------------------------------
localparam addr_t DESC_BASE  = 40'h00_1000_0000;
localparam addr_t BUF_REGION = 40'h00_2000_0000;

function automatic rdg_job_model::desc_t valid_desc(rdg_job_model job, bit [15:0] acq_num);
  rdg_job_model::desc_t desc;
  desc.acq_num     = acq_num;
  desc.first       = 1'b1;
  desc.last        = 1'b1;
  desc.bmode_en    = 1'b1;
  desc.cplx_en     = 1'b0;
  desc.angle       = 16'sd0;
  desc.sound_speed = 16'd1540;
  desc.rec_len     = 11'd64;
  desc.demod       = 16'd16384;
  desc.band_lo     = -11'sd32;
  desc.band_hi     = 11'sd31;
  desc.ch_mask     = '1;
  for (int b = 0; b < 5; b++) begin
    desc.buf_addr[b] = 64'(BUF_REGION) + 64'(b) * 64'h10_0000;
    desc.buf_size[b] = 32'h10_0000;
  end
  return desc;
endfunction

// One fault per descriptor, drawn from the check table
function automatic rdg_job_model::desc_t faulty_desc(rdg_job_model job, bit [15:0] acq_num, int kind);
  rdg_job_model::desc_t desc = valid_desc(job, acq_num);
  case (kind)
    0: desc.rec_len = 11'($urandom_range(1, 0) != 0 ? $urandom_range(63, 0) : 64 + 16 * $urandom_range(60, 0) + $urandom_range(15, 1));
    1: desc.rec_len = 11'd1040;
    2: desc.angle = $urandom_range(1, 0) != 0 ? 16'sd5462 : -16'sd5462;
    3: desc.sound_speed = $urandom_range(1, 0) != 0 ? 16'd999 : 16'd2001;
    4: desc.demod = $urandom_range(1, 0) != 0 ? 16'd0 : 16'd32768;
    5: begin
      desc.band_lo = 11'sd5;
      desc.band_hi = 11'sd4;
    end
    6: desc.band_hi = 11'sd32;
    7: desc.ch_mask = 64'd1 << $urandom_range(63, 0);
    8: begin
      bit [2:0] b = 3'($urandom_range(1, 0));
      desc.buf_addr[b] = desc.buf_addr[b] + 64'h800;
    end
    9: desc.buf_addr[1][40] = 1'b1;
    10: desc.buf_size[$urandom_range(1, 0)] = 32'(512 * 64 - 1);
    11: desc.buf_addr[1] = desc.buf_addr[0] + 64'h1000;
    12: desc.buf_addr[0] = 64'(DESC_BASE);
    13: desc.buf_addr[3] = desc.buf_addr[1];
    14: begin
      desc.last        = 1'b0;
      desc.buf_addr[2] = desc.buf_addr[0];
    end
    default: begin
      desc.rec_len = 11'd65;
      desc.angle   = 16'sd6000;
    end
  endcase
  return desc;
endfunction

// Descriptors that fail their checks end with the named error, without
// touching memory beyond their own status field
task automatic test_job_desc_checks();
  rdg_job_model job = new();
  int count = 24;
  bit [31:0] head;
  bit [31:0] expected_low[$];
  int waited = 0;
  job.desc_base  = DESC_BASE;
  job.desc_count = 32;
  env.apb.write(12'h020, DESC_BASE[31:0]);
  env.apb.write(12'h024, 32'(DESC_BASE[39:32]));
  env.apb.write(12'h028, 32'(job.desc_count));
  for (int i = 0; i < count; i++) begin
    rdg_job_model::desc_t desc = faulty_desc(job, 16'(i), i < 16 ? i : $urandom_range(15, 0));
    status_code_e code = job.check(desc);
    addr_t entry = DESC_BASE + addr_t'(DESC_BYTES * i);
    if (code == ST_DONE) begin
      fail($sformatf("descriptor %0d: the test built a descriptor that passes its checks", i));
      continue;
    end
    job.write_desc(env.mem, entry, desc);
    expected_low.push_back(rdg_job_model::status_low(code, 0, 1'b0, desc.acq_num));
    env.sb.expect_word(entry + addr_t'(DESC_STATUS_OFS), expected_low[$]);
    env.sb.allow(entry + addr_t'(DESC_STATUS_OFS) + 4, entry + addr_t'(DESC_STATUS_OFS) + 8, "status cycle count");
  end
  env.apb.write(12'h030, 32'(count));
  env.apb.write(REG_CTRL, 32'h1);
  do begin
    env.wait_cycles(64);
    waited += 64;
    env.apb.read(12'h02C, head);
  end while (head != 32'(count) && waited < 200 * count);
  env.wait_cycles(300);
  env.apb.read_check(12'h02C, 32'(count), '1, 1'b0, "DESC_HEAD");
  for (int i = 0; i < count; i++)
  begin
    int offset = DESC_BYTES * i + DESC_STATUS_OFS;
    void'(env.sb.check_complete(DESC_BASE + addr_t'(offset), DESC_BASE + addr_t'(offset) + 4,
                                $sformatf("status of descriptor %0d", i)));
  end
  env.apb.read_check(12'h204, 32'(count), '1, 1'b0, "CNT_JOBS_ERR");
  env.apb.read_check(12'h200, 32'h0, '1, 1'b0, "CNT_JOBS_DONE");
  env.apb.read_check(12'h0A8, expected_low[$], '1, 1'b0, "LAST_STATUS_LO");
  env.apb.read_check(REG_IRQ_STATUS, 32'h0000_0002, 32'h0000_0003, 1'b0, "IRQ_STATUS job bits");
endtask

task automatic test_not_modelled(string name);
  fail($sformatf("test %s is not written yet", name));
endtask

// -----------------------------------------------------------------------------
// Job registers and state
// -----------------------------------------------------------------------------
localparam bit [11:0] REG_DESC_BASE_LO   = 12'h020;
localparam bit [11:0] REG_DESC_BASE_HI   = 12'h024;
localparam bit [11:0] REG_DESC_COUNT     = 12'h028;
localparam bit [11:0] REG_DESC_HEAD      = 12'h02C;
localparam bit [11:0] REG_DESC_TAIL      = 12'h030;
localparam bit [11:0] REG_OUT_EXP        = 12'h08C;
localparam bit [11:0] REG_JOB_CYCLES     = 12'h0A0;
localparam bit [11:0] REG_LAST_STATUS_LO = 12'h0A8;
localparam bit [11:0] REG_FATAL_STATUS   = 12'h0B0;
localparam bit [11:0] REG_CNT_JOBS_DONE  = 12'h200;
localparam bit [11:0] REG_CNT_JOBS_ERR   = 12'h204;
localparam bit [11:0] REG_CNT_SLOT_STALE = 12'h214;
localparam bit [11:0] REG_CNT_FFT_SAT    = 12'h228;

localparam bit [31:0] CTRL_SEQ_EN        = 32'h0000_0001;
localparam bit [31:0] CTRL_ABORT         = 32'h0000_0100;
localparam bit [31:0] CTRL_SEQ_RESTART   = 32'h0000_0200;

localparam addr_t     JOB_SPAN           = 40'h00_0080_0000;
localparam addr_t     BUF_BYTES          = 40'h00_0010_0000;

rdg_job_model jobs;
rdg_mig_model mig;
int           jobs_queued;
int           jobs_done_exp;
int           jobs_err_exp;
bit [31:0]    last_low_exp;
int           out_exp_reg;
bit           out_exp_chosen;
longint       sat_exp[6];

// Buffer b of the job with descriptor index i, each 1 MiB
function automatic addr_t buffer_base(int index, int b);
  return BUF_REGION + addr_t'(index) * JOB_SPAN + addr_t'(b) * BUF_BYTES;
endfunction

function automatic addr_t desc_entry(int index);
  int offset = DESC_BYTES * (index % jobs.desc_count);
  return jobs.desc_base + addr_t'(offset);
endfunction

function automatic addr_t status_addr_of(int index);
  return desc_entry(index) + addr_t'(DESC_STATUS_OFS);
endfunction

task automatic setup_jobs(int count);
  jobs            = new();
  mig             = new();
  jobs.fft_max_log2 = BUILD_FFT_MAX_LOG2;
  jobs.compound_en  = BUILD_COMPOUND_EN;
  mig.compound_en   = BUILD_COMPOUND_EN;
  mig.sinc_en       = BUILD_SINC_EN;
  jobs.desc_base  = DESC_BASE;
  jobs.desc_count = count;
  jobs.ring_base  = acq.ring_base;
  jobs.ring_bytes = acq.ring_stride * addr_t'(acq.ring_slots);
  jobs_queued     = 0;
  jobs_done_exp   = 0;
  jobs_err_exp    = 0;
  out_exp_chosen  = 1'b0;
  foreach (sat_exp[i]) sat_exp[i] = 0;
  env.apb.write(REG_DESC_BASE_LO, DESC_BASE[31:0]);
  env.apb.write(REG_DESC_BASE_HI, 32'(DESC_BASE[39:32]));
  env.apb.write(REG_DESC_COUNT, 32'(count));

  // Detection registers written explicitly, at the values of their specified reset
  env.apb.write(12'h080, 32'(mig.det_gain) & 32'hFFFF);
  env.apb.write(12'h084, 32'(mig.det_range));
  env.apb.write(12'h088, 32'(mig.cplx_shift));
endtask

// A descriptor that passes every check for the record length in force
function automatic rdg_job_model::desc_t job_desc(int index, bit [15:0] num, bit [15:0] angle, bit first,
                                                  bit last, bit bmode_en, bit cplx_en);
  rdg_job_model::desc_t desc = valid_desc(jobs, num);
  int len = rdg_acq_model::len_in_force(acq.acq_len);
  int size = rdg_job_model::axial_size(len);
  desc.rec_len  = 11'(len);
  desc.band_lo  = 11'(-size / 2);
  desc.band_hi  = 11'(size / 2 - 1);
  desc.angle    = angle;
  desc.first    = first;
  desc.last     = last;
  desc.bmode_en = bmode_en;
  desc.cplx_en  = cplx_en;
  for (int b = 0; b < 5; b++) begin
    desc.buf_addr[b] = 64'(buffer_base(index, b));
    desc.buf_size[b] = 32'(BUF_BYTES);
  end
  return desc;
endfunction

// +ANGLE_ZERO keeps every job at 0 degrees, to separate steering faults
function automatic bit [15:0] random_angle();
  if ($test$plusargs("ANGLE_ZERO")) return 16'd0;
  return 16'($urandom_range(2 * 5461, 0) - 5461);
endfunction

// Record of acquisition number num, as the acquisition model predicted it
function automatic bit record_of(int num, ref cplx16_t record[NUM_CH][$]);
  if (num >= results.size() || !results[num].complete) return 1'b0;
  record = results[num].record;
  return 1'b1;
endfunction

// Models one job, writes its descriptor and sets the expected memory image.
// With exact_status 0 the PASS and SAT bits of the status word are left to
// the caller, for a job that an error or abort ends part way. With may_wait 1
// a job whose record is still FILLING in the model is taken as done, and the
// caller releases its slot once the record has settled.
task automatic add_job(rdg_job_model::desc_t desc, bit migrate_expected = 1'b1, bit exact_status = 1'b1,
                       bit may_wait = 1'b0);
  int       slot;
  int       code;
  bit [2:0] pass = 3'd0;
  bit       sat = 1'b0;
  addr_t    entry = desc_entry(jobs_queued);
  addr_t    status_addr = entry + addr_t'(DESC_STATUS_OFS);
  cplx16_t  record[NUM_CH][$];
  code = jobs.outcome(acq, desc, slot);
  jobs.write_desc(env.mem, entry, desc);
  if (code == rdg_job_model::PAIR_WAIT && may_wait) begin
    code = int'(ST_DONE);
    jobs.end_job(desc, ST_DONE);
  end else if (code == int'(ST_DONE) && slot < 0) begin
    fail("model: a job took no slot");
  end
  if (code == rdg_job_model::PAIR_WAIT) begin
    fail($sformatf("descriptor %0d: the model finds no record yet for number %0d", jobs_queued, desc.acq_num));
    code = int'(ST_ERR_NO_RECORD);
  end
  if (code == int'(ST_DONE) || !exact_status) begin
    if (!record_of(int'(desc.acq_num), record)) begin
      fail($sformatf("descriptor %0d: no complete record %0d was predicted", jobs_queued, desc.acq_num));
    end else if (migrate_expected) begin
      mig.set_job(desc);
      if (!out_exp_chosen) begin
        mig.pick_out_exp(record);
        out_exp_reg    = mig.out_exp;
        out_exp_chosen = 1'b1;
        env.apb.write(REG_OUT_EXP, 32'(out_exp_reg) & 32'hFF);
      end
      mig.out_exp = out_exp_reg;
      mig.run(record);
      mig.compound(desc.first, desc.last, desc.bmode_en, desc.cplx_en);
      mig.expect_scratch(env.sb, addr_t'(desc.buf_addr[0]), addr_t'(desc.buf_addr[1]));
      if (BUILD_COMPOUND_EN && !desc.last) mig.expect_accum(env.sb, addr_t'(desc.buf_addr[2]));
      else mig.expect_images(env.sb, addr_t'(desc.buf_addr[3]), addr_t'(desc.buf_addr[4]));
      pass = 3'd4;
      sat  = mig.saturations() > 0;
      sat_exp[0] += longint'(mig.fft_sat);
      sat_exp[1] += longint'(mig.steer_sat);
      sat_exp[2] += longint'(mig.stolt_sat);
      sat_exp[3] += longint'(mig.align_sat);
      sat_exp[4] += longint'(mig.comp_sat);
      sat_exp[5] += longint'(mig.det_sat);
    end
  end

  // Status word: the cycle count is free, and so are PASS and SAT when inexact
  last_low_exp = rdg_job_model::status_low(status_code_e'(code), pass, sat, desc.acq_num);
  if (exact_status) begin
    env.sb.expect_word_later(status_addr, last_low_exp);
  end else begin
    env.sb.expect_byte(status_addr, last_low_exp[7:0]);
    env.sb.expect_byte(status_addr + 2, last_low_exp[23:16]);
    env.sb.expect_byte(status_addr + 3, last_low_exp[31:24]);
    env.sb.allow(status_addr + 1, status_addr + 2, "status PASS and SAT");
  end
  env.sb.allow(status_addr + 4, status_addr + 8, "status cycle count");
  if (code == int'(ST_DONE)) jobs_done_exp++;
  else jobs_err_exp++;
  jobs_queued++;
endtask

task automatic start_jobs();
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued % jobs.desc_count));
  env.apb.write(REG_CTRL, CTRL_SEQ_EN | CTRL_ACQ_EN);
endtask

// Waits until the job counters reach the expected totals
task automatic wait_jobs(int max_cycles);
  bit [31:0] done;
  bit [31:0] errs;
  int waited = 0;
  do begin
    env.wait_cycles(128);
    waited += 128;
    env.apb.read(REG_CNT_JOBS_DONE, done);
    env.apb.read(REG_CNT_JOBS_ERR, errs);
  end while (done + errs < 32'(jobs_done_exp + jobs_err_exp) && waited < max_cycles);
  if (done + errs < 32'(jobs_done_exp + jobs_err_exp)) begin
    errs = done + errs;
    env.apb.read(REG_STATUS, done);
    fail($sformatf("%0d of %0d jobs ended after %0d cycles, STATUS %h", errs, jobs_done_exp + jobs_err_exp,
                   waited, done));
  end
  env.wait_cycles(JOB_END_BOUND);
endtask

task automatic check_jobs(bit check_sat = 1'b1);
  bit [31:0] irq_status;
  void'(env.sb.check_complete('0, '1, "job outputs"));
  env.apb.read_check(REG_CNT_JOBS_DONE, 32'(jobs_done_exp), '1, 1'b0, "CNT_JOBS_DONE");
  env.apb.read_check(REG_CNT_JOBS_ERR, 32'(jobs_err_exp), '1, 1'b0, "CNT_JOBS_ERR");
  env.apb.read_check(REG_LAST_STATUS_LO, last_low_exp, '1, 1'b0, "LAST_STATUS_LO");
  env.apb.read_check(REG_CNT_SLOT_STALE, 32'(jobs.cnt_stale), '1, 1'b0, "CNT_SLOT_STALE");
  env.apb.read_check(REG_SLOT_STATE, 32'(acq.slot_state_word()), '1, 1'b0, "SLOT_STATE");
  env.apb.read_check(REG_DESC_HEAD, 32'(jobs_queued % jobs.desc_count), '1, 1'b0, "DESC_HEAD");
  if (check_sat)
    for (int u = 0; u < 6; u++)
      env.apb.read_check(REG_CNT_FFT_SAT + 12'(4 * u), 32'(sat_exp[u]), '1, 1'b0,
                         $sformatf("saturation counter %0d of the job units", u));
  env.apb.read(REG_IRQ_STATUS, irq_status);
  if (irq_status[IRQ_JOB_DONE] != (jobs_done_exp > 0) || irq_status[IRQ_JOB_ERR] != (jobs_err_exp > 0))
    fail($sformatf("IRQ_STATUS %h does not show the job outcomes", irq_status));
endtask

// Back-to-back records with two quiet instants between them, so a start
// phase late in one instant never lands inside the previous record
function automatic void queue_separated(int count);
  for (int n = 0; n < count; n++) begin
    queue_acquisition($urandom_range(AFE_PHASES - 1, 0), 4000);
    repeat (2) env.afe.push(rdg_afe_drv::quiet());
  end
endfunction

// Acquisitions of random data, predicted and settled before any job
task automatic record_acquisitions(int len, int count, int slots);
  configure_ring(RING_BASE, stride_for(len), slots, len);
  write_fir(1'b1);
  env.apb.write(REG_IRQ_ENABLE, 32'h1FF);
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  queue_separated(count);
  predict();
  env.afe.drain();
  settle_acquisitions();
endtask

task automatic more_acquisitions(int count);
  queue_separated(count);
  predict();
  env.afe.drain();
  settle_acquisitions();
endtask

// -----------------------------------------------------------------------------
// Job tests
// -----------------------------------------------------------------------------
// One angle end to end: M1, M2, M3, B-mode and complex image, status
task automatic run_single_job(bit [15:0] angle, bit [15:0] demod, bit [10:0] band_lo, bit [10:0] band_hi,
                              bit cplx_en);
  rdg_job_model::desc_t desc;
  record_acquisitions(64, 1, 4);
  setup_jobs(32);
  desc = job_desc(0, 0, angle, 1'b1, 1'b1, 1'b1, cplx_en);
  desc.demod   = demod;
  desc.band_lo = band_lo;
  desc.band_hi = band_hi;
  add_job(desc);
  start_jobs();
  wait_jobs(60_000);
  check_jobs();
  if (env.mem.reads_in(addr_t'(desc.buf_addr[2]), addr_t'(desc.buf_addr[2]) + BUF_BYTES) != 0)
    fail("a first-and-last angle read the accumulator");
endtask

task automatic test_job_single_angle();
  bit [15:0] angle = random_angle();
  void'($value$plusargs("ANGLE=%d", angle));
  run_single_job(angle, 16'd16384, -11'sd32, 11'sd31, 1'b1);
endtask

// Steepest angle with a narrow band window, so source bins leave the band
task automatic test_job_steep_angle();
  run_single_job($urandom_range(1, 0) != 0 ? 16'sd5461 : -16'sd5461, 16'd16384, 11'sd0, 11'sd31, 1'b1);
endtask

// A low demodulation frequency leaves the lowest rows evanescent, and the
// narrow band leaves the outer kx columns with no source bin at all
task automatic test_job_evanescent();
  bit [15:0] demod = 16'd4096;
  bit [10:0] band_lo = -11'sd32;
  bit [10:0] band_hi = -11'sd1;
  void'($value$plusargs("DEMOD=%d", demod));
  void'($value$plusargs("BAND_LO=%d", band_lo));
  void'($value$plusargs("BAND_HI=%d", band_hi));
  run_single_job(16'd0, demod, band_lo, band_hi, 1'b1);
endtask

// Three angles of one frame, optionally followed by a one-angle frame
task automatic run_frames(bit one_angle_after);
  bit [15:0] angles[3] = '{random_angle(), random_angle(), random_angle()};
  record_acquisitions(64, one_angle_after ? 4 : 3, 4);
  setup_jobs(32);
  for (int a = 0; a < 3; a++) begin
    // Without the compounder every angle writes its own complex image
    rdg_job_model::desc_t desc = job_desc(a, 16'(a), angles[a], a == 0, a == 2, a == 2,
                                          a == 2 || !BUILD_COMPOUND_EN);
    desc.buf_addr[2] = 64'(buffer_base(0, 2));
    add_job(desc);
  end
  if (one_angle_after) add_job(job_desc(3, 3, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  start_jobs();
  wait_jobs(150_000);
  check_jobs();
  if (!BUILD_COMPOUND_EN) begin
    if (env.mem.reads_in(buffer_base(0, 2), buffer_base(0, 2) + BUF_BYTES) +
        env.mem.writes_in(buffer_base(0, 2), buffer_base(0, 2) + BUF_BYTES) != 0)
      fail("the build without the compounder touched an accumulator");
    return;
  end
  if (env.mem.reads_in(buffer_base(1, 2), buffer_base(1, 2) + BUF_BYTES) +
      env.mem.reads_in(buffer_base(2, 2), buffer_base(2, 2) + BUF_BYTES) != 0)
    fail("an angle read an accumulator other than the frame's");
  if (env.mem.reads_in(buffer_base(0, 2), buffer_base(0, 2) + BUF_BYTES) != 2 * 2 * 64)
    fail($sformatf("%0d accumulator read bursts, expected 2 N for each of the middle and last angles",
                   env.mem.reads_in(buffer_base(0, 2), buffer_base(0, 2) + BUF_BYTES)));
  if (one_angle_after &&
      env.mem.reads_in(buffer_base(3, 2), buffer_base(3, 2) + BUF_BYTES) +
      env.mem.writes_in(buffer_base(3, 2), buffer_base(3, 2) + BUF_BYTES) != 0)
    fail("the one-angle frame touched its accumulator");
endtask

task automatic test_job_frame_3();
  run_frames(1'b0);
endtask

task automatic test_job_one_angle();
  run_frames(1'b1);
endtask

// Two-slot ring: a dropped acquisition, a rejected descriptor and a record
// released as stale; every later job migrates its own record
task automatic test_job_pairing();
  rdg_job_model::desc_t desc;
  record_acquisitions(64, 3, 2);
  if (result_slot.size() != 3 || result_slot[2] != -1) fail("model: the third acquisition was not dropped");
  setup_jobs(32);
  desc = job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b0, 1'b0);
  desc.angle = 16'sd6000;
  add_job(desc);
  add_job(job_desc(1, 1, random_angle(), 1'b1, 1'b1, 1'b0, 1'b1));
  add_job(job_desc(2, 2, random_angle(), 1'b1, 1'b1, 1'b0, 1'b1));
  start_jobs();
  wait_jobs(60_000);
  check_jobs();

  // A later acquisition pairs with the next job
  more_acquisitions(1);
  add_job(job_desc(3, 3, random_angle(), 1'b1, 1'b1, 1'b0, 1'b1));
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued));
  wait_jobs(60_000);
  check_jobs();
endtask

// Abort in the middle of pass 2, then a clean job on the next record
task automatic test_job_abort();
  rdg_job_model::desc_t desc;
  // Only the PASS field is polled
  /* verilator lint_off UNUSEDSIGNAL */
  bit [31:0] status;
  /* verilator lint_on UNUSEDSIGNAL */
  bit [31:0] last;
  int waited = 0;
  record_acquisitions(64, 2, 4);
  setup_jobs(32);
  desc = job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0);
  add_job(desc, 1'b0, 1'b0);
  last_low_exp[7:0] = 8'(ST_ERR_ABORT);
  jobs_done_exp--;
  jobs_err_exp++;
  env.sb.forget(status_addr_of(0), status_addr_of(0) + 1);
  env.sb.expect_byte(status_addr_of(0), 8'(ST_ERR_ABORT));
  env.sb.allow(buffer_base(0, 0), buffer_base(0, 5), "buffers of the aborted job");
  start_jobs();
  do begin
    env.wait_cycles(8);
    waited += 8;
    env.apb.read(REG_STATUS, status);
  end while (status[6:4] != 3'd2 && waited < 40_000);
  if (status[6:4] != 3'd2) fail("pass 2 was never seen in STATUS");
  env.apb.write(REG_CTRL, CTRL_SEQ_EN | CTRL_ACQ_EN | CTRL_ABORT);
  wait_jobs(20_000);
  env.apb.read(REG_LAST_STATUS_LO, last);
  if (last[7:0] != 8'(ST_ERR_ABORT) || last[31:16] != 16'd0 || (last[10:8] != 3'd2 && last[10:8] != 3'd3))
    fail($sformatf("status of the aborted job %h", last));
  last_low_exp = last;
  check_jobs(1'b0);

  // The next job runs clean on its own record
  add_job(job_desc(1, 1, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued));
  wait_jobs(60_000);
  check_jobs(1'b0);
endtask

// SLVERR on an accumulator read of the last angle; a later frame is clean
task automatic test_job_slverr_comp();
  rdg_job_model::desc_t desc;
  bit [31:0] last;
  record_acquisitions(64, 3, 4);
  setup_jobs(32);
  add_job(job_desc(0, 0, random_angle(), 1'b1, 1'b0, 1'b0, 1'b0));
  start_jobs();
  wait_jobs(60_000);
  check_jobs(1'b0);

  // The failed angle's passes 1 to 3 are exact, its status has ERR_SLVERR
  env.sb.forget(buffer_base(0, 2), buffer_base(0, 3));
  env.sb.allow(buffer_base(0, 2), buffer_base(0, 3), "accumulator of the failed frame");
  env.mem.add_error(buffer_base(0, 2) + 40'h800, buffer_base(0, 2) + 40'hA00, AXI_RESP_SLVERR, 1'b1, 1'b0);
  desc = job_desc(1, 1, random_angle(), 1'b0, 1'b1, 1'b1, 1'b1);
  for (int b = 2; b < 5; b++) desc.buf_addr[b] = 64'(buffer_base(0, b));
  add_job(desc, 1'b1, 1'b0);
  env.sb.forget(buffer_base(0, 3), buffer_base(0, 5));
  env.sb.allow(buffer_base(0, 3), buffer_base(0, 5), "images of the failed frame");
  last_low_exp[7:0] = 8'(ST_ERR_SLVERR);
  env.sb.forget(status_addr_of(1), status_addr_of(1) + 1);
  env.sb.expect_byte(status_addr_of(1), 8'(ST_ERR_SLVERR));
  jobs_done_exp--;
  jobs_err_exp++;
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued));
  wait_jobs(60_000);
  env.apb.read(REG_LAST_STATUS_LO, last);
  if (last[7:0] != 8'(ST_ERR_SLVERR) || last[10:8] != 3'd4) fail($sformatf("status of the failed angle %h", last));
  last_low_exp = last;
  check_jobs(1'b0);

  // A one-angle frame after the failed one is clean
  env.mem.clear_errors();
  add_job(job_desc(2, 2, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued));
  wait_jobs(60_000);
  check_jobs(1'b0);
endtask

// DECERR on the fetch of descriptor 1: head kept, no retry, restart runs it
task automatic test_job_decerr_fetch();
  bit [31:0] value;
  record_acquisitions(64, 2, 4);
  setup_jobs(32);
  add_job(job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0));
  env.mem.add_error(desc_entry(1), desc_entry(1) + addr_t'(DESC_BYTES), AXI_RESP_DECERR, 1'b1, 1'b0);
  add_job(job_desc(1, 1, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0));
  jobs_done_exp--;
  start_jobs();
  wait_jobs(60_000);
  env.wait_cycles(2000);
  env.apb.read_check(REG_FATAL_STATUS, 32'h0001_0040, '1, 1'b0, "FATAL_STATUS after the failed fetch");
  env.apb.read_check(REG_DESC_HEAD, 32'd1, '1, 1'b0, "DESC_HEAD after the failed fetch");
  env.apb.read_check(REG_STATUS, 32'h2, 32'h3, 1'b0, "STATUS stopped and idle");
  env.apb.read(REG_IRQ_STATUS, value);
  if (!value[IRQ_SEQ_STOP]) fail("SEQ_STOP not raised");
  if (env.mem.reads_in(desc_entry(1), desc_entry(1) + addr_t'(DESC_BYTES)) != 1)
    fail($sformatf("descriptor 1 fetched %0d times", env.mem.reads_in(desc_entry(1), desc_entry(1) + addr_t'(DESC_BYTES))));

  // Restart fetches descriptor 1 again, now without the error
  env.mem.clear_errors();
  jobs_done_exp++;
  env.apb.write(REG_CTRL, CTRL_SEQ_EN | CTRL_ACQ_EN | CTRL_SEQ_RESTART);
  wait_jobs(60_000);
  check_jobs();
endtask

// DECERR on the status write of a rejected job: final, no retry, restart
task automatic test_job_decerr_status();
  rdg_job_model::desc_t desc;
  bit [31:0] value;
  record_acquisitions(64, 2, 4);
  setup_jobs(32);
  desc = job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b0, 1'b0);
  desc.sound_speed = 16'd999;
  add_job(desc);
  env.mem.add_error(desc_entry(0) + 96, desc_entry(0) + 128, AXI_RESP_DECERR, 1'b0, 1'b1);
  add_job(job_desc(1, 1, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0));
  jobs_done_exp--;
  start_jobs();
  wait_jobs(20_000);
  env.wait_cycles(2000);
  env.apb.read_check(REG_FATAL_STATUS, 32'h0000_0041, '1, 1'b0, "FATAL_STATUS after the failed status write");
  env.apb.read_check(REG_STATUS, 32'h2, 32'h2, 1'b0, "STATUS stopped");
  env.apb.read_check(REG_LAST_STATUS_LO, rdg_job_model::status_low(ST_ERR_SPEED, 0, 1'b0, 16'd0), '1, 1'b0,
                     "LAST_STATUS_LO of the failed status write");
  env.apb.read(REG_IRQ_STATUS, value);
  if (!value[IRQ_SEQ_STOP]) fail("SEQ_STOP not raised");
  if (env.mem.writes_in(desc_entry(0), desc_entry(0) + addr_t'(DESC_BYTES)) != 1)
    fail($sformatf("status of descriptor 0 written %0d times", env.mem.writes_in(desc_entry(0), desc_entry(0) + addr_t'(DESC_BYTES))));
  if (env.mem.writes_in(desc_entry(1), desc_entry(1) + addr_t'(DESC_BYTES)) != 0)
    fail("descriptor 1 ended while the sequencer was stopped");

  env.mem.clear_errors();
  jobs_done_exp++;
  env.apb.write(REG_CTRL, CTRL_SEQ_EN | CTRL_ACQ_EN | CTRL_SEQ_RESTART);
  wait_jobs(60_000);
  check_jobs();
endtask

// Reset in pass 3 of a job, an access in the first cycle after it, then a
// clean job from a new acquisition
task automatic test_job_reset();
  // Only the PASS field is polled
  /* verilator lint_off UNUSEDSIGNAL */
  bit [31:0] status;
  /* verilator lint_on UNUSEDSIGNAL */
  int waited = 0;
  build_reg_table();
  record_acquisitions(64, 1, 4);
  setup_jobs(32);
  add_job(job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1), 1'b1, 1'b0);
  env.sb.allow(buffer_base(0, 0), buffer_base(0, 5), "buffers of the job cut by reset");
  env.sb.allow(status_addr_of(0), status_addr_of(0) + 8, "status of the job cut by reset");
  start_jobs();
  do begin
    env.wait_cycles(8);
    waited += 8;
    env.apb.read(REG_STATUS, status);
  end while (status[6:4] != 3'd3 && waited < 40_000);
  if (status[6:4] != 3'd3) fail("pass 3 was never seen in STATUS");
  env.reset(4);
  env.apb.read_check(REG_STATUS, 32'h0, '1, 1'b0, "STATUS in the first cycle after reset");
  env.wait_cycles(64);
  check_reset_values("after reset in a job");

  // Start again from an empty slot table
  acq.reset();
  forget_predictions();
  env.afe.pending.delete();
  env.release_cycle = ctl.cycle;
  env.sb.clear_windows();
  env.sb.forget('0, '1);
  record_acquisitions(64, 1, 4);
  setup_jobs(32);
  add_job(job_desc(4, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  start_jobs();
  wait_jobs(60_000);
  check_jobs();
endtask

// A short frame in the next acquisition while a job migrates: the job is
// unaffected, the damaged record ends its own job with ERR_DAMAGED, and the
// record after it migrates
task automatic test_job_resync();
  record_acquisitions(64, 1, 4);
  setup_jobs(32);
  add_job(job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0));
  start_jobs();
  env.wait_cycles(1500);
  // +NO_FAULT leaves the second record clean, to separate the effect of the job's traffic
  queue_acquisition($urandom_range(AFE_PHASES - 1, 0), 4000,
                    $test$plusargs("NO_FAULT") ? -1 : $urandom_range(AFE_PHASES * 64 - 20, 80), 0);
  repeat (2) env.afe.push(rdg_afe_drv::quiet());
  queue_separated(1);
  predict();
  if (results.size() != 3 || (results[1].flags == 0) != $test$plusargs("NO_FAULT"))
    fail("model: the second record is not damaged as the test intends");
  env.afe.drain();
  settle_acquisitions();
  add_job(job_desc(1, 1, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0));
  add_job(job_desc(2, 2, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0));
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued));
  wait_jobs(80_000);
  check_jobs();
endtask

// Every channel overranged in every sample after blanking; the record and
// its header counts are exact and the job migrates it
task automatic test_job_overranged();
  afe_instant_t instant;
  configure_ring(RING_BASE, stride_for(64), 4, 64);
  write_fir(1'b1);
  env.apb.write(REG_ACQ_BLANK, 32'd16);
  acq.acq_blank = 16;
  env.apb.write(REG_IRQ_ENABLE, 32'h1FF);
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  instant = rdg_afe_drv::quiet();
  instant.start_phase = 0;
  env.afe.push(instant);
  for (int n = 0; n < AFE_PHASES * 64; n++) begin
    instant = rdg_afe_drv::noise(6000);
    foreach (instant.ovr[ch]) instant.ovr[ch] = 1'b1;
    env.afe.push(instant);
  end
  repeat (2) env.afe.push(rdg_afe_drv::quiet());
  predict();
  env.afe.drain();
  settle_acquisitions();
  setup_jobs(32);
  add_job(job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b1));
  start_jobs();
  wait_jobs(60_000);
  check_jobs();
endtask

// Band window of the throughput jobs, 768 bins of the 2N grid unless +BAND
// gives another width
function automatic rdg_job_model::desc_t throughput_band(rdg_job_model::desc_t desc);
  int band = 768;
  void'($value$plusargs("BAND=%d", band));
  desc.band_lo = 11'(-band / 2);
  desc.band_hi = 11'(band / 2 - 1);
  return desc;
endfunction

// A middle angle of a three-angle frame at 64 x 512 with an acquisition
// running during it, in the throughput mode of the memory
task automatic test_throughput_middle();
  bit [31:0] done;
  bit [31:0] cycles;
  int waited = 0;
  env.mem.set_throughput_mode();
  record_acquisitions(512, 3, 4);
  setup_jobs(32);
  for (int a = 0; a < 3; a++) begin
    rdg_job_model::desc_t desc = throughput_band(job_desc(a, 16'(a), random_angle(), a == 0, a == 2, a == 2, 1'b0));
    desc.buf_addr[2] = 64'(buffer_base(0, 2));
    add_job(desc);
  end
  start_jobs();

  // The acquisition starts as the middle angle starts
  do begin
    env.wait_cycles(64);
    waited += 64;
    env.apb.read(REG_CNT_JOBS_DONE, done);
  end while (done < 1 && waited < 150_000);
  queue_separated(1);
  predict();
  env.afe.drain();
  do begin
    env.wait_cycles(64);
    waited += 64;
    env.apb.read(REG_CNT_JOBS_DONE, done);
  end while (done < 2 && waited < 300_000);
  env.apb.read(REG_JOB_CYCLES, cycles);
  $display("THROUGHPUT middle angle 64 x 512 with an acquisition: %0d cycles, target 90000", cycles);
  if (done < 2 || cycles == 0 || cycles > 90_000) fail($sformatf("the middle angle took %0d cycles, target 90,000", cycles));
  settle_acquisitions();
  wait_jobs(150_000);
  check_jobs();
endtask

// One angle at 64 x 512 into 128 x 512 with 32-cycle read latency and 80%
// ready, against the 90,000-cycle target
task automatic test_throughput_single();
  bit [31:0] cycles;
  env.mem.set_throughput_mode();
  record_acquisitions(512, 1, 2);
  setup_jobs(32);
  add_job(throughput_band(job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0)));
  start_jobs();
  wait_jobs(250_000);
  check_jobs();
  env.apb.read(REG_JOB_CYCLES, cycles);
  $display("THROUGHPUT single angle 64 x 512, band of %0d bins: %0d cycles, target 90000",
           throughput_band(job_desc(0, 0, 16'd0, 1'b1, 1'b1, 1'b1, 1'b0)).band_hi * 2 + 2, cycles);
  if (cycles == 0 || cycles > 90_000) fail($sformatf("one angle took %0d cycles, target 90,000", cycles));
endtask

// -----------------------------------------------------------------------------
// Review cases
// -----------------------------------------------------------------------------
longint status_aw_cycle;
longint damage_irq_cycle;
longint last_slot_aw_cycle;

// First AW of the status line, first rise of o_irq and the last AW that
// starts into the slot, all in testbench cycles
task automatic watch_review(addr_t status_line, addr_t slot_base, addr_t slot_limit);
  bit irq_before = 1'b0;
  bit aw_waiting = 1'b0;
  status_aw_cycle    = -1;
  damage_irq_cycle   = -1;
  last_slot_aw_cycle = -1;
  forever begin
    @(posedge clk);
    if (axi.awvalid && status_aw_cycle < 0 && addr_t'(axi.awaddr) == status_line) status_aw_cycle = ctl.cycle;
    if (irq && !irq_before && damage_irq_cycle < 0) damage_irq_cycle = ctl.cycle;
    if (axi.awvalid && !aw_waiting && addr_t'(axi.awaddr) >= slot_base && addr_t'(axi.awaddr) < slot_limit)
      last_slot_aw_cycle = ctl.cycle;
    irq_before = irq;
    aw_waiting = axi.awvalid && !axi.awready;
  end
endtask

// The frame strobe stops during a record that a job waits for: the slot
// becomes DAMAGED without waiting for the end of the record, the job ends
// with ERR_DAMAGED within JOB_END_BOUND, and a later record migrates
task automatic test_job_strobe_stop();
  localparam int DAMAGE_BOUND = 512;
  rdg_job_model::desc_t desc;
  afe_instant_t instant;
  addr_t        status_addr;
  longint       stop_cycle = -1;
  longint       damage_cycle;
  int           good_instants = $urandom_range(AFE_PHASES * 64 - 40, 60);

  configure_ring(RING_BASE, stride_for(64), 4, 64);
  write_fir(1'b1);
  env.apb.write(REG_IRQ_ENABLE, 32'(1 << IRQ_ACQ_DAMAGED));
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  setup_jobs(32);

  // Job 0 is queued before its acquisition starts, so it waits for the record
  desc = job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0);
  status_addr = status_addr_of(0);
  jobs.write_desc(env.mem, desc_entry(0), desc);
  jobs.end_job(desc, ST_ERR_DAMAGED);
  last_low_exp = rdg_job_model::status_low(ST_ERR_DAMAGED, 3'd0, 1'b0, 16'd0);
  env.sb.expect_word_later(status_addr, last_low_exp);
  env.sb.allow(status_addr + 4, status_addr + 8, "status cycle count");
  jobs_err_exp++;
  jobs_queued++;
  fork
    watch_review(status_addr & ~addr_t'(31), acq.slot_addr(0), acq.slot_limit(0));
  join_none
  start_jobs();
  env.wait_cycles(400);

  // Strobe stops for 64 instants part way through the record, then returns
  instant = rdg_afe_drv::quiet();
  instant.start_phase = $urandom_range(AFE_PHASES - 1, 0);
  env.afe.push(instant);
  for (int n = 0; n < good_instants; n++) env.afe.push(rdg_afe_drv::noise(4000));
  for (int n = 0; n < 64; n++) begin
    instant = rdg_afe_drv::noise(4000);
    instant.strobe = 1'b0;
    env.afe.push(instant);
  end
  repeat (4) env.afe.push(rdg_afe_drv::quiet());
  predict();
  if (results.size() != 1 || results[0].complete || !results[0].flags[1] || result_slot[0] != 0)
    fail("model: the stopped strobe did not end record 0 with lost sync");
  env.afe.drain();
  foreach (env.afe.played[i])
    if (!env.afe.played[i].strobe && stop_cycle < 0) stop_cycle = env.afe.played[i].cycle;
  settle_acquisitions();
  rdg_job_model::release_slot(acq, 0);

  // The written part of the record was checked as it was written
  env.sb.forget(acq.slot_addr(0), acq.slot_limit(0));
  wait_jobs(20_000);
  check_jobs();

  damage_cycle = damage_irq_cycle - 3;
  $display("STROBE STOP: strobe stops at cycle %0d, slot DAMAGED at %0d, last slot AW at %0d, status AW at %0d",
           stop_cycle, damage_cycle, last_slot_aw_cycle, status_aw_cycle);
  if (damage_irq_cycle < 0 || damage_cycle - stop_cycle > longint'(DAMAGE_BOUND))
    fail($sformatf("slot 0 became DAMAGED %0d cycles after the strobe stopped, bound %0d",
                   damage_cycle - stop_cycle, DAMAGE_BOUND));
  if (status_aw_cycle < 0 || status_aw_cycle - damage_cycle > longint'(JOB_END_BOUND))
    fail($sformatf("status of job 0 presented %0d cycles after the slot became DAMAGED, bound %0d",
                   status_aw_cycle - damage_cycle, JOB_END_BOUND));
  if (status_aw_cycle >= 0 && status_aw_cycle < damage_cycle)
    fail("job 0 ended before its record was damaged");

  // The port resynchronizes and the next record migrates
  more_acquisitions(1);
  add_job(job_desc(1, 1, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0));
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued));
  wait_jobs(60_000);
  check_jobs();
endtask

// A descriptor is rejected while its record is FILLING. The next job
// releases that slot as stale, which sets its discard flag, the writer frees
// it when the record ends, and a later acquisition takes it
task automatic test_job_discard();
  rdg_job_model::desc_t desc;
  // Only slot 0 is polled
  /* verilator lint_off UNUSEDSIGNAL */
  bit [31:0] state;
  /* verilator lint_on UNUSEDSIGNAL */
  bit [31:0] stale;
  int waited = 0;

  configure_ring(RING_BASE, stride_for(64), 2, 64);
  write_fir(1'b1);
  env.apb.write(REG_IRQ_ENABLE, 32'h1FF);
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  setup_jobs(32);
  queue_separated(2);
  predict();
  if (result_slot.size() != 2 || result_slot[0] != 0 || result_slot[1] != 1)
    fail("model: records 0 and 1 are not in slots 0 and 1");

  // Job 0 fails its checks, job 1 releases slot 0 and waits for record 1
  desc = job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0);
  desc.sound_speed = 16'd999;
  add_job(desc);
  add_job(job_desc(1, 1, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0), 1'b1, 1'b1, 1'b1);
  if (!acq.discard[0] || jobs.cnt_stale != 1) fail("model: job 1 did not release slot 0 while FILLING");

  // The sequencer starts once record 0 is being written
  fork
    env.afe.drain();
  join_none
  do begin
    env.wait_cycles(4);
    waited += 4;
    env.apb.read(REG_SLOT_STATE, state);
  end while (state[1:0] != SLOT_FILLING && waited < 4000);
  start_jobs();
  waited = 0;
  do begin
    env.wait_cycles(4);
    waited += 4;
    env.apb.read(REG_CNT_SLOT_STALE, stale);
    env.apb.read(REG_SLOT_STATE, state);
    if (state[1:0] == SLOT_FILLED) fail("slot 0 became FILLED after its release");
  end while (stale == 0 && waited < 4000);
  if (stale != 32'd1) fail($sformatf("CNT_SLOT_STALE %0d after job 1 paired", stale));
  if (state[1:0] != SLOT_FILLING) fail("slot 0 was no longer FILLING when job 1 released it, so the case was not reached");

  // Slot 0 drains to FREE and never shows FILLED
  waited = 0;
  do begin
    env.wait_cycles(4);
    waited += 4;
    env.apb.read(REG_SLOT_STATE, state);
    if (state[1:0] == SLOT_FILLED) fail("slot 0 became FILLED after its release");
  end while (state[1:0] == SLOT_FILLING && waited < 8000);
  if (state[1:0] != SLOT_FREE) fail($sformatf("slot 0 is in state %0d after its record ended, expected FREE", state[1:0]));
  env.afe.drain();
  settle_acquisitions();
  rdg_job_model::release_slot(acq, 1);
  wait_jobs(60_000);
  check_jobs();

  // Record 2 takes slot 0 and is not dropped
  more_acquisitions(1);
  if (result_slot.size() != 3 || result_slot[2] != 0) fail("model: record 2 did not take slot 0");
  add_job(job_desc(2, 2, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0));
  env.apb.write(REG_DESC_TAIL, 32'(jobs_queued));
  wait_jobs(60_000);
  check_jobs();
  env.apb.read_check(REG_CNT_ACQ_DROP, 32'h0, '1, 1'b0, "CNT_ACQ_DROP");
  env.apb.read_check(REG_CNT_ACQ_DONE, 32'(acq.cnt_done), '1, 1'b0, "CNT_ACQ_DONE");
  env.apb.read_check(REG_CNT_ACQ_DMG, 32'h0, '1, 1'b0, "CNT_ACQ_DAMAGED");
endtask

// Scene of fixed channel data at a chosen amplitude, behind a start instant
int scene[AFE_PHASES * 64][NUM_CH];

function automatic void push_scene(ref afe_instant_t stream[$], input int amplitude);
  afe_instant_t instant = rdg_afe_drv::quiet();
  instant.start_phase = 0;
  stream.push_back(instant);
  for (int n = 0; n < AFE_PHASES * 64; n++) begin
    instant = rdg_afe_drv::quiet();
    foreach (instant.sample[ch]) instant.sample[ch] = ADC_W'(scene[n][ch] * amplitude / 1000);
    stream.push_back(instant);
  end
  repeat (2) stream.push_back(rdg_afe_drv::quiet());
endfunction

// Common pass-4 input exponent of the scene at each amplitude, from a record
// taken after reset on its own, or of the second of two frames taken after
// reset when a first amplitude is given. The DC tracker carries over from
// one frame to the next, so the second record differs by a unit or so.
function automatic int scene_exponent(int amplitude, rdg_job_model::desc_t desc, int first_amplitude = 0);
  rdg_acq_model                trial = new();
  rdg_mig_model                model = new();
  rdg_acq_model::acq_result_t  found[$];
  afe_instant_t                stream[$];
  trial.acq_len  = acq.acq_len;
  trial.fir_coef = acq.fir_coef;
  repeat (2) stream.push_back(rdg_afe_drv::quiet());
  if (first_amplitude > 0) push_scene(stream, first_amplitude);
  push_scene(stream, amplitude);
  trial.run_front(stream, found);
  model.angle       = int'(desc.angle);
  model.sound_speed = int'(desc.sound_speed);
  model.rec_len     = int'(desc.rec_len);
  model.demod       = int'(desc.demod);
  model.band_lo     = int'(desc.band_lo);
  model.band_hi     = int'(desc.band_hi);
  model.out_exp     = 127;
  model.run(found[found.size()-1].record);
  return model.align_exp[3];
endfunction

// Two frames of one scene whose largest pass-3 component crosses a power of
// two: the B-mode levels move only by the amplitude ratio
task automatic test_job_bfp_step();
  rdg_job_model::desc_t desc;
  afe_instant_t stream[$];
  int     low = 1500;
  int     high = 3000;
  int     exp_low;
  int     exp_high;
  int     exp_seen[2];
  real    expected;
  real    mean;
  int     count = 0;
  longint sum = 0;

  foreach (scene[n, ch]) scene[n][ch] = $urandom_range(2000, 0) - 1000;
  configure_ring(RING_BASE, stride_for(64), 4, 64);
  write_fir(1'b1);
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);
  setup_jobs(32);
  desc = job_desc(0, 0, random_angle(), 1'b1, 1'b1, 1'b1, 1'b0);

  // Bisect the amplitude to a pair a few percent apart that straddles the crossing
  exp_low  = scene_exponent(low, desc);
  exp_high = scene_exponent(high, desc);
  if (exp_high <= exp_low) fail("model: doubling the scene left the pass-3 exponent unchanged");
  while (high - low > low / 64) begin
    int middle = (low + high) / 2;
    if (scene_exponent(middle, desc) > exp_low) high = middle;
    else low = middle;
  end

  // Raise the second amplitude in steps of the bisection until the second
  // frame, taken after the first, crosses as well
  exp_low = scene_exponent(low, desc);
  for (int step = 0; step < 8 && scene_exponent(high, desc, low) <= exp_low; step++) high += low / 64;

  // Both frames, then one job each with the same OUT_EXP
  push_scene(stream, low);
  push_scene(stream, high);
  foreach (stream[i]) env.afe.push(stream[i]);
  predict();
  env.afe.drain();
  settle_acquisitions();
  for (int f = 0; f < 2; f++) begin
    rdg_job_model::desc_t frame_desc = job_desc(f, 16'(f), desc.angle, 1'b1, 1'b1, 1'b1, 1'b0);
    add_job(frame_desc);
    exp_seen[f] = mig.align_exp[3];
  end
  $display("BFP STEP: amplitudes %0d and %0d, pass-3 exponents %0d and %0d, OUT_EXP %0d", low, high,
           exp_seen[0], exp_seen[1], out_exp_reg);
  if (exp_seen[1] != exp_seen[0] + 1) fail("the two frames do not straddle a power of two in pass 3, so the case was not reached");
  start_jobs();
  wait_jobs(120_000);
  check_jobs();

  // Level change between the frames, over pixels clear of both clamps
  for (int i = 0; i < 64 * LAT_SIZE; i++) begin
    int first  = int'(env.mem.peek(buffer_base(0, 3) + addr_t'(i)));
    int second = int'(env.mem.peek(buffer_base(1, 3) + addr_t'(i)));
    if (first == 0 || first == 255 || second == 0 || second == 255) continue;
    sum += longint'(second) - longint'(first);
    count++;
  end
  expected = real'(mig.det_range) * 256.0 * ($ln(real'(high) / real'(low)) / $ln(2.0)) / 65536.0;
  mean     = (count > 0) ? real'(sum) / real'(count) : 1.0e9;
  $display("BFP STEP: mean B-mode change %.2f over %0d pixels, %.2f expected from the amplitude ratio", mean,
           count, expected);
  if (count < 64 * LAT_SIZE / 2 || mean - expected > 2.0 || expected - mean > 2.0)
    fail($sformatf("B-mode level moved by %.2f between the frames, %.2f expected", mean, expected));
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_test(string name);
  $display("TEST %s", name);
  case (name)
    "reg_reset":         test_reg_reset();
    "reg_det_reset":     test_reg_det_reset();
    "apb_reset":         test_apb_reset();
    "acq_zero":          test_acq_zero();
    "acq_64":            test_acq_64();
    "acq_128":           test_acq_128();
    "acq_ring_full":     test_acq_ring_full();
    "acq_slow_b":        test_acq_slow_b();
    "acq_short_frame":   test_acq_short_frame();
    "acq_lost_sync":     test_acq_lost_sync();
    "acq_slverr_data":   test_acq_slverr_data();
    "acq_slverr_header": test_acq_slverr_header();
    "acq_reset":         test_acq_reset();
    "acq_planewave":     test_acq_planewave("points_10");
    "acq_speckle":       test_acq_planewave("speckle_0");
    "job_desc_checks":   test_job_desc_checks();
    "job_single_angle":  test_job_single_angle();
    "job_steep_angle":   test_job_steep_angle();
    "job_evanescent":    test_job_evanescent();
    "job_frame_3":       test_job_frame_3();
    "job_one_angle":     test_job_one_angle();
    "job_pairing":       test_job_pairing();
    "job_abort":         test_job_abort();
    "job_slverr_comp":   test_job_slverr_comp();
    "job_decerr_fetch":  test_job_decerr_fetch();
    "job_decerr_status": test_job_decerr_status();
    "job_reset":         test_job_reset();
    "job_resync":        test_job_resync();
    "job_overranged":    test_job_overranged();
    "throughput_single": test_throughput_single();
    "throughput_middle": test_throughput_middle();
    "job_strobe_stop":   test_job_strobe_stop();
    "job_discard":       test_job_discard();
    "job_bfp_step":      test_job_bfp_step();
    "random":            test_random();
    "health_model", "health_planted", "health_edges", "health_overranged", "health_blanking", "health_shadow",
        "health_abort",
        "health_unusable", "health_random", "health_robust_points", "health_robust_speckle",
        "health_impulse_edges", "health_impulse_pairs", "health_impulse_large", "health_repair_phase":
      run_health_test(name);
    default:             run_grid_test(name);
  endcase
endtask
