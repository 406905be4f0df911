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
  add_reg("BUILD",           12'h004, 32'h0000_07A4, 32'h0,         1'b1);
  add_reg("CTRL",            12'h008, 32'h0,         32'h0000_0001, 1'b0);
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
  add_reg("HEALTH_DEAD",     12'h070, 32'h0,         32'h0000_FFFF, 1'b0);
  add_reg("HEALTH_HOT",      12'h074, 32'h0,         32'h0000_FFFF, 1'b0);
  add_reg("HEALTH_IMPULSE",  12'h078, 32'h0,         32'h0000_FFFF, 1'b0);
  add_reg("DET_GAIN",        12'h080, 32'h0,         32'h0000_FFFF, 1'b0);
  add_reg("DET_RANGE",       12'h084, 32'h0,         32'h0000_FFFF, 1'b0);
  add_reg("CPLX_SHIFT",      12'h088, 32'h0,         32'h0000_001F, 1'b0);
  add_reg("OUT_EXP",         12'h08C, 32'h0,         32'h0000_00FF, 1'b0);
  add_reg("FFT_SCHED_P1",    12'h090, 32'h3FE,       32'h0000_03FF, 1'b0);
  add_reg("FFT_SCHED_P2",    12'h094, 32'h3FE,       32'h0000_03FF, 1'b0);
  add_reg("FFT_SCHED_P3",    12'h098, 32'h3FE,       32'h0000_03FF, 1'b0);
  add_reg("FFT_SCHED_P4",    12'h09C, 32'h3FE,       32'h0000_03FF, 1'b0);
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
    env.apb.read_check(reg_table[i].addr, reg_table[i].reset, '1, 1'b0,
                       {reg_table[i].name, " ", when});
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
    if (slot < 0) continue;
    wait_slot_done(slot, 16 * AFE_PHASES * results[n].len + 8000);
    acq.finish(slot, results[n].complete && results[n].flags == 0 && !bus_error[slot]);
    if (results[n].complete && !bus_error[slot]) check_slot_written(slot);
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
  // Read data of an access that must fail is not checked
  /* verilator lint_off UNUSEDSIGNAL */
  bit [31:0] value;
  /* verilator lint_on UNUSEDSIGNAL */
  build_reg_table();
  env.apb.read_check(REG_BUILD, 32'h0000_07A4, '1, 1'b0, "BUILD of the default build");
  check_reset_values("after reset");

  // Write and read back every writable field, with random strobes
  foreach (reg_table[i]) begin
    bit [31:0] data = $urandom;
    bit [3:0]  strb = 4'($urandom);
    bit [31:0] byte_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    if (reg_table[i].read_only || reg_table[i].rw_mask == 0) continue;
    if (reg_table[i].addr >= REG_RING_BASE_LO && reg_table[i].addr <= REG_RING_SLOTS) data = data & 32'hFFFF_FFF0;
    env.apb.write(reg_table[i].addr, data, strb);
    env.apb.read_check(reg_table[i].addr,
                       ((data & byte_mask) | (reg_table[i].reset & ~byte_mask)) & reg_table[i].rw_mask,
                       '1, 1'b0, {reg_table[i].name, " write"});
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
  fail($sformatf("test %s needs the job-path model, which is not written yet", name));
endtask

// -----------------------------------------------------------------------------
// Dispatch
// -----------------------------------------------------------------------------
task automatic run_test(string name);
  $display("TEST %s", name);
  case (name)
    "reg_reset":         test_reg_reset();
    "apb_reset":         test_apb_reset();
    "acq_zero":          test_acq_zero();
    "acq_64":            test_acq_64();
    "acq_128":           test_acq_128();
    "acq_ring_full":     test_acq_ring_full();
    "acq_short_frame":   test_acq_short_frame();
    "acq_lost_sync":     test_acq_lost_sync();
    "acq_slverr_data":   test_acq_slverr_data();
    "acq_slverr_header": test_acq_slverr_header();
    "acq_reset":         test_acq_reset();
    "acq_planewave":     test_acq_planewave("points_10");
    "acq_speckle":       test_acq_planewave("speckle_0");
    "job_desc_checks":   test_job_desc_checks();
    default:             test_not_modelled(name);
  endcase
endtask
