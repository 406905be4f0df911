// =============================================================================
// rdg_afe_drv.svh : AFE deserializer model and sample stream
// =============================================================================

typedef struct {
  logic signed [ADC_W-1:0] sample      [NUM_CH];
  bit                      ovr         [NUM_CH];
  int                      frame_cycles;
  bit                      strobe;
  int                      start_phase;
  longint                  cycle;
} afe_instant_t;

class rdg_afe_drv;

  virtual rdg_afe_if vif;
  virtual rdg_tb_ctl_if ctl;
  afe_instant_t      pending[$];
  afe_instant_t      played [$];
  bit                keep_log = 1'b1;
  bit                idle_noise = 1'b0;
  // A start pulse in the next driven cycle, whatever the phase
  bit                force_start;
  longint            cycle;
  longint            instants;

  function new(virtual rdg_afe_if bus);
    vif = bus;
  endfunction

  // ---------------------------------------------------------------------------
  // Instant builders
  // ---------------------------------------------------------------------------
  static function afe_instant_t quiet();
    afe_instant_t instant;
    foreach (instant.sample[ch]) begin
      instant.sample[ch] = '0;
      instant.ovr[ch]    = 1'b0;
    end
    instant.frame_cycles = AFE_PHASES;
    instant.strobe       = 1'b1;
    instant.start_phase  = -1;
    instant.cycle        = -1;
    return instant;
  endfunction

  static function afe_instant_t noise(int amplitude);
    afe_instant_t instant = quiet();
    foreach (instant.sample[ch]) instant.sample[ch] = ADC_W'($urandom_range(2 * amplitude, 0) - amplitude);
    return instant;
  endfunction

  function void push(afe_instant_t instant);
    pending.push_back(instant);
  endfunction

  function int backlog();
    return pending.size();
  endfunction

  // ---------------------------------------------------------------------------
  // Drive
  // ---------------------------------------------------------------------------
  task play(afe_instant_t instant);
    instant.cycle = (ctl != null) ? ctl.cycle : cycle;
    for (int phase = 0; phase < instant.frame_cycles; phase++) begin
      for (int lane = 0; lane < AFE_LANES; lane++) begin
        vif.data[lane] <= instant.sample[AFE_PHASES*lane+phase];
        vif.ovr[lane]  <= instant.ovr[AFE_PHASES*lane+phase];
      end
      vif.frame     <= (phase == 0) && instant.strobe;
      vif.acq_start <= (phase == instant.start_phase) || force_start;
      force_start = 1'b0;
      @(posedge vif.i_clk);
      cycle++;
    end
    instants++;
    if (keep_log) played.push_back(instant);
  endtask

  task run();
    vif.data      <= '0;
    vif.ovr       <= '0;
    vif.frame     <= 1'b0;
    vif.acq_start <= 1'b0;
    forever begin
      if (pending.size() > 0) play(pending.pop_front());
      else if (idle_noise) play(noise(64));
      else play(quiet());
    end
  endtask

  // Waits until every queued instant has been driven
  task drain();
    while (pending.size() > 0) @(posedge vif.i_clk);
  endtask

endclass
