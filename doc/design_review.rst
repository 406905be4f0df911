=====================
Design review record
=====================

1. Method
=========

The architecture plan was reviewed before any design work by reviewers who had
no part in it and who had only the requirements and the plan. They worked
concrete cases through the plan step by step and reported only faults that they
could show with a failing case. A second review of the plan added five cases,
and the review of the changed plan (2N source grid, rotations on the lane
inputs, impulse detection before the FIR, area budgets) added rows 17 to 21.
Rows 22 and 23 were not found by a review. They come from the robustness
measurement of the health units, split by fault class, and changed the impulse
rule and the channel repair. Row 24 was found by the reorder-buffer proof with
discards and error responses, and rows 25 to 27 by a read of the register and
ring RTL against the interface datasheet. Rows 28 to 32 were found by
measurements at the ports, by a read of the RTL and by a probe that started
the block from a random state with a short reset. The changes of rows 22 to
32 have not had a review by reviewers outside the change.
Each finding below gives the case, its severity, the change made and the test
or run that covers it. Every test named is a line of a unit list in
``dv/units``, of ``dv/tests/top.list`` (``make test``) or of
``dv/tests/long/top_long.list`` (``make test-long``), as the row says. A row
whose test fails or whose figure is missed says so, and the failing test is
listed as a known issue in the test plan.

2. Findings
===========

The following table holds the findings.

== ================================================ ======== ================================================ =========================================
#  Failing case                                     Severity Fix                                              Covering test or run
== ================================================ ======== ================================================ =========================================
1  Pairing jobs with the oldest filled slot slips   High     Every acquisition start takes a 16-bit number,   top: job_pairing (dropped acquisition,
   by one after a dropped acquisition. With two              kept or dropped. Each descriptor names its       rejected descriptor, stale record on a
   slots and three angles a frame, a dropped A3              number. Older slots are released and counted, a  two-slot ring); unit: seq_frames (abort
   lets J3 (+10 degrees) migrate A4 (-10 degrees)            missing record ends the job with ERR_NO_RECORD,  mid-frame).
   and report done. A rejected descriptor or an              and every job uses up its number (interface 4.2,
   abort before pairing shifts pairing the same              6.1).
   way.
2  The Stolt mapping sqrt(f^2 + b) is right only at High     Source frequency sqrt(a f^2 + b) with a per-job  unit: stolt_steered_refill,
   0 degrees. At 20 degrees a flat reflector at 30           a >= 1 and a per-column b (Stolt arithmetic).    steer_job_const_random; top:
   mm lands about 12 pixels shallow. With the right          The window takes up to two samples per output    job_steep_angle (bit-exact at 30
   scale the source advances about 1.06 bins per             and the column buffer delivers two words. Row 32 degrees), job_angle_20 (points at +20 and
   output, so a one-sample refill falls behind.              replaces this mapping.                           -20 degrees, linear and sinc, bit-exact),
                                                                                                              model_acc_points_10_*_long (make
                                                                                                              test-long) and model_acc_points_20_*
                                                                                                              (peaks within one pixel at 10 and 20
                                                                                                              degrees).
3  Frequency kept in FFT order. The pass-1 ramp     High     Pass 1 reads its output buffer with an offset of unit: fft_pass1_tone; top:
   start + k * increment has no jump at k = N/2, so          N/2, so M1 and M2 hold frequency in increasing   job_single_angle at a random steered
   half the band is steered wrong, and the Stolt             order.                                           angle, bit-exact; job_pass_cycles prints
   columns arrive upper half first and stall the                                                              the cycles of each pass and of the pass-3
   trailing load by 800 to 1,000 cycles a strip.                                                              reads, and job_pass_cycles_long (make
                                                                                                              test-long) fails pass-3 reads above
                                                                                                              16,640 cycles at N = 512 and B = 768 (DMA
                                                                                                              arithmetic).
4  The status write lies outside every write-guard  High     Each client has its own windows. The status      top: status checked in every job_* test,
   window, so it is refused, the guard error's               port's window is the last 32 bytes of the        job_decerr_fetch, job_decerr_status.
   status write is refused again and the job never           running job's descriptor entry. An error on a
   ends. A descriptor ring in a DECERR hole loops            status write or a descriptor fetch is final,
   the same way.                                             stops the sequencer and is never retried.
5  Pass 1 fills lines to 16 bits and then rotates   High     Pass 1 fills lines to 15 bits only.              unit: fft_pass1_tone,
   them. 32,000 + 20,000j rotated by -32 degrees                                                              steer_full_scale_tone (20 degrees, no
   has a real part of 37,736 and clips to 32,767.                                                             saturation).
6  Errors on the acquisition writer's own bursts    Medium   The writer owns its responses. Any error marks   unit: acq_slverr; top: acq_slverr_data,
   are not handled. SLVERR on a data burst leaves a          the slot DAMAGED, and a slot becomes FILLED only acq_slverr_header, acq_decerr_*;
   clean header, and a failed header write leaves            after every response of record and header is     job_writer_slverr_data and
   an old header. Routing the error into the job             OKAY. Writer errors never reach a job.           job_writer_slverr_hdr (the error while
   path would fail an unrelated job.                                                                          a job migrates the record before: that
                                                                                                              job ends DONE and exact, the job on the
                                                                                                              damaged record ends ERR_DAMAGED within
                                                                                                              JOB_END_BOUND).
7  Pass-4 rows carry their own exponents and only   Medium   Pass 4 aligns every row to one exponent in an    unit: fft_pass4_order,
   the compounder aligns them, so without it rows            output stage present in every build. With two    fft_pass4_out_exp_sat,
   are written on scales up to 32 times apart. With          lanes each lane alternates rows z and z + 2.     comp_l2_three_angles; top:
   two lanes only two rows arrive side by side.                                                               noopt_job_frame_3, layout_job_frame_3.
8  An angle that is both first and last has         Medium   A first-and-last angle detects directly and      top: job_one_angle (no accumulator
   conflicting rules: it adds a stale accumulator            neither reads nor writes the accumulator.        traffic, image bit-exact).
   or never detects.
9  The cycle budget left out a concurrent           High     The budget counts both. The next descriptor is   make test-long: throughput_single_long
   acquisition and undercounted fill and drain. A            fetched and checked during pass 4.               meets the budget. throughput_middle_long
   middle angle with an acquisition running takes                                                             misses it (100,414 cycles) and is a known
   about 88,000 cycles, not 83,000.                                                                           issue, because pass 4 is bound by its
                                                                                                              accumulator reads.
10 The layout build is not reduced where the cells  Medium   The layout build is stated as about 150,000      None meets it. make synth BUILD=layout
   are: the DDC's 128 multipliers, the corner turns          cells and 1.4 Mbit of macros, and the corner     synthesizes the layout build whole and
   and the per-lane RAM all remain.                          turns may use two-port macros.                   reports cells per unit, and the build is
                                                                                                              far above 150,000 cells (README, known
                                                                                                              issues).
11 The SRAM figure counted bits, not macro          Low      Both figures are budgeted. The RAM wrapper maps  make synth reports the macros used, and
   capacity. 36-bit words waste most of a 64-bit             each array and the specification lists the       the RAM table of the interface
   row, so the full build needs about 2.7 Mbit.              macros.                                          datasheet (section 11) lists them.
12 With L = N = 512 an echo at sample 384 turns its High     The source spectrum is sampled on a 2N grid.     top: grid_512 and layout_grid_512 (L = N
   spectrum by -270 degrees per bin, which                   Pass 1 transforms every channel twice, the       = 512, bit-exact); make test-long: the
   interpolation cannot tell from +90 degrees, so            second time with its input rotated by half a     model_acc_points cases at 512 samples
   points below mid-depth defocus. Padding to 2N             bin, and keeps only the band window (interface   (peaks and image error against float64).
   breaks the cycle budget.                                  6.3). The time origin is the record centre.
13 Impulses clipped after the decimation filter     High     Impulses are detected and replaced after DC      unit: health_impulse_echo,
   look like echoes: 1% spikes reach 27% of the              tracking and the fs/4 mixing, before the FIR     health_impulse_random, health_all; top:
   output windows, and the spike energy hides a              (health arithmetic). Channel energy is           health_planted.
   dead channel.                                             accumulated on the DDC output of the repaired
                                                             samples.
14 A job hangs when the frame strobe stops during   High     Lost sync ends the acquisition in progress at    unit: afe_ingest; top: acq_lost_sync,
   its acquisition: the slot stays FILLING and the           once and its slot becomes DAMAGED. A start pulse job_strobe_stop (job ends ERR_DAMAGED
   job waits without bound.                                  during an acquisition ends it the same way.      within the bound).
15 The B-mode brightness jumps by 6 dB when the     Medium   Pass 4 aligns every angle of every frame to the  unit: fft_pass4_out_exp_sat,
   largest pass-3 component crosses a power of two,          programmed exponent OUT_EXP, with counted        fft_pass4_out_exp_high; top:
   because the frame exponent follows the data.              saturation.                                      job_bfp_step.
16 The sequencer frees a slot that the writer is    Medium   A release of a FILLING slot only sets its        unit: acq_release_filling; top:
   still filling. The writer later sets it FILLED            discard flag. The writer frees the slot after    job_discard.
   behind the ring, and a later acquisition is               its last response, and it never becomes FILLED.
   dropped with no record queued.
17 Impulses compared with adjacent ADC samples      High     Each I or Q sample is compared with the median   unit: health_impulse_echo (full-scale
   cannot be told from echoes. A 5 MHz echo at 20            of five same-branch predictions from neighbours  fs/4 echo, nothing replaced; impulses
   MS/s reads 3000, 0, -3000, 0, so every echo               two, four and six ADC samples away, whose        inside and outside echoes replaced),
   sample departs from the mean of its neighbours            weights sum to 16 so such an echo leaves no      health_impulse_cases; top:
   by its full value.                                        residual (health arithmetic).                    health_impulse_large,
                                                                                                              health_robust_points and
                                                                                                              health_robust_speckle. The last two are
                                                                                                              bit-exact but miss the 35 dB image target
                                                                                                              and are known issues (row 23).
18 The line-exponent tables hold 1,024 entries, but High     Both tables hold 2 N_max entries (FFT            unit: the fft tests of 2,048-line passes;
   pass 2 of N = 1,024 with B = 1,536 has 1,536              arithmetic).                                     make test-long: grid_1024_long (N =
   lines, so later lines lose their exponents.                                                                1,024, B = 1,536, bit-exact).
19 With the 2N grid the budget met 90,000 cycles    High     Pass 3 loads the column buffers at one beat (two unit: stolt_budget_pass (N = 512, B =
   only for narrow band windows: at N = 512 and B =          elements per lane) per cycle from paired tiles   768); make test-long:
   736 passes 2 and 3 take 23,552 cycles each.               (DMA and Stolt arithmetic).                      throughput_single_long, which meets the
                                                                                                              budget, and throughput_middle_long, which
                                                                                                              misses it (row 9).
20 The time origin ignores the DDC's group delay,   Medium   TIME_OFFSET in the descriptor advances every     top: grid_time_offset (bit-exact) and
   so a point at 20.0 mm is imaged at 20.6 mm, four          echo in the pass-2 ramp, which also carries the  model_acc_time_offset, with
   pixels deep.                                              centring (steering arithmetic).                  model_acc_time_offset_long in make
                                                                                                              test-long (every peak within 0.4 pixel of
                                                                                                              its true position).
21 With one AFE silent and one more element dead,   High     An absolute energy floor marks channels dead,    unit: health_median_cases,
   the median is a noise-floor energy, so all 31             the median is taken over the channels above it,  health_pairing; top: health_unusable (33
   live channels are marked hot, the dead ones are           and a record with more than half of its channels silent channels), health_overranged
   not, and the job reports done.                            flagged is unusable, which ends its job with     (every channel overranged past blanking).
                                                             ERR_UNUSABLE (health arithmetic, interface 6.1).
22 The rule of two same-branch neighbours misses    High     Every unblanked sample is tested. Missing        unit: health_impulse_cases (edges with
   spikes in the first and last two samples of a             neighbours at the record ends are substituted,   and without blanking, pairs two and four
   record, misses two spikes two samples apart, and          the decision takes the median of five            apart, spikes above 2T at echo peaks);
   a spike above 2T moves the sample before it, so           predictions that each use at most one later      top: health_impulse_edges,
   the threshold had to be half of full scale.               input, and suspect later inputs are left out of  health_impulse_pairs,
   With 1% spikes the image error from spikes alone          the four-tap replacement (health arithmetic).    health_impulse_large,
   was 12 to 24 dB below peak.                                                                                health_model_*_impulses (43 to
                                                                                                              54 dB below peak, make test-long).
23 The pitch is about one wavelength, so linear     Medium   A masked channel is estimated by continuing the  unit: health_repair_cases (plane waves
   interpolation between neighbours cannot rebuild           phase step of the two good channels on either    with steps up to 330 degrees); top:
   an oblique wavefront. With four dead and two hot          side, by CORDIC phases and rotation, with the    health_repair_phase, health_robust_*
   channels it does worse than zeroing them on               linear interpolation as the fallback (health     (points at 64 x 512 31.5 dB, target 35
   speckle.                                                  arithmetic). The target stays missed for speckle dB, known issue).
                                                             and at 64 x 64, where no estimate from
                                                             neighbours can rebuild the wavefront.
24 A read burst answered with SLVERR or DECERR is   High     Each reorder slot keeps a failed flag set at the unit: dma_err_rd_held; make formal:
   marked filled and drained like an OKAY burst, so          burst end, and a failed head slot is never       rob:oracle and rob:progress with discards
   its beats enter the corner turns until the                offered for drain, so the drain holds until the  and error responses free; top:
   sequencer's flush (128 stream mismatches in a             discard (DMA arithmetic).                        job_abort_reorder, job_err_dma_*.
   DMA read pass with the second burst failed).
25 RING_SLOTS of 17 to 31 is stored, the slot table Medium   A RING_SLOTS write above 16 is refused with      unit: regs_ring_slots_limit; top:
   wraps after 16 slots while the overlap check              PSLVERR (interface 2.4).                         reg_ring_slots.
   uses the full count, and every later start is
   dropped.
26 RING_SLOTS changed while a slot is FILLED resets High     Every RING_* register is locked while ACQ_EN is  unit: regs_ring_lock_acq_en, _pending,
   the slot pointers and leaves the slot FILLED, so          1, a start is pending, an acquisition is in      _flight, _active, _filling, _filled,
   every later acquisition is dropped and the                flight or active, a slot is not FREE or the      _damaged and _seq_busy; top:
   release is refused until reset. Clearing ACQ_EN           sequencer is busy, with RING_LOCKED in STATUS    reg_ring_lock.
   does not end a pending or running acquisition,            (interface 2.4, 4.1).
   which the lock did not see.
27 A DESC_TAIL at or above DESC_COUNT is never      High     Such a tail write is refused, and DESC_COUNT and unit: regs_desc_tail_limit,
   reached by the head, which wraps at DESC_COUNT,           DESC_BASE writes are refused unless the          regs_desc_lock; top: reg_desc_tail.
   so the sequencer fetches and runs stale                   sequencer is idle and the ring empty (interface
   descriptors without end.                                  5.1).
28 When the earlier output h1 of an edge sample is  High     The substitute is the median of z, f1, f2, f3    unit: health_impulse_edges,
   missing, h1 to h3 come from the median of f1, f2          and a fourth later input f4, which two impulses  health_impulse_power_up; top:
   and f3, which two impulses carry. With +7000 in           cannot move. The detector delay grows to 38      health_impulse_start and
   ADC samples 2 and 6 of one channel (noise of 3            cycles, and its stage valid and hit bits are     layout_health_impulse_start (pairs on
   LSB, HEALTH_IMPULSE 1200, no blanking), sample 0          reset (health arithmetic 3.2).                   samples 2 and 6, 3 and 7, B + 2 and B +
   is replaced by -6975, the impulse at sample 2                                                              6, B + 3 and B + 7).
   passes, and output 4 reads about 14,500 with
   CH_IMPULSE 4. The same happens at B and B + 1
   and in a record that aborts soon after B.
29 The DDC's overrange pulses reach the header      High     The pace queue releases every record event       unit: acq_chain_gap, acq_chain_restart,
   counters at once, while the start, end and abort          exactly four cycles after it arrives and delays  acq_chain_blank, acq_chain_power_up,
   of a record reach the writer through the pace             the overrange pulses by the same four cycles     ddc_power_up, ddc_power_up_s7; top:
   queue up to four cycles later, so pulses are              (acquisition arithmetic).                        acq_ovr_gap and acq_ovr_restart on all
   counted in the neighbouring record. With                                                                   three builds. acq_ovr_restart passes
   overrange in every cycle, ACQ_LEN 64 and                                                                   without the fix too, because the ports
   HEALTH_OVR 256, a record at the least gap reads                                                            show only the headers of complete records
   257 on channels 0, 4, ..., 60 and marks 16                                                                 and CH_OVR.
   channels hot, and a record that begins 3 cycles
   after an abort loses the count of its phase-0
   slot.
30 Assertions on pipelines with neither reset nor   Medium   These checks wait for a fill count that reset    top: idle_random_init,
   valid (a_right_half_plane, a_start_width,                 clears, the linear weight check for a            layout_idle_random_init and idle_reset_1
   a_slope_width and a_turn_width of the repair)             reset-cleared valid shift, and the FFT and FIFO  (random start state, resets of 4 and 1
   are guarded by !$isunknown alone, which random            checks for the sampled reset. a_one_pass is      cycles).
   power-up values pass, so they fire in cycle 5             disabled in reset. The testbench turns
   after a 4-cycle reset. Unknown power-up values            assertions on in the first cycle after reset.
   in the simulator and a 32-cycle hold-off of
   assertions after the reset release under
   Verilator hide this.
31 a_w_pend_bound allows 4 bursts awaiting write    Medium   The bound is the corner-turn tiles times the     unit: dma_w_hold_tile_end and
   data, but both corner-turn tiles can be accepted          bursts of a tile plus one (5), taken from the    dma_w_hold_col_pad (both fail on a bound
   while the last burst of the tile before them              DMA package.                                     of 4), dma_w_window, dma_w_random_ready;
   waits in the output skid, so a legal W stall                                                               top: job_w_stall on all three builds,
   reaches 5 with bit-exact results and fails the                                                             job_w_random on the default and layout
   assertion.                                                                                                 builds.
32 The steered exploding-reflector mapping and its  High     Every kx column takes the exact steered          top: model_acc_offgrid_* (six off-grid
   pass-4 lateral shift only approximate a steered           plane-wave mapping F_src = (F_out^2 + K^2) /     points at +-20 and +-30 degrees, 128 and
   plane wave. At 30 degrees point peaks land 1.25           (F_out cos + K sin), weighted by its Jacobian,   512 samples, every peak within 0.5 pixel)
   to 1.75 columns off in the direction of                   with no lateral shift. An exact pipelined        and the model_acc_points cases;
   steering, in the float64 migration as well, and           divider replaces the square root (Stolt          dv/py/stolt_float.py --check (16 points
   off-grid points at 20 and 30 degrees peak 0.8 to          arithmetic 2.3 and 7.1).                         for each of six angles, both
   2.8 pixels off.                                                                                            interpolations and two lengths, at most
                                                                                                              1.00 pixel off).
== ================================================ ======== ================================================ =========================================
