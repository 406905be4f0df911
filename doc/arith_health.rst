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
* The channel repair (``rdg_ch_mask``) replaces every masked channel of the
  pass-2 input by continuing the phase step of its good neighbours along the
  channel axis.

Without the option none of these parts is built. The slot header's health
words are then 0, the impulse, dead and hot counters read 0, pairing applies
no health rule and pass 2 sets every channel whose ``CH_MASK`` bit is 0 to
zero.

2. Registers
============

The health registers are in the following table. All of them are *acq*
registers, so an acquisition uses the values of its start (the shadow load of
*AFE ingest and DDC arithmetic*, section 4.2). Every threshold at its reset value turns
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

Let ``e[n]`` be the corrected samples of one channel (*AFE ingest and DDC
arithmetic*, section 6), ``n = 0 .. 4 L - 1``, with ``e[n] = 0`` for the blanked samples
``n < B``. The detector works on each channel separately and in the order of
``n``. It forms the output ``r[n]``, which enters the FIR in place of
``e[n]``. Blanked samples pass unchanged, and with ``T = 0`` every sample
passes unchanged. Every other sample (``n >= B``) is tested.

The mixer multiplies ``e[n]`` by ``(-j)^n``, so samples two apart fall into
the same branch (I for even ``n``, Q for odd ``n``) with the opposite sign.
The test works on branch values with that sign removed.

.. code-block:: text

   s[n] = +1 for n mod 4 in {0, 1},  -1 for n mod 4 in {2, 3}
   z    = s[n] e[n]                                     sample under test
   f_k  = s[n + 2k] e[n + 2k]                           k = 1, 2, 3, later inputs
   h_k  = s[n - 2k] r[n - 2k]                           k = 1, 2, 3, earlier outputs

The earlier neighbours are the detector's own outputs, so a replaced impulse
is never used again, while the later neighbours are the inputs as received.
A full-scale echo at the carrier (fs/4) is a constant in each branch, and
every weight set below sums to 16, so such an echo gives a residual of 0.

Five predictions of ``16 z`` are formed. Each later input enters at most one
of them, so a second impulse among the later neighbours moves at most one
prediction.

.. code-block:: text

   Q1 =  11 h3 - 23 h2 + 28 h1
   Q2 =         - 8 h2 + 24 h1
   Q3 =         - 6 h2 + 15 h1 + 7 f1
   Q4 =         - 9 h2 + 20 h1 + 5 f2
   Q5 =         - 9 h2 + 22 h1 + 3 f3
   M  = median of Q1 .. Q5                              third smallest, exact
   P  =  12 (h1 + f1) - 4 (h2 + f2)

   hit  = abs(16 z - M) > 16 T
   u1   = abs(3 f1 - h1 - 2 f2) > 3 T
   u2   = abs(2 f2 - f1 - f3) > 2 T
   C    = (not u1 and not u2) ? P : (not u1) ? Q3 : (not u2) ? Q4 : M
   y    = (abs(C - M) <= 16 T) ? C : M
   r[n] = hit ? clamp(s[n] (y >>> 4), -8192, 8191) : e[n]

All sums are exact. ``M`` decides whether the sample is an impulse. The
four-tap interpolation ``P`` replaces it when neither of the two later
neighbours that it uses looks like an impulse itself (``u1``, ``u2``).
Otherwise the prediction that leaves out the suspect neighbour is taken, and
``M`` when both are suspect or when the choice lies more than ``T`` from
``M``. The shift rounds towards minus infinity.

3.2 Edges and blanking
----------------------

A neighbour that lies outside the record is replaced before the predictions
are formed, in the following order. The edge rule also reads a fourth later
input, ``f4 = s[n + 8] e[n + 8]``, which enters no prediction.

1. A later input ``f_k`` (``k = 1 .. 4``) that does not belong to the record
   (past the last sample, or never delivered because the acquisition aborted)
   is taken equal to ``h1``, or to 0 when ``h1`` is missing too.
2. When ``h1`` is missing (``n - 2 < B``), ``h1``, ``h2`` and ``h3`` are all
   taken equal to the median of the five values ``z``, ``f1``, ``f2``, ``f3``
   and ``f4`` after step 1 (the third smallest, exact).
3. Otherwise a missing ``h2`` (``n - 4 < B``) is taken equal to ``h1``, and a
   missing ``h3`` (``n - 6 < B``) equal to ``h2``.

An earlier output is missing when its index is below ``B`` (blanked or
before the record), so the blanked zeros never enter a prediction. An
impulse on the ADC input during blanking disappears with the blanking and is
never counted.

Step 2 applies to the first sample of each branch, ``n = B`` and
``n = B + 1``. An impulse moves one of the five values at most, so two
impulses among the sample and its four later inputs cannot carry the median
into the earlier neighbours, and the later samples of the branch start from
a clean output.

3.3 Counting and timing
-----------------------

Every sample with ``hit`` set adds one to ``CH_IMPULSE`` of its channel. The
detector delays the slot stream and every record event of the ingest by 38
cycles, so in the build with channel health every DDC output of
*AFE ingest and DDC arithmetic*, section 8.2, is 38 cycles later. It runs at
the full rate of 16 lanes per cycle and has no backpressure.

3.4 Threshold
-------------

The residual ``abs(16 z - M) / 16`` of an echo without impulses grows with
its amplitude and with the shortness of its pulse. ``T`` must be above the
largest residual of the echoes expected, and an impulse is found when its
departure from ``M / 16`` exceeds ``T``. The robustness stimulus sets ``T`` to
1.25 times the largest residual of its own clean data plus 64 LSB, so no
sample of the clean data is replaced.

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

Only a record that ends complete and gets a header (*Acquisition writer, slot
table and AXI manager*, section 2.7) is marked. The energies are copied into the marking registers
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

9.1 Estimates
-------------

Pass 2 takes its lines at the position ``x`` along the channel axis
(``x = 0 .. 63``, positions 64 and up are aperture padding). Good positions
and the padding pass unchanged. Each masked position of a line is replaced by
an estimate from the good elements ``v`` of the same line, as received, so a
repaired value is never used for another estimate. The pitch of the array is
about one wavelength, so the phase of an oblique wavefront turns by a large
step from one element to the next. The estimate continues that step from
either side:

* the forward estimate ``F`` exists when ``x >= 2`` and positions ``x - 1``
  and ``x - 2`` are good, and is ``v[x - 1]`` rotated by
  ``theta(v[x - 1]) - theta(v[x - 2])``,
* the backward estimate ``B`` exists when ``x <= 61`` and positions ``x + 1``
  and ``x + 2`` are good, and is ``v[x + 1]`` rotated by
  ``theta(v[x + 1]) - theta(v[x + 2])``.

The phase ``theta`` is given in section 9.2 and the rotation ``rot`` in
section 9.3. A rotation gives a pair of products ``P = (P.re, P.im)`` in
units of ``2^-20`` LSB, and the replaced element is the following, with
``>>>`` an arithmetic shift (rounding towards minus infinity) and ``sat16``
the limit to ``-32768 .. 32767``.

.. code-block:: text

   PF = rot(v[x - 1], (theta(v[x - 1]) - theta(v[x - 2])) mod 2^12)
   PB = rot(v[x + 1], (theta(v[x + 1]) - theta(v[x + 2])) mod 2^12)

   F and B exist:   re = sat16((PF.re + PB.re + 2^20) >>> 21)
                    im = sat16((PF.im + PB.im + 2^20) >>> 21)
   only F exists:   re = sat16((PF.re + 2^19) >>> 20),  im likewise
   only B exists:   re = sat16((PB.re + 2^19) >>> 20),  im likewise
   neither exists:  linear interpolation of section 9.4

An estimate keeps the magnitude of the element it was rotated from to within
about 1 LSB (0.96 LSB at most over 10^5 random elements and phases), so the
steering rotation of pass 2 still cannot saturate. For a plane
wave ``v[x] = round(A e^(j (p + s x)))`` with ``A`` up to 32767 and any step
``s``, every estimate lies within ``0.002 A + 3`` of ``v[x]`` in each part.
Most of that error comes from the 12-bit phases.

9.2 Phase
---------

The phase ``theta(v)`` of an element is an unsigned 12-bit fraction of a turn,
close to ``round(2^12 atan2(v.im, v.re) / (2 pi)) mod 2^12``. It is found by
14 steps of a CORDIC in vectoring mode on integers, with the angle ``z`` in
units of ``2^-16`` turn. The phase of the zero element is 0.

.. code-block:: text

   v = 0:          theta = 0
   v.re >= 0:      x = 16 v.re,   y = 16 v.im,   z = 0
   v.re < 0:       x = -16 v.re,  y = -16 v.im,  z = 2^15
   for i = 0 .. 13, from the values of step i - 1:
     y >= 0:       x' = x + (y >>> i),  y' = y - (x >>> i),  z' = z + A[i]
     y < 0:        x' = x - (y >>> i),  y' = y + (x >>> i),  z' = z - A[i]
   theta = ((z + 8) >>> 4) mod 2^12

``x`` and ``y`` stay within 22 signed bits. ``z`` can be kept modulo
``2^16``. Before step ``i``, ``y`` fits in 21, 20, 20, 19, 18, 18, 17, 16, 15,
14, 13, 12, 11 and 10 signed bits for ``i = 0 .. 13`` over all 16-bit
elements, and each stage of the RTL keeps only those bits. The arctangent table ``A[i] = round(2^16 atan(2^-i) / (2 pi))`` is
written out in the following table and in ``rdg_health_pkg``.

=== ====== === ====== === ====== === ======
i   A[i]   i   A[i]   i   A[i]   i   A[i]
=== ====== === ====== === ====== === ======
0   8192   4   651    8   41     12  3
1   4836   5   326    9   20     13  1
2   2555   6   163    10  10
3   1297   7   81     11  5
=== ====== === ====== === ====== === ======

For elements of magnitude 100 and above the phase lies within 1.21 LSB of
the exact angle.

9.3 Rotation
------------

``rot(u, d)`` turns the element ``u`` by the 12-bit phase ``d`` with 14 steps
of a CORDIC in rotation mode, using the same table. A phase in the second or
third quadrant first turns the element by half a turn, so the remaining angle
lies within a quarter turn either side of 0.

.. code-block:: text

   d[11:10] = 1 or 2:  x = -16 u.re,  y = -16 u.im,  e = (d + 2^11) mod 2^12
   otherwise:          x = 16 u.re,   y = 16 u.im,   e = d
   z = 16 e       when e < 2^11
   z = 16 e - 2^16  otherwise                               |z| <= 2^14
   for i = 0 .. 13, from the values of step i - 1:
     z >= 0:           x' = x - (y >>> i),  y' = y + (x >>> i),  z' = z - A[i]
     z < 0:            x' = x + (y >>> i),  y' = y - (x >>> i),  z' = z + A[i]
   P.re = 39797 x,  P.im = 39797 y                          units of 2^-20

``x`` and ``y`` stay within 22 signed bits and ``P`` within 38. The factor
``39797 = round(2^16 / K)`` removes the gain ``K = 1.64676`` of the 14
steps, and the factor 16 of the start gives the four guard bits of the sum.

Every term is exact, so the RTL adds ``x`` and ``y`` of both estimates before
one product by 39797, which gives the sums of section 9.1 unchanged. The
remaining angle ``z`` before step ``i`` fits in 15, 14, 14, 13, 12, 11, 10, 9,
8, 7, 6, 5, 4 and 3 signed bits for ``i = 0 .. 13`` over all 4096 phases, and
each stage keeps only those bits. ``scripts/cordic_widths.py`` finds this
table and the one of section 9.2 by running every phase and every element,
and with ``--check`` compares them with ``rdg_health_pkg``. The half turn and the first step are taken
in one stage, each coordinate as one sum of the two inputs with either of
them negated.

9.4 Linear interpolation
------------------------

A masked position with neither estimate is interpolated from the nearest
good positions, per line and separately for the real and the imaginary part.
Let ``a`` be the nearest good position below ``x`` and ``b`` the nearest good
one above it.

.. code-block:: text

   both a and b exist:   d = b - a,  k = x - a
                         w = k R[d]                         unsigned, below 2^16
                         v = v[a] + ((w (v[b] - v[a]) + 2^15) >>> 16)
   only b exists:        v = v[b]
   only a exists:        v = v[a]
   neither exists:       v = 0

   R[d] = (2^17 + d) div (2 d)   for d = 2 .. 63              2^16 / d, rounded

The result lies between ``v[a]`` and ``v[b]`` and needs no saturation. A job
never reaches the last two cases with fewer than two good channels, because
pairing refuses it (section 8), but the unit gives the values above for any
mask. ``R`` is a constant table of 62 entries in the RTL.

9.5 Stream
----------

The estimates need later good channels, so ``rdg_ch_mask`` delays the pass-2
stream by 64 positions. Positions 0 to 63 of a strip are written into a
buffer of ``64 x 16`` elements, each with its phase, and leave while
positions 64 to 127 of the same strip enter. The padding positions of a strip
leave while positions 0 to 63 of the next strip enter, and after the last
strip of the pass the unit sends them on its own. Every element still leaves
with the tag of its own line and position, and a flush empties the unit.

An element taken by the unit reaches its output after 20 cycles at the
earliest, against 1 cycle without the option. With the padding of the last
strip, pass 2 therefore takes ``64 I + 19`` cycles more than without the
option, ``I`` being the interleave (4 with four lanes, 8 with two).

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
health_impulse_cases  Smooth echoes with impulses in the first and last two samples (with
                      and without blanking), two impulses two and four samples apart on
                      one branch, an impulse beside and one at an echo peak, and clean
                      channels. Exactly the planted samples must be replaced
health_impulse_edges  Noise of 3 LSB and ``T`` of 1200 with two impulses among the first
                      five samples of a branch (each pair of positions, both branches,
                      ``B`` of 0 and of every residue modulo 4), pairs among the last
                      samples of a branch, and records that abort a few samples after
                      ``B``. Exactly the planted samples must be replaced, and every
                      output lies within 64 LSB of the input without impulses
health_median_cases   Median and marks against a sort: ties, all energies equal, one
                      dominant channel, channels below the floor, 33 silent channels
                      (unusable, no live channel hot), every channel overranged,
                      no channel above the floor
health_median_random  Random energies, floors, ratios and overrange counts
health_repair_cases   Plane waves with steps of 0 to 330 degrees at the channels 5, 13,
                      22, 41, 47 and 58, channels 0, 1, 62 and 63 masked (with noise
                      and plane waves), two adjacent masked channels, masked second
                      neighbours, zero neighbours, one good channel, no good channel,
                      the widest gap, another pass left unchanged (and the 20-cycle
                      latency), a flush in the middle of a pass and the pass after it
health_repair_random  Random dense and sparse masks on noise, plane waves and zeros,
                      50 % output ready
health_repair_l2      The same with two lanes (interleave 8)
health_pairing        Pairing with a clean, a marked and an unusable record, and with
                      marks that leave two, one and no channels of ``CH_MASK``
health_all            The impulse, median and repair testbenches in one run, which the
                      mutants of the unit use
acq_health            Writer with channel health: every header word and the slot marks
                      (``dv/units/acq``)
===================== ===================================================================

Wherever both estimates exist on a plane-wave line, the repair testbench also
checks the bound of section 9.1 against the wave itself. The top-level tests
that plant
dead, hot and impulsive channels need the health model of the top-level
testbench, which is written separately from this document.

11. Limits
==========

The following points are known and accepted for this revision.

* The residual of an echo without impulses grows with the slope of its
  branch envelope. With ``d`` the change of the branch value over one
  branch step (two ADC samples), a straight flank gives a residual of
  ``d / 4`` inside the record, up to ``d / 2`` at the last six samples and
  up to ``2 d`` at the first sample of each branch after blanking, where the
  earlier outputs are taken from the median of the sample and its four later
  inputs. ``T`` must stay above the largest of these for the echoes expected,
  so an echo that is already steep where blanking ends can have its first
  samples replaced.
  The test ``health_impulse_echo`` uses Gaussian envelopes with standard
  deviations of 10 to 17 samples and ``T`` of 400.
* An impulse whose departure from ``M / 16`` stays below ``T`` passes, and
  because the earlier outputs are the detector's own, it then moves the
  predictions of the next two samples of its branch. On echo peaks ``M``
  falls short of the peak, so an impulse of the opposite sign there is the
  likeliest to pass. A float model of this section, run on the robustness
  scenes with impulses only, met the 35 dB target with the stimulus seed of
  the tests but fell below it on some scenes drawn with other seeds. It has
  not been run through the simulator on those seeds.
* Three impulses among the first five samples of a branch after blanking
  still carry the edge median of section 3.2, and the false output then moves
  the predictions of the following samples of the branch. With 1 % impulses
  this happens at about one branch start in 10^5.
* The detector keeps a window of 37 slots (the fourth later input, 32 slots
  ahead of the center, to the end of the five stages) and its own side-band
  delay line of 38 slots, so the DDC input sees the slot stream 38 cycles
  late. The fourth later input serves the edge rule alone and costs 8 slots
  of window and delay. The detector reads the output of the sample two before
  the center from the DDC delay line (``o_history`` of ``rdg_ddc``, tap 0,
  registered once) and keeps the two older outputs in a line of 16 slots of
  its own, so the two units must stay together. The unit testbench uses the DDC lane for
  that delay. Tap 0 is the first tap of the line, so a sixth stage would
  need the delay line read without the register.
* The marks need 121 cycles after the end of a record, during which the
  header waits. A record is at least 1,024 cycles long, so the next record
  never waits for them.
* The repair adds ``64 I + 19`` cycles to pass 2 (275 with four lanes) and
  19 register stages and a 23-entry queue to the element stream of every
  pass.
* A masked channel is estimated from good channels only, so a masked channel
  next to another masked channel is continued from one side, and one with
  no two good channels on either side is interpolated linearly.
* The robustness target of 35 dB is still missed. With the planted dead and
  hot channels alone (no impulses) the worst pixel of the repaired image lies
  34.1 dB below peak for points and 15.5 dB for speckle at 64 x 512, and 18.3
  and 13.6 dB at 64 x 64 (``make test-long``, ``health_model_*_channels``).
  Linear interpolation gave about 26 dB for the same points at 64 x 512.
  With the pitch near one wavelength the channel axis is undersampled for
  oblique arrivals, so no estimate from neighbouring channels can rebuild a
  speckle field or the wide-angle echoes of a shallow record.
* Positions 0 and 1 of every line are fetched from the buffer at the entry
  of positions 6 and 7, by which time their phases have been written. A read
  of the nearest good position above can still overtake the phase write of
  position 63, whose phase is then not used.
* The statistics unit meets the clock with 1.85 ns to spare before layout
  repair and 0.91 ns in the layout estimate of section 12, after its samples
  were registered before the squarers and the byte products were added
  straight into the accumulator halves. Each lane picks the accumulator
  operand by one-hot selects in registers of their own, which are empty at
  the first sample of a channel, apart from the write enables. The 33-bit ratio products and
  limits were split up earlier. The repair meets the clock with 0.13 ns to
  spare both before layout repair and in the layout estimate, on the search
  for the nearest good channels, which starts at the input tag and so
  carries the input delay of 40 % of the clock. Neither unit has been
  through the router.
* The repair is 3.4 times the area of the linear interpolation alone (2.44
  against 0.72 mm2). Most of it lies in the eight CORDIC rotators, the four
  CORDIC phase units, the delay line of the element stream beside them and
  the 23-entry output queue, which covers every beat in flight because the
  pipeline cannot stall.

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
rdg_health_impulse  96,450  19,843    0      1.708 mm2 +1.90 ns    +2.07 ns
rdg_health_stats    43,546  7,736     0      0.707 mm2 +1.85 ns    +0.91 ns
rdg_health_repair   104,922 20,043    7      2.371 mm2 -0.48 ns    +0.38 ns
=================== ======= ========= ====== ========= =========== ===========

The repair area includes its seven two-port macros, four of 256 x 32 bits
for the elements and three of 256 x 16 bits for their phases. Its parts are
given in the following table, from the same run.

==================================== ======= ========= ====== =========
Part                                 Cells   Registers Macros Area
==================================== ======= ========= ====== =========
Eight rotators (rdg_health_rotate)   33,209  5,568     0      0.562 mm2
Four phase units (rdg_health_vector) 14,045  2,564     0      0.241 mm2
Linear interpolation                 11,904  1,044     0      0.157 mm2
Output queue                         12,666  3,465     0      0.248 mm2
Buffers of elements and phases       1,571   374       7      0.586 mm2
Window, delay line and control       31,520  7,028     0      0.576 mm2
==================================== ======= ========= ====== =========

With two lanes, as in the layout build (``SYNTH_PARAMS=NUM_LANES=2``), the
repair has 60,708 cells, 12,097 registers and 1.518 mm2 and meets the clock
with 0.50 ns to spare in the layout estimate, against 68,791 cells, 13,563
registers and 1.652 mm2 (0.10 ns late) before the changes described below.

Before the phase-step estimates the repair had 22,479 cells, 3,213
registers, four macros and 0.722 mm2, and missed the clock before layout
repair by 1.28 ns. With a gain product for each rotator and the full angle in
every stage it had 120,211 cells and 2.634 mm2. The phase units keep only
the bits of ``y`` that each stage needs, each rotator takes the phase step
of its two neighbours, its half turn and the first step in one stage, with
the four signed sums of the coordinates formed beside the phase step, the
last CORDIC stage of both
rotators of a lane ends in the registered sum of the pair, the linear
interpolation reads the reciprocal table into a register, forms its step
from four partial products of five weight bits and adds it to the left value
carried by the delay line six stages after its inputs, and the count of
beats held for the credit is a register. The worst path before
layout repair is the search for the nearest good channels, which starts at
the input tag with the input delay of 40 % of the clock. Inside the whole
design the tag comes from a register of the engine, so that delay is not
there.

The detector registers the substituted neighbours before the predictions,
and each prediction is written as one sum of signed-digit terms of its
weights, reduced to two carry-save words and added in two halves, the upper
half formed for both carries of the lower. The two suspect
tests are made beside the predictions, so only their outcomes are
registered. The median of five is taken by rank from ten compares that are
made side by side on the registered predictions and selected in the same
stage, and the departure and the spread are compared with ``16 T`` in the
next, where both candidate replacements are also rounded. The worst path
runs from the substituted neighbours into the predictions. Before the median
select joined its compares, the detector had 83,412 cells, 19,474 registers
and 1.582 mm2, and before the shared sum 82,517 cells and 1.490 mm2.

With four stages the detector had 88,043 cells, 17,216 registers and 1.519
mm2, and missed the clock by 2.00 ns before layout repair (+0.07 ns in the
layout estimate), from the window through the edge substitution, the median of
three and the predictions. Registers take 59 % of the detector area in the
five-stage run. Most of them are in the window, the 16 slots of older outputs
and the stages that hold the neighbours, the predictions and the median for
all 16 lanes. Taking the two older outputs from further taps of the DDC delay line,
which holds them already, would remove the 16-slot line (3,584 registers) but
widens the history port between the two units.

The detector row of the first table was measured on the window of 37 slots
with the edge median of five (section 3.2). The other detector figures of
this section were measured on the earlier window of 29 slots with a median
of three at the edge, which had eight slots fewer and three compares per lane
in place of ten in the substitution stage.

Inside the whole design, ``make synth BUILD=default`` gave the figures of
the following table for the health units (the statistics are counted with
the writer, ``u_acq_writer``). The design meets 12.5 ns with 0.03 ns to spare
under the layout estimate and 0.09 ns in the timing of the whole before
layout repair, where the latest endpoint is the detector's suspect test. The
layout build (``make synth BUILD=layout``, with the unit borders kept) meets
it with 0.04 ns, on a control path of the Stolt unit.

=================== ======= ========= ====== =========
Instance            Cells   Registers Macros Area
=================== ======= ========= ====== =========
u_acq_writer        77,651  13,907    8      2.034 mm2
u_health_impulse    95,985  19,613    0      1.700 mm2
u_repair            105,960 20,949    7      2.412 mm2
=================== ======= ========= ====== =========

The ratio products are kept in carry-save form and the limits are added in
two halves, the squares are formed from byte products over two stages, and the
repair finds its neighbours by a tree search. In the whole-design runs the
products of the linear interpolation, each formed in one stage, were late by
up to 1.9 ns, and the square inputs from the pacing queue by up to 0.9 ns.
Every product of the repair now spans two register stages, and each CORDIC
step has its own stage.
