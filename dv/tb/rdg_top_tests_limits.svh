// =============================================================================
// rdg_top_tests_limits.svh : dead, hot and floor limits at their boundaries
// =============================================================================

// -----------------------------------------------------------------------------
// Scene and exact energies
// -----------------------------------------------------------------------------
localparam int LIMIT_FIR_GAIN_PCT = 180;

typedef enum int {
  LIMIT_NONE,
  LIMIT_INSIDE,
  LIMIT_OUTSIDE
} limit_side_e;

// One fs/4 tone per channel, amplitudes spread evenly on a log scale between
// low and high ADC LSB, with a slow envelope and one LSB of noise
function automatic void limit_scene(int len, real low, real high);
  real amplitude[NUM_CH];
  real phase[NUM_CH];
  health_scene = new[AFE_PHASES * len];
  foreach (amplitude[c]) begin
    amplitude[c] = low * $pow(high / low, $urandom_range(1000, 0) / 1000.0);
    phase[c]     = $urandom_range(1000, 0) / 1000.0 * 6.2832;
  end
  foreach (health_scene[n, c]) begin
    real envelope = 0.8 + 0.2 * $sin(6.2832 * n / 83.0 + c);
    health_scene[n][c] = int'(amplitude[c] * envelope * $cos(3.14159265 * n / 2.0 + phase[c])) +
                         $urandom_range(2, 0) - 1;
  end
endfunction

// Energies of the record that the scene will give when it is queued next.
// The DC trackers carry over from earlier records, so the whole stream since
// the reset is replayed in a model of its own.
function automatic void limit_energies(output int unsigned energy[NUM_CH]);
  rdg_acq_model               trial = new();
  rdg_acq_model::acq_result_t found[$];
  afe_instant_t               stream[$];
  afe_instant_t               instant;
  trial.acq_len   = acq.acq_len;
  trial.acq_blank = acq.acq_blank;
  trial.dc_shift  = acq.dc_shift;
  trial.fir_coef  = acq.fir_coef;
  trial.health    = health_params(0, 0, 0, 0);
  foreach (env.afe.played[i]) if (env.afe.played[i].cycle >= env.release_cycle) stream.push_back(env.afe.played[i]);
  foreach (env.afe.pending[i]) stream.push_back(env.afe.pending[i]);
  instant = rdg_afe_drv::quiet();
  instant.start_phase = 0;
  stream.push_back(instant);
  foreach (health_scene[n]) begin
    instant = rdg_afe_drv::quiet();
    foreach (instant.sample[c]) instant.sample[c] = scene_sample(n, c);
    stream.push_back(instant);
  end
  repeat (8) stream.push_back(rdg_afe_drv::quiet());
  trial.run_front(stream, found);
  foreach (energy[c]) energy[c] = rdg_health_model::energy(found[$].record[c], found[$].len);
endfunction

// -----------------------------------------------------------------------------
// Limits from the energies
// -----------------------------------------------------------------------------
typedef struct {
  int unsigned floor;
  int unsigned median;
  int          above;
  int          dead_channel;
  int unsigned dead_ratio;
  longint      dead_gap;
  int          hot_channel;
  int unsigned hot_ratio;
  longint      hot_gap;
} limit_case_t;

// The dead ratio that puts channel a just inside (not dead) or just outside
// (dead) the limit 256 E < M RD, with the distance of 256 E from M RD. A wide
// ratio is one above 256, for a channel above the median.
function automatic bit dead_limit(int unsigned energy, int unsigned median, limit_side_e side, bit wide,
                                  output int unsigned ratio, output longint gap);
  longint scaled = 256 * longint'(energy);
  longint below = scaled / longint'(median);
  if (energy == 0 || (!wide && energy >= median)) return 1'b0;
  if (wide && (below <= 256 || below + 1 > 65535)) return 1'b0;
  if (side == LIMIT_INSIDE) begin
    if (below < 1) return 1'b0;
    ratio = int'(below);
    gap   = scaled - longint'(median) * below;
  end else begin
    ratio = int'(below + 1);
    gap   = longint'(median) * (below + 1) - scaled;
  end
  return 1'b1;
endfunction

// The hot ratio that puts channel h just inside (not hot) or just outside
// (hot) the limit 256 E > M RH
function automatic bit hot_limit(int unsigned energy, int unsigned median, limit_side_e side,
                                 output int unsigned ratio, output longint gap);
  longint scaled = 256 * longint'(energy);
  longint above = (scaled + longint'(median) - 1) / longint'(median);
  if (energy <= median) return 1'b0;
  if (side == LIMIT_INSIDE) begin
    if (above > 65535) return 1'b0;
    ratio = int'(above);
    gap   = longint'(median) * above - scaled;
  end else begin
    if (above - 1 > 65535) return 1'b0;
    ratio = int'(above - 1);
    gap   = scaled - longint'(median) * (above - 1);
  end
  return 1'b1;
endfunction

// Searches the floor (0 or a channel's energy) and the channels for the
// smallest distance to the dead limit, then to the hot limit, or the other
// way round
function automatic limit_case_t closest_limits(int unsigned energy[NUM_CH], limit_side_e dead_side,
                                               limit_side_e hot_side, bit hot_first, bit wide = 1'b0);
  limit_case_t best;
  int unsigned floors[$];
  best.dead_channel = -1;
  best.hot_channel  = -1;
  floors.push_back(0);
  foreach (energy[c]) floors.push_back(energy[c]);
  foreach (floors[f]) begin
    limit_case_t trial;
    trial.floor        = floors[f];
    trial.median       = rdg_health_model::median(energy, trial.floor, trial.above);
    trial.dead_channel = -1;
    trial.hot_channel  = -1;
    if (trial.above < NUM_CH / 4 || trial.median == 0) continue;
    foreach (energy[c]) begin
      int unsigned ratio;
      longint gap;
      if (energy[c] < trial.floor) continue;
      if (dead_limit(energy[c], trial.median, dead_side, wide, ratio, gap) &&
          (trial.dead_channel < 0 || gap < trial.dead_gap)) begin
        trial.dead_channel = c;
        trial.dead_ratio   = ratio;
        trial.dead_gap     = gap;
      end
    end
    // With a wide dead ratio the hot channel must lie above the dead limit
    foreach (energy[c]) begin
      int unsigned ratio;
      longint gap;
      if (energy[c] < trial.floor) continue;
      if (wide && trial.dead_channel >= 0 &&
          256 * longint'(energy[c]) < longint'(trial.median) * longint'(trial.dead_ratio)) continue;
      if (hot_limit(energy[c], trial.median, hot_side, ratio, gap) &&
          (trial.hot_channel < 0 || gap < trial.hot_gap)) begin
        trial.hot_channel = c;
        trial.hot_ratio   = ratio;
        trial.hot_gap     = gap;
      end
    end
    if (trial.dead_channel < 0 || trial.hot_channel < 0) continue;
    if (best.dead_channel < 0) best = trial;
    else if (!hot_first && (trial.dead_gap < best.dead_gap ||
                            (trial.dead_gap == best.dead_gap && trial.hot_gap < best.hot_gap)))
      best = trial;
    else if (hot_first && (trial.hot_gap < best.hot_gap ||
                           (trial.hot_gap == best.hot_gap && trial.dead_gap < best.dead_gap)))
      best = trial;
  end
  return best;
endfunction

// Channel of the given rank in ascending energy
function automatic int energy_rank(int unsigned energy[NUM_CH], int rank);
  int order[$];
  for (int c = 0; c < NUM_CH; c++) order.push_back(c);
  order.sort() with (energy[item]);
  return order[rank];
endfunction

// -----------------------------------------------------------------------------
// Test
// -----------------------------------------------------------------------------
// Records whose health registers put chosen channels just inside and just
// outside the dead limit, the hot limit and the floor, at small energies
// where the distance can be 0 or 1 and at energies above 2^24. Every mark,
// count and median is checked in the header and the counters. With
// +WIDE_DEAD the dead cases take a channel above the median and a dead ratio
// above 256, which marks most channels dead but is the only way to give the
// dead-ratio product a multiplier above eight bits.
task automatic test_health_limits();
  string       kinds[$] = '{"equal", "dead_in", "dead_out", "hot_in", "hot_out", "floor_in", "floor_out", "off",
                            "equal", "dead_in", "dead_out", "hot_in", "hot_out", "floor_in", "floor_out"};
  logic [15:0] taps[FIR_TAPS];
  int          records = kinds.size();
  bit          wide_dead = $test$plusargs("WIDE_DEAD");

  configure_ring(RING_BASE, stride_for(64), records + 1, 64);
  env.apb.write(REG_IRQ_ENABLE, 32'h1FF);
  $readmemh("dv/tests/cases/fir_taps.hex", taps);
  if ($isunknown(taps[FIR_TAPS-1])) fail("dv/tests/cases/fir_taps.hex could not be read");
  for (int k = 0; k < FIR_TAPS; k++) begin
    acq.fir_coef[k] = shortint'(int'(shortint'(taps[k])) * LIMIT_FIR_GAIN_PCT / 100);
    env.apb.write(12'(REG_FIR_COEF + 4 * k), 32'(unsigned'(acq.fir_coef[k])));
  end
  env.apb.write(REG_CTRL, CTRL_ACQ_EN);

  for (int r = 0; r < records; r++) begin
    bit                        bright = r >= 8;
    int unsigned               energy[NUM_CH];
    limit_case_t               pick;
    rdg_health_model::params_t params;
    rdg_health_model::marks_t  marks;
    int                        floor_channel = -1;
    string                     kind = kinds[r];

    if (bright) limit_scene(64, 500.0, 8000.0);
    else limit_scene(64, 3.0, 30.0);
    limit_energies(energy);
    pick.dead_channel = -1;
    pick.hot_channel  = -1;
    case (kind)
      "equal": begin
        pick.floor      = 0;
        pick.median     = rdg_health_model::median(energy, 0, pick.above);
        pick.dead_ratio = 256;
        pick.hot_ratio  = 256;
      end
      "dead_in":  pick = closest_limits(energy, LIMIT_INSIDE, LIMIT_OUTSIDE, 1'b0, wide_dead);
      "dead_out": pick = closest_limits(energy, LIMIT_OUTSIDE, LIMIT_INSIDE, 1'b0, wide_dead);
      "hot_in":   pick = closest_limits(energy, LIMIT_OUTSIDE, LIMIT_INSIDE, 1'b1);
      "hot_out":  pick = closest_limits(energy, LIMIT_INSIDE, LIMIT_OUTSIDE, 1'b1);
      "floor_in", "floor_out": begin
        // The fifth lowest channel whose energy is at or above 2^24 in the bright records
        int rank = 4;
        if (bright) while (rank < NUM_CH - 1 && energy[energy_rank(energy, rank)] < 32'h0100_0000) rank++;
        floor_channel   = energy_rank(energy, rank);
        pick.floor      = energy[floor_channel] + (kind == "floor_out" ? 1 : 0);
        pick.median     = rdg_health_model::median(energy, pick.floor, pick.above);
        pick.dead_ratio = 0;
        pick.hot_ratio  = 0;
      end
      default: begin
        pick.floor      = 0;
        pick.median     = rdg_health_model::median(energy, 0, pick.above);
        pick.dead_ratio = 0;
        pick.hot_ratio  = 0;
      end
    endcase
    if ((kind.substr(0, 3) == "dead" || kind.substr(0, 2) == "hot") && (pick.dead_channel < 0 || pick.hot_channel < 0))
    begin
      fail($sformatf("record %0d (%s): no channel reaches the limits", r, kind));
      continue;
    end

    // At small energies the primary limit must be met exactly, or missed by one
    if (!bright && kind != "equal" && pick.dead_channel >= 0) begin
      longint gap = (kind.substr(0, 2) == "hot") ? pick.hot_gap : pick.dead_gap;
      if (gap > 1) fail($sformatf("record %0d (%s): closest distance to the limit is %0d, so the case was not reached",
                                  r, kind, gap));
    end

    params = health_params(0, pick.floor, pick.dead_ratio, pick.hot_ratio);
    write_health(params);
    acq.health_of[r] = params;
    queue_health_scene();
    predict();
    marks = results[r].marks;
    $display("LIMITS record %0d (%s): floor %0d, median %0d of %0d, dead ratio %0d, hot ratio %0d", r, kind,
             pick.floor, pick.median, pick.above, pick.dead_ratio, pick.hot_ratio);

    // The model must land on the case the test aimed at
    if (!marks.valid || marks.median != pick.median || marks.above != pick.above)
      fail($sformatf("record %0d: model median %0d of %0d, the test computed %0d of %0d", r, marks.median,
                     marks.above, pick.median, pick.above));
    if (pick.dead_channel >= 0) begin
      bit dead_expected = kind == "dead_out" || kind == "hot_in";
      $display("LIMITS   dead channel %0d: energy %0d, 256 E %s M RD by %0d, dead %0b", pick.dead_channel,
               energy[pick.dead_channel], dead_expected ? "below" : "at or above", pick.dead_gap,
               marks.dead[pick.dead_channel]);
      if (marks.dead[pick.dead_channel] != dead_expected) fail($sformatf("record %0d: dead channel not reached", r));
    end
    if (pick.hot_channel >= 0) begin
      bit hot_expected = kind == "hot_out" || kind == "dead_in";
      $display("LIMITS   hot channel %0d: energy %0d, 256 E %s M RH by %0d, hot %0b", pick.hot_channel,
               energy[pick.hot_channel], hot_expected ? "above" : "at or below", pick.hot_gap,
               marks.hot[pick.hot_channel]);
      if (marks.hot[pick.hot_channel] != hot_expected) fail($sformatf("record %0d: hot channel not reached", r));
    end
    if (kind == "equal") begin
      int at_median = 0;
      foreach (energy[c]) if (energy[c] == pick.median && !marks.dead[c] && !marks.hot[c]) at_median++;
      $display("LIMITS   %0d channels at the median, unmarked; %0d flagged", at_median, marks.flagged);
      if (at_median == 0) fail($sformatf("record %0d: no unmarked channel at the median", r));
    end
    if (floor_channel >= 0) begin
      bit below = kind == "floor_out";
      $display("LIMITS   floor channel %0d: energy %0d, dead %0b", floor_channel, energy[floor_channel],
               marks.dead[floor_channel]);
      if (marks.dead[floor_channel] != below) fail($sformatf("record %0d: floor channel not reached", r));
    end
    if (kind == "off" && marks.flagged != 0) fail($sformatf("record %0d: channels flagged with the limits off", r));
    env.afe.drain();
  end

  settle_acquisitions();
  env.wait_cycles(64);
  check_acq_registers();
  check_health_counters();
endtask
