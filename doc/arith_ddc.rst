=====================================
AFE ingest and DDC arithmetic
=====================================

1. Design
=========

The acquisition front turns the AFE port into a stream of decimated complex
samples. AFE ingest (``rdg_afe_ingest``) registers the port, tracks the frame
phase, decides which cycles belong to an acquisition, blanks the transmit bang
and removes the DC offset of every channel. The DDC (``rdg_ddc``, sixteen
``rdg_ddc_lane``) mixes each channel by fs/4, filters it with a 32-tap
decimate-by-4 FIR and saturates the result to 16+16 bits. Both run on
``i_clk`` and never stall.

Lane ``l`` of the port carries channel ``4 l + p`` in phase ``p``. Every
arithmetic rule below applies to each of the 64 channels independently, and
one DDC lane serves the four channels of its port lane.

The following figure shows the data path of one lane.

.. code-block:: text

   port    phase, window,      DC tracking      mix and     accumulate   round
   regs -> blanking       -> (x - dc, sat) ->  8 MAC    ->  over four -> saturate -> o_smp_data
                                               per cycle    phases
                                  ^               ^
                              ACQ_DC_SHIFT     FIR_COEF

2. Ports
========

2.1 AFE ingest
--------------

The ingest has the ports in the following table. The acquisition parameters
are the shadowed register values (section 4.2).

==================== ===== ============ =========================================================
Port                 Dir   Width        Meaning
==================== ===== ============ =========================================================
i_clk                in    1            Clock
i_rst_n              in    1            Synchronous reset, active low
i_afe_data           in    16 x 14      ADC samples, signed
i_afe_ovr            in    16           Overrange bit per lane
i_afe_frame          in    1            Frame strobe, high in phase 0
i_afe_acq_start      in    1            Acquisition-start pulse
i_acq_en             in    1            ``CTRL.ACQ_EN``
i_acq_len            in    11           Shadowed ``ACQ_LEN``
i_acq_blank          in    12           Shadowed ``ACQ_BLANK``
i_acq_dc_shift       in    4            Shadowed ``ACQ_DC_SHIFT``
o_acq_begin          out   1            Shadow load strobe for the register file
o_slot_valid         out   1            Acquisition slot to the DDC
o_slot_phase         out   2            Phase ``p`` of the slot
o_slot_step          out   2            ``n mod 4`` of the slot
o_slot_group         out   10           ``n div 4`` of the slot
o_slot_data          out   16 x 14      Corrected samples ``e``
o_slot_ovr           out   16           Overrange bits counted in this slot
o_acq_first          out   1            First slot of an acquisition
o_acq_len            out   11           Record length in force, with ``o_acq_first``
o_acq_last           out   1            Last slot of a complete acquisition
o_acq_abort          out   1            Acquisition ended early, no slot in this cycle
o_acq_flags          out   5            ``acq_flags_t``, with ``o_acq_last`` or ``o_acq_abort``
o_short_frame        out   1            Short-frame event pulse
o_lost_sync          out   1            Lost-sync event pulse
o_dc_sat_lanes       out   16           DC saturation per lane
o_dc_sat_phase       out   2            Phase of ``o_dc_sat_lanes``
o_dc_sat_count       out   5            Number of bits set in ``o_dc_sat_lanes``
==================== ===== ============ =========================================================

2.2 DDC
-------

The DDC takes the slot stream of the ingest and has the further ports in the
following table. The writer-side ports are registered.

==================== ===== ============ =========================================================
Port                 Dir   Width        Meaning
==================== ===== ============ =========================================================
i_fir_coef           in    32 x 16      Shadowed ``FIR_COEF0..31``, signed, tap k in element k
o_acq_start          out   1            Start of a record, before any sample
o_acq_len            out   11           Record length ``L``, valid with ``o_acq_start``
o_smp_valid          out   1            One output sample of phase ``p`` on all 16 lanes
o_smp_phase          out   2            Phase ``p``
o_smp_index          out   11           Output index ``m``
o_smp_data           out   16 x 32      ``cplx16_t``, lane ``l`` is channel ``4 l + p``
o_acq_end            out   1            After the last sample of a complete record
o_acq_abort          out   1            Record ended early, no more samples follow
o_acq_flags          out   5            ``acq_flags_t``, valid with end or abort
o_acq_active         out   1            From ``o_acq_start`` until end or abort
o_ovr_lanes          out   16           Overrange counts, between start and end
o_ovr_phase          out   2            Phase of ``o_ovr_lanes``
o_ddc_sat_lanes      out   16           Output sample with at least one part saturated
o_ddc_sat_phase      out   2            Phase of ``o_ddc_sat_lanes``
o_ddc_sat_count      out   6            Saturated components in this cycle, 0 to 32
o_history            out   16 x 14      Input sample of ``HISTORY_TAP + 2`` cycles ago per lane
==================== ===== ============ =========================================================

3. Frame alignment
==================

The ingest registers every port input, and all rules below refer to the
registered values, one cycle after the pins. It keeps a sync flag and the
phase of the previous cycle. In a cycle with the strobe the phase is 0. In a
cycle without it the phase is the previous phase plus 1, modulo 4.

The following table gives the outcome of each case. The sync flag is 0 after
reset.

============ ========== ================ ==============================================
Sync flag    Strobe     Previous phase   Outcome
============ ========== ================ ==============================================
0            0          any              Out of sync, the cycle is ignored
0            1          any              Sync found, phase 0
1            1          3                Normal frame start, phase 0
1            1          0, 1 or 2        Short frame: phase 0, counted
1            0          0, 1 or 2        Normal, phase is previous plus 1
1            0          3                Lost sync: the cycle is ignored, sync flag 0, counted
============ ========== ================ ==============================================

A short frame and lost sync each give a one-cycle pulse on ``o_short_frame``
or ``o_lost_sync``, and the register file counts them (``CNT_SHORT_FRAME``,
``CNT_LOST_SYNC``) and raises the AFE sync interrupt event.

4. Acquisition window
=====================

4.1 Start
---------

A start pulse is accepted when the registered ``i_afe_acq_start`` is high and
``i_acq_en`` is 1 in the same cycle. An accepted pulse in a cycle that is out
of sync, including a lost-sync cycle, is ignored and gives one lost-sync pulse
(one in all if the cycle is also a lost-sync cycle). An accepted pulse in sync
arms a pending start.

The acquisition begins in the first cycle that has phase 0 and is at least two
cycles after the last accepted pulse. So a pulse in phase 3 skips the phase-0
cycle that follows it, and a further pulse while the start is pending moves
the start on in the same way. The two-cycle gap keeps the end or abort of one
record and the start of the next in separate cycles at the DDC output. Lost
sync drops a pending start. Clearing ``i_acq_en`` ignores later pulses but
neither drops a pending start nor ends an acquisition in progress.

``o_acq_begin`` is high in the cycle in which the acquisition begins. It is
driven from registers through a few gates, so that the register file loads its
*acq* shadow registers at the end of that same cycle.

4.2 Parameters
--------------

The ingest and the DDC read the shadowed parameters from the cycle after
``o_acq_begin`` on and never before, so a register write in the
``o_acq_begin`` cycle is seen by the next acquisition only. The record length
in force is ``ACQ_LEN`` limited to its legal range and rounded down to a
multiple of 16, as follows.

=========================== ============================
``ACQ_LEN`` written         ``L`` in force
=========================== ============================
below 64                    64
64 to 1,024                 ``ACQ_LEN`` with bits 3:0 cleared
above 1,024                 1,024
=========================== ============================

``o_acq_len`` carries the ``L`` in force, and so does the record header.

4.3 Slots
---------

An acquisition occupies exactly ``16 L`` consecutive cycles, the slots
``j = 0 .. 16 L - 1``, unless it ends early. Slot ``j`` is sample
``n = j div 4`` (the input index) of the channels ``4 l + p`` with
``p = j mod 4``, and lane ``l`` takes the port sample of that cycle. The slot
schedule is fixed at the start. A later short frame realigns the port phase
but not the slots, so after it the record takes its channels in a rotated
order and is damaged.

4.4 End
-------

An acquisition ends in one of three ways. The following table gives each way
with the flags that go with it.

============================= ============ ====================================================
Event                         Ends as      Flags
============================= ============ ====================================================
Slot ``16 L - 1`` delivered   complete     ``short_frame`` if a short frame occurred
Lost-sync cycle               abort        ``lost_sync``, and ``short_frame`` as above
Accepted start pulse          abort        ``restarted``, and ``short_frame`` as above
============================= ============ ====================================================

A short frame in the cycle in which the acquisition begins does not flag it,
because the slots are aligned to that strobe. An abort happens in the cycle of
its cause, and that cycle delivers no slot. The flags ``overflow`` and
``bus_error`` are always 0 here and belong to the acquisition writer.

5. Blanking and overrange
=========================

The first ``B`` samples of every channel are blanked, where ``B`` is
``ACQ_BLANK``. A slot with ``n < B`` delivers ``e = 0`` on every lane, leaves
the DC state unchanged and counts no overrange and no DC saturation. If
``B >= 4 L`` the whole record is zero.

An overrange bit is counted in a slot with ``n >= B``. Its pulse appears on
``o_ovr_lanes`` with the slot phase, delayed so that it lies between
``o_acq_start`` and the end or abort of its record. The acquisition writer
counts these pulses per record and must receive them on the same timeline as
the record events, so the pace queue ahead of it delays both by the same
number of cycles (*Acquisition writer, slot table and AXI manager*, section
2.2). The register file counts the pulses as they leave the DDC.

6. DC tracking
==============

Each channel has one DC state ``d``, a signed 29-bit number that holds the
offset estimate times ``2^15``. The state is 0 after reset, is updated only in
unblanked slots, and is kept from one acquisition to the next. Every slot with
``n >= B`` computes, for the input ``x`` (signed 14 bits) and the shift ``k``
(``ACQ_DC_SHIFT``, 0 to 15), the following values.

.. code-block:: text

   dc     = (d + 2^14) >>> 15                        signed 14 bits
   v      = x - dc                                   signed 15 bits
   e      = min(max(v, -8192), 8191)                 signed 14 bits
   d_next = d + (((x << 15) - d) >>> k)              signed 29 bits

``>>>`` is an arithmetic right shift, which rounds towards minus infinity.
``d_next`` replaces ``d`` for the next sample of the channel. ``e`` is the
sample that enters the DDC. A slot in which ``v`` lies outside the 14-bit range
is a DC saturation of that channel. The ingest reports it on
``o_dc_sat_lanes`` and the register file counts it in ``CH_DC_SAT`` and
``CNT_DC_SAT``.

The update needs no saturation. Because ``>>>`` rounds down, ``d_next`` lies
between ``d`` and ``x << 15``, so ``d`` never leaves the range
``[-2^28, 2^28 - 2^15]`` and ``dc`` never leaves the 14-bit range. With
``k = 0`` the estimate equals the previous sample.

The correction ``e`` uses the state as it was before the slot, and the new
state is written three cycles later. Slots of the same channel are at least
three cycles apart, also across the end of one acquisition and the start of
the next, so every slot reads the state left by the previous unblanked slot
of its channel.

7. Mixing and FIR
=================

7.1 Definition
--------------

For one channel let ``e[n]`` be its corrected samples (``n = 0 .. 4 L - 1``)
and ``h[k]`` the 32 coefficients (``k = 0 .. 31``), signed 16 bits. The mixer
multiplies by ``(-j)^n``, counted from the first sample of the acquisition.

.. code-block:: text

   z[n] = e[n] * (-j)^n,   so  z = e, -j e, -e, +j e  for n mod 4 = 0, 1, 2, 3
   z[n] = 0 for n < 0

   acc[m] = sum over k = 0..31 of h[k] * z[4m + 3 - k],   m = 0 .. L - 1

The filter history is clear at the start of every acquisition. ``Re acc[m]``
is made from the even samples and the odd taps, ``Im acc[m]`` from the odd
samples and the even taps. Both are exact integers. They need at most 34 bits
signed, because each part is a sum of 16 products whose magnitude is at most
``2^13 * 2^15``.

7.2 Output scaling
------------------

Each part is rounded half up and shifted right by 13, then saturated to 16
bits.

.. code-block:: text

   y = (acc + 2^12) >>> 13
   out = min(max(y, -32768), 32767)

The shift of 13 gives a passband gain of one output LSB per input LSB times
``sum(h) / 2^13``. With unit DC gain (``sum(h) = 2^15``) a full-scale real
tone at fs/4 has baseband amplitude ``2^12`` input LSB and leaves the DDC at
``2^14``, half of full scale. Larger gains are programmed through the
coefficients and end in counted saturation.

A part with ``y`` outside the 16-bit range is a saturated component. A sample
with at least one saturated component pulses its lane on ``o_ddc_sat_lanes``,
which ``CH_DDC_SAT`` counts. ``o_ddc_sat_count`` gives the number of saturated
components in the cycle, which ``CNT_DDC_SAT`` adds, so a sample with both
parts clipped counts two there.

7.3 Structure
-------------

Each lane computes one polyphase branch per cycle. For the slot of sample
``n = 4 q + s`` of channel ``c`` it forms

.. code-block:: text

   A = sum over i = 0..7 of h[4 i + 3 - s] * e[n - 4 i]     (terms with n - 4 i < 0 are 0)

with eight multipliers, and the accumulator of channel ``c`` takes
``Re = A`` for ``s = 0``, ``Im = -A`` for ``s = 1``, ``Re = Re - A`` for
``s = 2`` and ``Im = Im + A`` for ``s = 3``, which completes output
``m = q``. This equals section 7.1 term by term.

Every coefficient is recoded once for all lanes into eight radix-4 Booth
digits (``-2 c[2k+1] + c[2k] + c[2k-1]``, with ``c[-1] = 0``), and each pair
of Booth digits forms one digit of weight ``16^d``, so ``A`` is the weighted
sum of four digit sums. A digit sum is the sum over taps of the tap times its
two Booth digits, and each such term is a selection of 0, the tap or twice
the tap, inverted for a negative digit, with the missing ones of the
inversions added as one small term. That term depends on the coefficients
only, so it is formed and registered once for all lanes beside the Booth
digits. The recoding is exact, so ``A`` is unchanged. The multiplication spans four register stages, listed in the
following table with the cycle after the slot enters the lane.

====== ================================================================
Cycle  Stage
====== ================================================================
1      Sample, taps and coefficients registered
2      Digit sums over taps 0 to 3 and over taps 4 to 7, registered
3      Digits 0 and 1, and digits 2 and 3, combined with weight 16
4      ``A``, inverted for ``s = 1`` and ``s = 2``
5      Lower 17 bits of the accumulator, with the carry of the inversion
6      Upper 17 bits of the accumulator, with the carry from cycle 5
7      Rounded and saturated output sample
====== ================================================================

The slots of an acquisition are contiguous, so ``e[n - 4 i]`` of a channel is
the sample that entered ``16 i`` cycles earlier. Each lane keeps its samples
in a delay line of 112 registers of 14 bits that shifts every cycle, and the
taps are taken from every sixteenth register. Taps with ``n - 4 i < 0`` meet
Booth digits of zero, set once for all lanes where the digits are formed,
which also keeps samples of an earlier acquisition and unknown values after
reset out of the products.

The accumulator holds one entry per channel in two rings of four places, one
for the lower and one for the upper half of every entry. The upper ring runs
one cycle behind the lower one, and both shift every cycle. The first step of
each output (``s = 0``) loads the real part and clears the imaginary part, so
an entry never depends on the ring contents from before the acquisition.

8. Output stream
================

8.1 Order
---------

Every record on the DDC output follows the same order. ``o_acq_start`` with
``o_acq_len`` comes first. The samples follow as ``o_smp_valid`` beats in
order of ``m`` and, for each ``m``, of phase 0 to 3. The four beats of one
``m`` are in consecutive cycles and consecutive ``m`` are 16 cycles apart, so
the stream carries 64 samples every 16 cycles and never more than one beat
per cycle. A complete record has exactly ``4 L`` beats and ends with
``o_acq_end`` one cycle after its last beat. A record that ends early has a
prefix of that sequence and ends with ``o_acq_abort``. ``o_acq_flags`` is
valid with the end or the abort and is 0 otherwise.

8.2 Timing
----------

The DDC delays every event by the same latency as the samples. The following
table gives the cycle of each output relative to the cycle in which the pins
carry the input of the slot concerned. The testbench of ``dv/units/ddc``
checks the cycles of the record events and sample beats (``make test``). The
cycles of the counter pulses are not checked, only their totals.

================================== ===============================
Output                             Cycle after the pins
================================== ===============================
``o_acq_start``                    9 after slot 0
Overrange pulse of a slot          10
Sample beat (slot with s = 3)      10
``o_acq_abort``                    10 after the cycle of its cause
``o_acq_end``                      11 after slot ``16 L - 1``
``o_dc_sat_lanes``                 3
``o_short_frame``, ``o_lost_sync`` 2
================================== ===============================

In the build with channel health the impulse detector sits between the ingest
and the DDC and delays the slot stream by 38 cycles (*Channel health arithmetic*,
section 3.3), so every DDC output of the table except the DC saturation and
sync pulses is 38 cycles later at the top level. The unit testbench runs the
ingest and the DDC without it.

9. Reset
========

``i_rst_n`` resets the sync flag, the pending start, the slot counter, every
event and valid bit of both units and the 64 DC states. While it is low, and
in the cycle in which it is sampled low, the port is ignored and no output
pulses. An acquisition in progress is dropped without an abort, because the
acquisition writer and the register file are reset by the same signal. The
first cycle after reset is a normal cycle. The port is out of sync until the
first strobe, so a start pulse before it counts as lost sync, while a start
pulse together with the first strobe is accepted.

10. Verification
================

The testbench in ``dv/units/ddc`` drives the AFE port cycle by cycle and runs
the ingest and the DDC together against a reference model written from this
document. The model computes every output from the direct form of section 7.1,
not from the polyphase structure, and the testbench compares every output bit,
the cycle of every event against section 8.2 and, at the end, every per-channel
count and every global count. The tests in the following table run under
``make test``.

================= ===================================================================
Test              Content
================= ===================================================================
ddc_random        Random data with channel offsets and a tone at fs/4, random
                  coefficients, lengths (including 3 and 2,000, which are limited),
                  blanking and loop shifts, two seeds
ddc_fullscale     Full-scale input, large offsets and coefficients of alternating
                  sign, so both the DC stage and the FIR saturate
ddc_restart       Start pulses inside records, while a start is pending and next to a
                  strobe
ddc_reset         Reset inside a record, then a strobe and a start pulse in the first
                  cycle after reset
afe_ingest        Short frames and lost sync inside and outside records, a start out
                  of sync, blanking past the record end, overrange at a high rate and
                  starts with ``i_acq_en`` at 0, two seeds
ddc_power_up      The reset test from a random two-state start of every variable,
                  two seeds
================= ===================================================================

Every test of the table also passes when the testbench is built with
Verilator 5.052.

The following points are not covered. A register write in the cycle of
``o_acq_begin`` is left to the register file tests, because the testbench
models the shadow itself. Only ``ddc_power_up`` starts from a random initial
state, and its reset lasts four cycles. A one-cycle reset from a random start
is run by ``acq_chain_power_up`` (*Acquisition writer, slot table and AXI
manager*, section 7). The assertions of the lanes, whose pipelines have no
reset, are disabled while ``i_rst_n`` is low and are qualified by the
reset-cleared output enable.

11. Synthesis
=============

The ingest and the DDC were each synthesized alone at the slow corner with
``make synth SYNTH_TOP=rdg_afe_ingest SYNTH_LIST=rtl/afe/afe.f SYNTH_PARAMS=``
and ``make synth SYNTH_TOP=rdg_ddc SYNTH_LIST=rtl/ddc/ddc.f SYNTH_PARAMS=``.
The following table gives the results. The worst slack is the one that
synthesis reports before any layout repair, with ideal clocks and wires
estimated from fan-out.

==================== ============== ============== ============================
Figure               rdg_afe_ingest rdg_ddc        Clock of 12.5 ns
==================== ============== ============== ============================
Cells                20,941         178,704
Registers            4,558          35,056
Standard-cell area   0.376 mm2      3.175 mm2
Worst slack          +1.56 ns       +1.00 ns       met before layout repair
Layout estimate      +1.28 ns       +2.60 ns       met
==================== ============== ============== ============================

The DDC had 222,007 cells, 3.466 mm2 and +0.54 ns with plain 4-bit digit
products, run the same way on an earlier tree before the Booth recoding, and
181,475 cells, 3.187 mm2 and +0.48 ns while every lane still summed the
inversion carries itself. A lane now takes about 10,900 cells, of which
2,153 are registers. The delay line accounts for 1,568 of them. The products
cannot be shared between lanes, because every lane forms eight of them in
every cycle. The longest DDC paths are the digit sums of cycle 2 in section
7.3, from the coefficient registers, and the longest ingest path runs from
``i_acq_en`` to ``o_acq_begin``. The ingest figures are from the earlier run
and were not repeated.
