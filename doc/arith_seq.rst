==========================================
Job sequencer and engine routing
==========================================

1. Design
=========

The job sequencer (``rdg_seq``) turns descriptors into jobs. It fetches each
descriptor from the descriptor ring (``rdg_desc_fetch``), checks it
(``rdg_desc_check``) and holds it until the job before it has ended
(``rdg_seq_queue``), pairs the job with its record in the raw-record ring
(``rdg_pairing``), derives the per-job constants (``rdg_job_const``, whose
digit-serial multiplier is ``rdg_job_mul``) and runs the four passes of the
migration engine, whose configuration, compounder configuration and
write-guard windows ``rdg_seq_pass`` forms. ``rdg_seq_status`` forms the
status word, writes it and keeps the status registers, events and frame state.
It ends every job with a status write into the job's own descriptor entry. On an error it stops the job's
traffic, waits for every outstanding response and clears the engine before it
writes the status.

The engine (``rdg_engine``) holds the tiled DMA, the input aligner, the channel
mask (``rdg_ch_mask``), the Stolt interpolator, the steering unit, the FFT
engine and the sign stage, and routes the element stream between them
according to the pass. The compounder, or the image output of the build
without it, sits outside the engine and takes the pass-4 rows.

The formats of the descriptor, status word, codes and registers are those of
the interface datasheet (Descriptors, Jobs and Register map). This document
adds the order of events, the cycle rules and the cases that the interface
leaves to the sequencer.

2. Normal job flow
==================

2.1 Descriptor fetch
--------------------

A fetch is started when ``CTRL.SEQ_EN`` is 1, ``DESC_COUNT`` is not 0,
``DESC_HEAD`` differs from ``DESC_TAIL``, no fetched descriptor is waiting,
no fetch or check is in progress, the sequencer is not stopped and either no
job is running or the running job has started pass 4. The fetch is one 4-beat
read burst on ``RD_ID_DESC`` at ``DESC_BASE + 128 DESC_HEAD``. The head moves
to ``DESC_HEAD + 1``, or to 0 when that reaches ``DESC_COUNT``, in the cycle
after the last beat, and only when every beat had an OKAY response. The
address is formed from ``DESC_BASE`` and ``DESC_HEAD`` as they stood one cycle
before the fetch starts, so a base written in that cycle applies from the
next fetch.

A descriptor fetched while a job runs waits, checked, until that job has
written its status. At most one descriptor waits.

2.2 Checks
----------

The checks are those of the interface datasheet (Descriptor checks) in the
order given there. They take five cycles after the fetch and use the ring
registers of that time. ``ARRAY_PITCH`` and ``ADC_RATE`` are sampled in the
cycle in which the fetch completes, and the job's constants use the values
that were checked. The geometry rule compares the 32-bit product
``ARRAY_PITCH * ADC_RATE`` with ``SOUND_SPEED`` shifted left by 14 and by 18,
so no quotient is formed. The product spans two register stages.

The band rule takes ``N`` from the record length and requires
``-N <= BAND_LO``, ``BAND_HI <= N - 1``, ``BAND_LO <= BAND_HI``, bits 4:0 of
``BAND_LO`` equal to 0 and bits 4:0 of ``BAND_HI`` equal to 1. The width
``B = BAND_HI - BAND_LO + 1`` is then a multiple of 32 from 32 to ``2 N``.

Buffers and rings are compared as half-open byte ranges,
``[address, address + size)`` with the declared size, and two ranges overlap
when each starts below the end of the other. The descriptor ring is
``DESC_COUNT`` entries of 128 bytes and the raw-record ring is
``RING_SLOTS * RING_STRIDE`` bytes from ``RING_BASE``. The rule is applied to
an empty raw-record ring as well, so a buffer that starts below ``RING_BASE``
and ends above it fails ERR_OVERLAP even when ``RING_SLOTS`` is 0. Only the
buffers that the job uses are checked. SCRATCH_B needs ``512 B`` bytes and
the other buffers the sizes of the interface datasheet.

2.3 Pairing
-----------

A job that passes its checks looks for its record with the rules of the
interface datasheet (Pairing with a record). The search samples the oldest
slot of the slot table in one cycle and decides in the next, so each slot
takes two cycles. A stale slot is released in the decision cycle, which moves
the table's oldest pointer before the next sample, and raises the
``slot_stale`` event for ``CNT_SLOT_STALE``. A job that waits for a record
samples the table every two cycles until the rule changes.

A taken slot is released in the cycle after pass 1 reports that the tiled DMA
has delivered its last element (``o_rd_done`` of the engine), or when the job
ends, whichever comes first. A job rejected by its checks does not search, so
its record is released later as a stale slot by the next job that searches.

2.4 Frames
----------

The frame rules are applied after pairing. A job that would end with
ERR_FRAME therefore first pairs with its record, waiting for it if it is
still filling. If pairing fails, the pairing code is reported. If it takes
the slot, the slot is released and the job ends with ERR_FRAME.

The frame state has two bits, open and failed. The following table lists how
the end of a job changes them. The FIRST and LAST flags are those of the
job's descriptor, including one rejected by its checks.

===================================== =========================================
Job end                               New frame state
===================================== =========================================
LAST set                              closed
FIRST set, LAST clear                 open, failed if the job did not end DONE
neither                               failed also if the job did not end DONE
fatal error (fetch or status write)   closed
===================================== =========================================

A job without FIRST ends with ERR_FRAME when the frame is closed or failed.
The frame shadow registers are loaded (``o_frame_start``) when a job with
FIRST has taken its slot and passed the frame rule, in the cycle in which its
per-job constants start.

2.5 Passes
----------

The per-job constants take 303 cycles, which their fixed step sequence gives
(*Steering, Stolt and per-job constants*, section 8). The four passes then run
one after the other. The following table lists the engine configuration of each
pass for a record of ``L`` samples, the axial size ``N``, the band width
``B`` and the record base ``R = RING_BASE + slot * RING_STRIDE + 1024``.
Addresses A and B are SCRATCH_A and SCRATCH_B. The read and write columns are
the ports of the tiled DMA (its document, sections 2 and 6). Pass 3 reads
paired tiles with the pair offset ``256 B`` bytes (half of M2).

==== ===== ===== ===== ===== ===== ===== ====== ===== ===== ===== ===== ===== ===== =====
Pass FFT   Inv.  Lines Read  Rows  Cols  By col Lines Line  Pair  Write Lines Cols  Split
==== ===== ===== ===== ===== ===== ===== ====== ===== ===== ===== ===== ===== ===== =====
1    N     0     128   R     64    L     0      128   N     0     A     128   B/2   1
2    128   0     B     A     64    B     1      B     128   0     B     B     128   0
3    N     1     128   B     B     128   1      128   B/2   1     A     128   N     0
4    128   1     N     A     128   N     1      N     128   0     none
==== ===== ===== ===== ===== ===== ===== ====== ===== ===== ===== ===== ===== ===== =====

Every pass also carries the per-job values ``BAND_LO``, ``B``, ``log2 N``,
``L``, ``TIME_OFFSET`` and ``SINC``. ``SINC`` is the descriptor bit and is
forced to 0 in a build without ``SINC_EN``. The schedule of pass P is
``FFT_SCHED_Pn`` as read when the pass is set up. ``OUT_EXP`` comes from the
frame shadow. The configuration is loaded one cycle before the start pulse
and held until the pass has ended.

A pass ends when the engine reports that every unit of the pass has
finished, and in pass 4 also when the compounder reports ``o_done``. For
passes 1 to 3 this includes every write response of the tiled DMA, which is
the barrier before the next pass reads. The next pass is set up two cycles
after the end pulse and started one cycle later. Pass 1 reads the record
twice, so the slot is released after the second reading (section 2.3).

Pass 4 of a job that writes nothing in it is empty (interface datasheet,
section 6.6). The sequencer decides this from the buffers that the checks
found in use. The pass is empty when neither BMODE nor CPLX is used and the
job does not write the accumulator (LAST set, or no compounder). The empty
pass is set up and its configuration loaded as usual, but neither the engine
nor the compounder is started. Both are taken as done in the setup cycle, so
the pass ends in the cycle after it and ``PASS`` reads 4.

2.6 Status write
----------------

A job ends with a single-beat write on ``WR_ID_STATUS`` to the last 32 bytes
of its descriptor entry, ``DESC_BASE + 128 index + 96``. The status word is in
bytes 16 to 23 of the beat, the strobes are ``0x00FF0000`` and the other
bytes are 0. The address is presented one cycle after the status word is
formed and the data after the address is accepted. ``CYCLES`` counts from the
cycle in which the job becomes the running job, which is when its checks are
done and the job before it has ended, so a descriptor prefetched during pass 4
is not charged for the wait. The interface datasheet gives the start and end
of ``CYCLES`` and ``JOB_CYCLES`` by port events (sections 3 and 6.4).

When the write response arrives, ``LAST_STATUS`` takes the word,
``JOB_CYCLES`` takes the job's cycle count, the JOB_DONE or JOB_ERR event is
raised by the code of the word, and the DESC_EMPTY event is raised if no
descriptor is waiting or being fetched and ``DESC_HEAD`` equals
``DESC_TAIL``. The sequencer sees the response one cycle after its B handshake
on AXI, and the events reach the register file one cycle later. A response
other than OKAY does all of this as well and then stops the sequencer (section
3.4).

``SAT`` is set when any saturation count of the job's units is non-zero in a
cycle between the start of the job and its status response.

A job that ends DONE presents its status write three cycles after the later
of the engine's end pulse and the compounder's ``o_done`` of pass 4. With an
empty pass 4 it is presented five cycles after the end pulse of pass 3,
whose last event is the last write response of the tiled DMA.

3. Errors
=========

3.1 Sources and codes
---------------------

During a pass the sequencer watches the error pulses of the engine (either
side of the tiled DMA) and of the compounder, the guard fault of the AXI
manager for the DMA and compounder clients, and ``CTRL.ABORT``. The first of
them ends the job. When several occur in one cycle the code is chosen in the
following order: ERR_GUARD, the engine's response, the compounder's response,
ERR_ABORT. A response of DECERR gives ERR_DECERR and any other non-OKAY
response gives ERR_SLVERR. A guard fault is followed by a SLVERR response to
the same client, which arrives later, so a guard fault reports ERR_GUARD.

3.2 Containment
---------------

From the cycle after the error the sequencer holds ``o_eng_stop`` and
``o_comp_stop`` high, so no unit loads a new burst, and pulses the flush of
the engine, the compounder and the constants. It then waits at least three
cycles, and until the engine reports that both sides of the tiled DMA are
idle and the compounder reports idle. Both only go idle once every
outstanding response is back. It then pulses the flushes again, forms the
status word in the next cycle and presents the status write in the cycle
after that.

The status write is therefore presented at most eight cycles after the last
response of the tiled DMA, or four cycles after the compounder reports idle,
whichever is later. The tiled DMA reports idle at most four cycles after its
last response, the engine registers that once, and the decision, the second
flush and the status word take one cycle each. The limit ``JOB_END_BOUND`` is
512 cycles.

3.3 Abort
---------

The following table lists what ``CTRL.ABORT`` does in each phase of a job.

============================== ==================================================
Phase                          Effect
============================== ==================================================
No job                         none, the pulse is not kept
Waiting for or searching a     ERR_ABORT at once, nothing taken, PASS 0
record
Per-job constants              ERR_ABORT when the constants are complete, at most
                               303 cycles later, PASS 0
Between passes or in a pass    containment (section 3.2), PASS is the pass started
Containment or status write    none
============================== ==================================================

The constants are not abandoned because their shared sine, cosine and
reciprocal units answer a request a fixed time after it, and a flush would
leave such an answer without a requester.

3.4 Fatal errors
----------------

A descriptor fetch with a non-OKAY beat leaves ``DESC_HEAD`` unchanged and is
not retried. If a job is running, that job completes normally first. The
sequencer then writes ``FATAL_STATUS`` with FATAL_FETCH and the index of the
descriptor, raises SEQ_STOP and stops. A non-OKAY response to a status write
updates the registers as in section 2.6, then writes ``FATAL_STATUS`` with
FATAL_STATUS and the index of the job's descriptor, raises SEQ_STOP and
stops. While stopped nothing is fetched and no job starts. ``CTRL.SEQ_RESTART``
leaves the stopped state. A descriptor fetched and checked before the stop
then runs as the next job, and the frame state is closed.

3.5 End bound of rejected jobs
------------------------------

A job rejected by its checks or by pairing presents its status write at most
five cycles after the check result or the pairing decision, when no earlier
job is still running. A descriptor that is fetched and rejected during pass 4 of
the running job ends in the same number of cycles after that job's status
response. Its bound is therefore counted from the later of the two events.

4. Engine routing
=================

4.1 Streams
-----------

The following table lists the path of the element stream in each pass. The
aligner and the channel mask are in every path, and the mask changes data
only in pass 2. The steering unit rotates the lane inputs in passes 1, 2 and
4, and the Stolt interpolator takes the place of the steering unit in pass 3.
The sign stage negates only in pass 3.

==== ==============================================================================
Pass Path
==== ==============================================================================
1    DMA read, aligner, mask, steering, FFT, sign, DMA write (split)
2    DMA read, aligner, mask, steering, FFT, sign, DMA write
3    DMA read (paired), aligner, mask, Stolt, FFT, sign, DMA write
4    DMA read, aligner, mask, steering, FFT, pass-4 rows to the compounder
==== ==============================================================================

In pass 3 each beat carries two elements per lane, element 0 from the even
half of M2 and element 1 from the odd half at the same position. Both are
aligned and passed to the Stolt interpolator together. The other passes
carry element 0 only.

Each connection between two units is a multiplexer on registered outputs. The
pass is decoded into four registers from the configuration, so every valid
and ready path is a unit's register, an AND or a multiplexer, and the
receiving unit's input. The channel mask is one register stage with a skid
entry, so its ``o_ready`` is a register output.

4.2 Start and end
-----------------

The aligner takes the start pulse of the pass. Every other unit takes it one
cycle later, because the FFT output buffer samples the common exponent that
the aligner sets at its own start. The DMA write side is not started in pass
4, the steering unit only in passes 1, 2 and 4 and the Stolt interpolator only
in pass 3.

The engine reports the end of a pass one cycle after the last of these
events: the DMA read side's done, the FFT engine's done, the DMA write side's
done (passes 1 to 3), the steering unit's done (passes 1, 2 and 4) and the
Stolt interpolator's done (pass 3).

4.3 Errors and idle
-------------------

An error pulse of either DMA side stops the other side, and the engine
reports it one cycle later with its response (the read side's when both occur
in one cycle). The engine's idle output is the registered AND of both sides'
idle outputs and is low in the cycle after a flush. The saturation counts of
the FFT engine, the steering unit, the Stolt interpolator with the sign stage,
and the pass-4 alignment are registered once and sent to the register file.

5. Write guard windows
======================

The sequencer drives the windows of the AXI manager as the following table
lists. A window is ``[base, limit)`` with ``limit = base + size`` of the
declared buffer, held in 41 bits, so a buffer that ends exactly at 2^40 is
written up to its last byte. The buffer ends are those that the checks formed
(two register stages each, low half with its carry first) and are taken with
the job, so no adder lies between the descriptor and a window register.

============ ====== ================================ ===============================
Client       Window Range                            Enabled
============ ====== ================================ ===============================
Acquisition  0      raw-record ring                  always
Tiled DMA    0, 1   SCRATCH_A, SCRATCH_B             from the constants to the end of
                                                     containment
Compounder   0      ACCUM                            as above, when the job uses it
Compounder   1      BMODE                            as above, when the job uses it
Compounder   2      CPLX                             as above, when the job uses it
Status       0      last 32 bytes of the job's entry during the status write
============ ====== ================================ ===============================

A window opens in the same cycle as the state that uses it, so it is in
place before the first burst of that state is presented.

6. Ports
========

6.1 Sequencer
-------------

``rdg_seq`` has the parameters ``FFT_MAX_LOG2`` (10), ``SINC_EN`` (1) and
``COMPOUND_EN`` (1) and the ports in the following table.

==================== ===== =========================== ==========================================
Port                 Dir   Type or width               Meaning
==================== ===== =========================== ==========================================
i_clk, i_rst_n       in    1                           clock, synchronous reset, active low
i_desc_cfg           in    desc_cfg_t                  descriptor ring registers, SEQ_EN
i_ring_cfg           in    ring_cfg_t                  raw-record ring registers
i_geom_cfg           in    geom_cfg_t                  ARRAY_PITCH, ADC_RATE for the checks and constants
i_fft_sched          in    fft_sched_t                 FFT_SCHED_P1 to P4
i_abort              in    1                           CTRL.ABORT pulse
i_seq_restart        in    1                           CTRL.SEQ_RESTART pulse
i_job_sat            in    1                           a saturation count of the job's units
o_frame_start        out   1                           load the frame shadow registers
o_events             out   reg_events_t                job_done, job_err, slot_stale, seq_stop,
                                                       desc_empty (others 0)
o_status             out   reg_status_t                SEQ_BUSY, SEQ_STOPPED, PASS, JOB_ACQ_NUM,
                                                       DESC_HEAD, JOB_CYCLES, LAST_STATUS,
                                                       FATAL_STATUS (others 0)
o_ar_valid ... i_r   both  AXI read client             descriptor fetch
o_aw_valid ... i_b   both  AXI write client            status write
o_guard_acq          out   3 x guard_win_t             raw-ring window
o_guard_status       out   3 x guard_win_t             status window
o_guard_comp         out   3 x guard_win_t             compounder windows
o_guard_dma          out   3 x guard_win_t             tiled DMA windows
i_guard_fault        in    1                           guard fault pulse of the AXI manager
i_guard_client       in    wclient_e                   client of the fault
i_slots              in    16 x slot_entry_t           slot table entries
i_slot_oldest        in    4                           oldest used slot
i_slot_used          in    5                           used slots
i_acq_next_num       in    16                          ACQ_NEXT_NUM
o_slot_release       out   1                           release the oldest slot
o_eng_start          out   1                           pass start pulse
o_eng_flush          out   1                           engine flush pulse
o_eng_stop           out   1                           load no new burst
o_eng_cfg            out   engine_cfg_t                pass configuration (section 2.5)
o_const              out   job_const_t                 per-job constants
i_eng_pass_done      in    1                           pass end pulse
i_eng_rd_done        in    1                           DMA read side done pulse
i_eng_idle           in    1                           both DMA sides idle
i_eng_err            in    1                           DMA error pulse
i_eng_err_resp       in    2                           its response
o_comp_start         out   1                           pass-4 start pulse of the compounder
o_comp_flush         out   1                           compounder flush pulse
o_comp_stop          out   1                           load no new burst
o_comp_cfg           out   comp_cfg_t                  frame flags, buffers, rows
i_comp_done          in    1                           every compounder response received
i_comp_idle          in    1                           compounder idle
i_comp_err           in    1                           compounder error pulse
i_comp_err_resp      in    2                           its response
o_sin_valid ...      both  see the Stolt document      shared sine and cosine of the steering unit
o_rcp_valid ...      both  see the Stolt document      shared reciprocal of the Stolt unit
==================== ===== =========================== ==========================================

6.2 Engine
----------

``rdg_engine`` has the parameters ``NUM_LANES`` (4) and ``FFT_MAX_LOG2`` (10)
and the ports in the following table.

==================== ===== =========================== ==========================================
Port                 Dir   Type or width               Meaning
==================== ===== =========================== ==========================================
i_clk, i_rst_n       in    1                           clock, synchronous reset, active low
i_start              in    1                           pass start pulse
i_flush              in    1                           flush every unit
i_stop               in    1                           both DMA sides load no new burst
i_cfg                in    engine_cfg_t                pass configuration
i_const              in    job_const_t                 per-job constants
i_out_exp            in    exp_t                       OUT_EXP of the frame shadow
o_pass_done          out   1                           pass end pulse
o_rd_done            out   1                           DMA read side done pulse
o_idle               out   1                           both DMA sides idle
o_err, o_err_resp    out   1, 2                        DMA error pulse and response
o_sat                out   sat_counts_t                fft, steer, stolt, align counts
o_ar_valid ... i_r   both  AXI read client             tiled DMA reads
o_aw_valid ... i_b   both  AXI write client            tiled DMA writes
o_row_valid          out   1                           pass-4 row beat valid
i_row_ready          in    1                           pass-4 row beat taken
o_row_data           out   NUM_LANES x cplx16_t        one element per lane
o_row_strip ...      out   6, 4, 10, 1                 strip, line, position, last
i_sin_valid ...      both  see the Stolt document      shared sine and cosine
i_rcp_valid ...      both  see the Stolt document      shared reciprocal
==================== ===== =========================== ==========================================

7. Verification
===============

The sequencer testbench (``dv/units/seq``) runs ``rdg_seq`` with the real
slot table and ``rdg_job_const``, a memory model with random ready and latency
for the descriptor reads and status writes, and behavioural models of the
engine and the compounder. The engine model runs each pass for a random time,
reports the DMA read side's done near the end of pass 1, and after an injected
error keeps up to 60 responses outstanding. The testbench checks every
status word against codes that it derives from the interface rules, every
pass configuration, the events, the fatal registers, that nothing is retried,
and that no status write is presented more than 512 cycles after the last
memory response, slot table change, abort or descriptor beat. The following
table lists the tests, which ``make test`` runs.

====================== ==========================================================
Test                   Content
====================== ==========================================================
seq_clean_jobs         six jobs of 64 to 256 samples in one frame, passes with
                       their per-job values and DMA windows, events, and the last
                       job's SCRATCH_B ends exactly at 2^40
seq_clean_slow_bus     the same at 30% ready
seq_random_init        the same from a random start state
seq_desc_checks        every check alone, limits on both sides (the geometry
                       product at both bounds, the band window at -N and N - 1,
                       off the 32-bin grid, SCRATCH_B of 512 B bytes), unused
                       buffers, two faults at once
seq_desc_random        120 random descriptors against the check rules, with
                       random geometry registers and band windows
seq_pairing            stale slot, damaged, length mismatch, filling, not yet
                       started, dropped on a full ring, older than every slot
seq_frames             two-slot ring, a dropped acquisition, a rejected
                       descriptor and an abort in a frame, later jobs on their
                       own records, no open frame
seq_err_slverr         SLVERR of the engine in each pass
seq_err_decerr         DECERR of the engine in each pass
seq_err_comp           DECERR of the compounder in pass 4
seq_err_guard          guard fault in each pass
seq_abort_pass         abort in each pass
seq_abort_wait         abort while waiting for a record, during the constants,
                       with no job and during the status write
seq_fatal_fetch        DECERR on a fetch, no retry, head kept, restart
seq_fatal_prefetch     DECERR on the fetch during pass 4
seq_fatal_status       DECERR on a status write, no retry, restart
seq_prefetch           fetch in pass 4, a rejected descriptor after the job
seq_reset_mid_job      reset in pass 3, quiet outputs from the first reset
                       cycle, a fetch in the first cycle after reset
seq_enable             no fetch while SEQ_EN is 0
seq_nosinc_jobs        the clean jobs in a build without SINC_EN, SINC forced to 0
seq_wide_band          L = 1,024 with B = 2,048 (2,048 pass-2 lines), then a
                       32-bin window at the lower edge of the grid
seq_no_output          a single angle and the last angle of a frame with
                       neither image (three engine starts, no compounder start,
                       status five cycles after pass 3), and the first angle
                       of that frame (status three cycles after pass 4)
seq_engine_passes      four passes of a 128-sample record through ``rdg_engine``
seq_engine_masked      the same with every channel masked, 60% memory ready and
                       50% row ready, pass-2 output must be all zero
seq_engine_l2_passes   four passes in the two-lane build (512 points at most)
====================== ==========================================================

The largest gap from the last event to a status write measured by these
tests is 4 cycles after a contained error, 15 cycles for a job rejected by
pairing and 116 cycles for an abort during the constants. The containment
figure is below the eight cycles of section 3.2 because the engine model
reports idle in the cycle of its last response.

The engine tests (``tb_engine``) run the real units of the engine with the
tiled DMA's memory model, derive the constants with ``rdg_job_const`` on the
engine's shared units and drive the four pass configurations of section 2.5
with a band window of ``B = N``. They check that every pass ends, that every burst lies in the matrix of its
pass, that the engine is idle after each pass, the number of pass-4 row beats,
and that the outputs are not all zero (or all zero when every channel is
masked). They do not check element values, which the top-level tests compare
against the migration model. Neither testbench applies an error or a flush to
the real engine. The constants are not checked in the sequencer tests, where
the shared units are modelled with fixed answers.

8. Synthesis
============

The sequencer and two of its sub-units were synthesized alone at the slow
corner and 12.5 ns, each by
``make synth SYNTH_TOP=<module> SYNTH_LIST=rtl/seq/seq.f SYNTH_PARAMS=``. The
following table gives their figures, with the worst endpoint of the timing
report (``timing_ends.rpt``). Ports carry the input delay of the SDC, 40% of
the period, so a path that starts at a port is charged 5 ns before it enters
the module.

============== ====== ========= ========= ==============================================
Module         Cells  Registers Area      Worst endpoint
============== ====== ========= ========= ==============================================
rdg_seq        33,318 5,836     0.537 mm2 -0.95 ns, ``o_ring_end`` from the port
                                          ``i_ring_cfg``
rdg_job_const  11,081 1,925     0.182 mm2 +1.00 ns, ``fb_r`` from the port ``i_demod``,
                                          +1.65 ns register to register (``shift_r``)
rdg_desc_fetch 2,857  795       0.056 mm2 +0.02 ns, ``entry_r`` from the port
                                          ``i_desc_count`` (launch enable)
============== ====== ========= ========= ==============================================

The 40 worst endpoints of ``rdg_seq`` all start at its register ports (the
ring and descriptor registers, which are flops of the register file in the
whole design). The sequencer has not been synthesized inside the whole
design in its present form.

The Horner and D0 differences of the constants are formed in halves, with
the minuend registered at the issue and the halves joined in the next cycle,
and the multiplier loads its a operand one cycle after the issue, when the
joined value is ready. The cosine and u sums have their own adders outside
the step select. The descriptor entry address is formed one cycle before the
fetch launch, and the end of the entry while the descriptor waits. The ring
extent and the record offset are each formed from two half-stride products
over two stages. The channel-mask checks use a tree of pairs, the geometry
product is formed from two byte products, the reciprocal operand is shifted a
cycle after its leading one is found, the digit products are kept in
carry-save form, and the status word takes the job's cycles from a counter.
