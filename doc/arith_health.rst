=============================
Channel health arithmetic
=============================

1. Design
=========

Channel health (``HEALTH_EN``) finds impulses, dead elements and hot elements
in every acquisition and repairs the channels concerned in pass 2 of every job
that migrates it. It has four parts.

* The impulse detector (``rdg_health_impulse``) sits between AFE ingest and
  the DDC. It tests every corrected sample against its neighbours of the same
  mixer branch and replaces an impulse before the FIR can spread it.
* The statistics unit (``rdg_health_stats``) sits beside the acquisition
  writer. It accumulates the energy of every channel on the DDC output that
  the writer stores and, at the end of a complete record, marks dead and hot
  channels and decides whether the record is usable.
* The slot table keeps the marks of every slot, and pairing refuses an
  unusable record with ``ERR_UNUSABLE``.
* The channel repair (``rdg_ch_mask``) interpolates every masked channel of
  the pass-2 input along the channel axis.

Without the option none of these parts is built. The slot header's health
words are then 0, the impulse, dead and hot counters read 0, pairing applies
no health rule and pass 2 sets every channel whose ``CH_MASK`` bit is 0 to
zero.

2. Registers
============

The health registers are in the following table. All of them are *acq*
registers, so an acquisition uses the values of its start (the shadow load of
``doc/arith_ddc.rst`` section 4.2). Every threshold at its reset value turns
its test off, so the reset state marks nothing and replaces nothing.

============== ===== ====== =========== ======================================================
Register       Addr  Bits   Reset       Meaning
============== ===== ====== =========== ======================================================
HEALTH_OVR     0x06C 15:0   0xFFFF      Overrange limit ``V``, samples per record
HEALTH_DEAD    0x070 15:0   0           Dead ratio ``RD``, unsigned, units of 2^-8
HEALTH_HOT     0x074 15:0   0           Hot ratio ``RH``, unsigned, units of 2^-8 (0 = off)
HEALTH_IMPULSE 0x078 15:0   0           Impulse threshold ``T``, ADC LSB (0 = off)
HEALTH_FLOOR   0x07C 31:0   0           Absolute energy floor ``F``, units of section 4
============== ===== ====== =========== ======================================================

3. Impulse detection
====================

3.1 Rule
--------

Let ``e[n]`` be the corrected samples of one channel (``doc/arith_ddc.rst``
section 6), ``n = 0 .. 4 L - 1``, with ``e[n] = 0`` for the blanked samples
``n < B``. The detector works on each channel separately and in the order of
``n``. It forms the output ``r[n]``, which enters the FIR in place of
``e[n]``.

A sample is tested when ``B + 2 <= n <= 4 L - 3`` and the samples ``n - 2``
to ``n + 2`` of the channel all belong to the acquisition (an abort stops the
tests at the samples whose later neighbour never arrives), and when
``T`` is not 0. For a tested sample

.. code-block:: text

   D    = 2 e[n] + r[n - 2] + e[n + 2]                   signed 17 bits, exact
   hit  = abs(D) > 2 T
   r[n] = hit ? min((-(r[n - 2] + e[n + 2])) >>> 1, 8191) : e[n]

and every other sample passes unchanged (``r[n] = e[n]``). The earlier
neighbour is the detector's own output, so an impulse that was replaced is
not used again, while the later neighbour is the input as received.

The mixer multiplies ``e[n]`` by ``(-j)^n``. Samples ``n`` and ``n +- 2`` fall
into the same branch (I for even ``n``, Q for odd ``n``) with the opposite
sign, so ``D / 2`` is the departure of the branch sample from the mean of its
two branch neighbours, and ``r[n]`` is that mean with the sign of the branch
sample ``n``. A full-scale echo at the carrier (fs/4) is a constant in each
branch and gives ``D = 0`` on every sample, whereas a comparison with the
adjacent ADC samples, a quarter carrier cycle away, would see every echo
sample as an impulse. The replacement rounds towards minus infinity, and the
single value that leaves the 14-bit range (8192, from two neighbours of
-8192) is limited to 8191.

3.2 Edges and blanking
----------------------

The first two unblanked samples (``n = B`` and ``B + 1``) and the last two
samples of the record are never tested, because one neighbour is blanked or
missing. Blanked samples are zero, never tested and never counted, so an
impulse on the ADC input during blanking disappears with the blanking and
leaves no count.

3.3 Counting and timing
-----------------------

Every replaced sample adds one to ``CH_IMPULSE`` of its channel. The detector
delays the slot stream and every record event of the ingest by 10 cycles, so
in the build with channel health every DDC output of ``doc/arith_ddc.rst``
section 8.2 is 10 cycles later. It runs at the full rate of 16 lanes per
cycle and has no backpressure.

4. Energy
=========

The energy of channel ``c`` is taken on the DDC output samples ``y[m]`` of
the record (``m = 0 .. L - 1``), which are the samples that the writer
stores, so a replaced impulse does not raise it.

.. code-block:: text

   S[c] = sum over m of (Re y[m])^2 + (Im y[m])^2        exact, at most 2^41
   E[c] = S[c] >> 10                                     unsigned 32 bits

5. Marking
==========

5.1 Floor and median
--------------------

At the end of a complete record (section 7) the unit marks the channels. A
channel with ``E[c] < F`` is below the floor. Let ``K`` be the number of
channels that are not below the floor. The median ``M`` is the value of rank
``(K - 1) div 2``, counted from 0 in ascending order, of the energies of those
``K`` channels, so for an even ``K`` it is the lower of the two middle values.
Equal energies keep their multiplicity. With ``K = 0`` the median is 0.

The median is found by a radix select over the 32 bits from the most
significant one, one bit per cycle, on the energies held in registers. In step
``b`` the candidates whose bit ``b`` is 0 are counted. If the rank is below
that count the candidates with bit 1 leave, otherwise the rank falls by the
count and the candidates with bit 0 leave. After 32 steps the bits taken form
``M``.

5.2 Dead and hot channels
-------------------------

The marks are the following, with the products exact (48 bits).

.. code-block:: text

   dead[c] = (E[c] < F)  or  (256 E[c] < M RD)
   hot[c]  = not dead[c] and ((RH != 0 and 256 E[c] > M RH) or (OVR[c] > V))

``OVR[c]`` is the overrange count of the acquisition after blanking, the
value of header words 72 to 103. A channel is flagged when it is dead or hot.
The record is unusable when more than 32 channels are flagged.

With one AFE of 32 channels silent and one further channel dead, all 33 are
below a floor set above the noise, ``K = 31``, the median is that of the live
channels, no live channel is hot, and 33 flagged channels make the record
unusable. A record in which every channel overranges after blanking is
unusable when ``V`` is below the overrange count, because every channel is
then hot.

6. Header and counters
======================

The unit supplies the header words of the following table. Words 2 to 5 and
72 to 103 are laid out as in the interface datasheet (Raw-record ring).

========= ==================================================================
Word      Value
========= ==================================================================
2 to 3    ``dead``, channel 0 in bit 0 of word 2
4 to 5    ``hot``
6         ``T``
7         [6:0] ``K``, [14:8] number of flagged channels, [16] unusable
8 to 71   ``E[c]`` in word ``8 + c``
104       ``M``
========= ==================================================================

When the marks are complete, ``CH_DEAD`` of every dead channel and ``CH_HOT``
of every hot channel count one, whatever the later outcome of the slot.

7. Records and the writer
=========================

Only a record that ends complete and gets a header (``doc/arith_acq.rst``
section 2.7) is marked. The energies are copied into the marking registers
four cycles after its end pulse at the writer input, when the last squares
have been added, the accumulation of the next record starts afresh at its
first sample, and the marks are complete 121 cycles after the end pulse. The writer presents the header's first AW request only when the
marks are complete. The marking registers are held until the header has been
read out, which the snapshot rule of the writer already requires, so a record
that ends while they are held gets no header and is damaged with the
``overflow`` flag as before.

When the marks are complete the flagged mask and the unusable bit are written
into the slot table entry of the record, whose slot is still FILLING. An
entry taken by a start has both cleared.

8. Pairing
==========

A job pairs with its record as in the interface datasheet (Pairing with a
record). A FILLED slot with the job's number is released and the job ends
with ``ERR_UNUSABLE`` when the slot is marked unusable, or when fewer than two
channels of the descriptor's ``CH_MASK`` are not flagged. Otherwise the job
takes the slot together with its flagged mask. The job's good channels are
those of ``CH_MASK`` that are not flagged, and every other channel is
masked.

9. Channel repair in pass 2
===========================

9.1 Interpolation
-----------------

Pass 2 takes its lines at the position ``x`` along the channel axis
(``x = 0 .. 63``, positions 64 and up are aperture padding). Each masked
position is replaced as follows, per line and separately for the real and the
imaginary part. Let ``a`` be the nearest good position below ``x`` and ``b``
the nearest good one above it.

.. code-block:: text

   both a and b exist:   d = b - a,  k = x - a
                         w = k R[d]                         unsigned, below 2^16
                         v = v[a] + ((w (v[b] - v[a]) + 2^15) >>> 16)
   only b exists:        v = v[b]
   only a exists:        v = v[a]
   neither exists:       v = 0

   R[d] = (2^17 + d) div (2 d)   for d = 2 .. 63              2^16 / d, rounded

The result lies between ``v[a]`` and ``v[b]`` and needs no saturation. Good
positions and the padding pass unchanged. A job never reaches the last two
cases with fewer than two good channels, because pairing refuses it (section
8), but the unit gives the values above for any mask. ``R`` is a constant
table of 62 entries in the RTL.

9.2 Stream
----------

The interpolation needs a later good channel, so ``rdg_ch_mask`` delays the
pass-2 stream by 64 positions. Positions 0 to 63 of a strip are written into
a buffer of ``64 x 16`` elements and leave while positions 64 to 127 of the
same strip enter. The padding positions of a strip leave while positions 0
to 63 of the next strip enter, and after the last strip of the pass the unit
sends them on its own. Pass 2 therefore takes ``64 I`` cycles more than
without the option, ``I`` being the interleave (4 with four lanes, 8 with
two). Every element still leaves with the tag of its own line and position.

10. Verification
================

The testbench in ``dv/units/health`` runs each part of the unit against a
model written from this document, and the writer testbench checks the header
and the slot marks with the option built. The tests in the following table
run under ``make test`` and passed in the simulator when this document was
last revised.

===================== ===================================================================
Test                  Content
===================== ===================================================================
health_impulse_echo   Full-scale fs/4 echoes with slow envelopes and no impulse: nothing
                      replaced, every output sample and the side band checked
health_impulse_blank  An echo that starts right after blanking, impulses inside and
                      outside echoes, blanked samples (zero, never tested)
health_impulse_random Random echoes, noise, 2 % impulses, random thresholds including 0,
                      aborted records
health_median_cases   Median and marks against a sort: ties, all energies equal, one
                      dominant channel, channels below the floor, 33 silent channels
                      (unusable, no live channel hot), every channel overranged,
                      no channel above the floor
health_median_random  Random energies, floors, ratios and overrange counts
health_repair_cases   Edge channels, two adjacent masked channels, one good channel,
                      no good channel, the widest gap, another pass left unchanged, a
                      flush in the middle of a pass and the pass after it
health_repair_random  Random masks, 50 % output ready
health_repair_l2      Random masks with two lanes (interleave 8)
health_pairing        Pairing with a clean, a marked and an unusable record, and with
                      marks that leave two, one and no channels of ``CH_MASK``
health_all            The impulse, median and repair testbenches in one run, which the
                      mutants of the unit use
acq_health            Writer with channel health: every header word and the slot marks
                      (``dv/units/acq``)
===================== ===================================================================

The top-level tests that plant
dead, hot and impulsive channels need the health model of the top-level
testbench, which is written separately from this document.

11. Limits
==========

The following points are known and accepted for this revision.

* A test compares the branch sample with its neighbours two ADC samples
  away, so an echo whose branch envelope bends by more than ``T`` over that
  distance is also replaced. For an echo of full-scale amplitude ``A`` and a
  Gaussian envelope of standard deviation ``s`` ADC samples the bend is about
  ``2 A / s^2``, so ``T`` must stay above that of the shortest echo expected.
  The test ``health_impulse_echo`` uses ``s`` of 10 to 17 samples and ``T`` of
  400.
* The detector keeps a window of ten slots (positions 0 to 9, the later
  neighbour to the replaced center) and reads the earlier neighbour from the
  DDC delay line, seven cycles behind its output (``o_history`` of
  ``rdg_ddc``), so the two units must stay together. The unit testbench uses
  the DDC lane for that delay.
* The marks need 121 cycles after the end of a record, during which the
  header waits. A record is at least 1,024 cycles long, so the next record
  never waits for them.
* The repair adds ``64 I`` cycles to pass 2 (256 with four lanes) and four
  register stages and an eight-entry queue to the element stream of every
  pass.
* The statistics and repair units miss the clock before layout repair by
  2.34 ns and 1.28 ns and meet it with 0.07 ns and 0.15 ns to spare in the
  layout estimate of section 12. Their worst paths have shifted between
  registers of large fan-out (the real or imaginary select of the 16
  squarers, the interpolation weight of the eight multipliers) and the
  33-bit ratio products and limits as these were split up. Neither unit has
  been through the router.
* The top-level build has not been synthesized with the health units, so
  their cost inside it is known only from the runs of section 12.

12. Synthesis
=============

Each health module was synthesized alone at the slow corner with
``make synth SYNTH_TOP=<module> SYNTH_LIST=rtl/health/health.f SYNTH_PARAMS=``.
The following table gives the results for a clock of 12.5 ns. The worst slack
is the one that synthesis reports before any layout repair, with ideal clocks
and wires estimated from fan-out, and the layout estimate is the figure that
synthesis gives for the clock with wires, clock tree and port buffers.

=================== ======= ========= ====== ========= =========== ===========
Module              Cells   Registers Macros Area      Worst slack Layout
=================== ======= ========= ====== ========= =========== ===========
rdg_health_impulse  8,051   2,865     0      0.189 mm2 -1.48 ns    +0.003 ns
rdg_health_stats    43,546  7,736     0      0.707 mm2 +1.85 ns    +0.91 ns
rdg_health_repair   22,479  3,213     4      0.722 mm2 -1.28 ns    +0.15 ns
=================== ======= ========= ====== ========= =========== ===========

The repair area includes its four two-port macros of 256 x 32 bits. The
worst path of the detector starts at its ``i_older`` port, which carries the
input delay of 40 % of the clock that the constraints give every port. In the
top level that port is driven straight from a DDC register. Before the
earlier neighbours were taken from the DDC, the detector kept its own window
of 17 slots and had 9,721 cells, 4,433 registers and +0.39 ns.

Inside the whole design, ``make synth BUILD=default`` gives the figures of the
following table for the health units (the statistics are counted with the
writer, ``u_acq_writer``). The design misses 12.5 ns by 3.30 ns under the
layout estimate, on the Horner step of the per-job constants, and the layout
build (``make synth BUILD=layout``) by 3.20 ns on the same path.

=================== ======= ========= ====== =========
Instance            Cells   Registers Macros Area
=================== ======= ========= ====== =========
u_acq_writer        79,777  13,728    8      2.040 mm2
u_health_impulse    7,711   2,819     0      0.185 mm2
u_repair            21,337  3,195     4      0.711 mm2
=================== ======= ========= ====== =========

The ratio products are kept in carry-save form and the limits are added in
two halves, the squares are formed from byte products over two stages, the
impulse deviation is compared with registered limits of both signs, and the
repair finds its neighbours by a tree search. In these runs the repair's
products, each formed in one stage, were still late by up to 1.9 ns, and the
square inputs from the pacing queue by up to 0.9 ns.
