==========================================
Steering, Stolt and per-job constants
==========================================

1. Design
=========

Three units turn the transforms of the FFT engine into a steered f-k
migration. The steering unit ``rdg_steer`` sits in front of the FFT lanes in
passes 1, 2 and 4 and rotates every element by a phase from one NCO. In pass
1 it turns the odd half-grid of the source spectrum by half a bin. In pass 2
it applies the per-channel delay of the steered transmission, the centring of
the time origin and the time offset. In pass 4 it halves every element. The
Stolt interpolator ``rdg_stolt`` sits between the
input aligner and the FFT lanes in pass 3. It maps every output bin of a kx
column to its source frequency, interpolates the column, weights the result by
the obliquity factor and removes the centring phase (section 2.4). The sign
stage ``rdg_stolt_sign`` follows the FFT output buffer in pass 3. The per-job
constant datapath ``rdg_job_const`` derives every constant of these units at
job start. It evaluates the cosine and sine of the angle on its own
multiplier and borrows the reciprocal
of Stolt lane 0, which is idle at that time.

Every value in this document is a two's complement or unsigned integer. A
value ``v`` with ``f`` fractional bits stands for ``v / 2^f``. Two operators
are used throughout. The rounding shift
``rnd(v, k) = floor((v + 2^(k-1)) / 2^k)`` for ``k >= 1`` rounds half up. The
saturation
``sat16(v)`` clamps ``v`` to ``[-32768, 32767]``. ``v >> k`` is
``floor(v / 2^k)`` for signed and unsigned values alike, and ``mod`` is the
non-negative remainder.

2. Geometry
===========

2.1 Conventions
---------------

The array has 64 elements at ``x_e = e * p`` (``e = 0..63``). A plane wave is
transmitted at angle ``theta`` (positive towards increasing ``e``). Time zero
is the moment at which the wave front passes the first element to fire, the
reference element ``e_ref = 0`` for ``theta >= 0`` and ``e_ref = 63`` for
``theta < 0``, at ``x_ref = e_ref * p``. A scatterer at ``(x_s, z)`` returns
its echo to element ``e`` at

``t_e = (z cos(theta) + (x_s - x_ref) sin(theta) + sqrt((x_e - x_s)^2 + z^2)) / c``.

The DDC mixes by ``fs/4`` and decimates by four, so the record is complex
baseband at ``fb = fs/4``. Every FFT is forward ``e^(-j 2 pi k n / N)`` and
inverse ``e^(+j 2 pi k n / N)``.

The source spectrum is sampled on a grid of ``2N`` bins of spacing
``fb / (2N)``. Bin ``j`` of this grid (``j = -N..N-1``) is the baseband
frequency ``j fb / (2N)``, and its absolute frequency in units of the grid
spacing is

``F2(j) = N * DEMOD / 8192 + j``.

Line ``c`` of pass 2 (``c = 0..B-1``) carries bin ``j(c) = BAND_LO + 2 c``
for ``c < B/2`` and ``j(c) = BAND_LO + 2 (c - B/2) + 1`` otherwise. The output
bins of pass 3 lie on the grid of ``N`` bins of spacing ``fb / N``. Output
position ``k`` (``k = 0..N-1``) is baseband bin ``k - N/2`` of that grid, and
its absolute frequency in units of ``fb / N`` is

``F(k) = F_base + k`` with ``F_base = N * DEMOD / 16384 - N/2``,

so that ``F2(2 k - N) = 2 F(k)``.

The lateral transform has 128 points over the 64 elements and 64 zeros. Line
``q`` of pass 3 (position ``q`` of pass 4) is the kx index in FFT order,
``m = q`` for ``q < 64`` and ``m = q - 128`` otherwise, with ``kx = m / (128
p)``. An advance of ``d`` output samples multiplies the spectrum at 2N-grid
bin ``j`` by ``e^(+j 2 pi F2(j) d / (2N))``, because the record is
demodulated. Every rotation in this document is a multiplication by
``e^(+j 2 pi phi)`` with ``phi`` in turns.


2.2 Steered plane-wave model
----------------------------

Pass 2 advances channel ``e`` by ``(x_e - x_ref) sin(theta) / c``. The echo
time then depends only on ``u = x_e - x_s``:

``t'(u) = (z cos(theta) - u sin(theta) + sqrt(u^2 + z^2)) / c``.

With the temporal wavenumber ``kt = f / c``, the stationary phase of the
lateral transform of this echo at ``kx`` lies at
``u / sqrt(u^2 + z^2) = sin(theta) - kx / kt``, and the record spectrum is that
of a point at ``(x_s, z)`` seen at the axial wavenumber

``kz = kt cos(theta) + sqrt(kt^2 - (kx - kt sin(theta))^2)``.

This is the single-scattering model of the steered plane wave, and it holds
for every element and depth. Solving for ``kt`` gives the source wavenumber of
every image wavenumber,

``kt = (kz^2 + kx^2) / (2 (kz cos(theta) + kx sin(theta)))``.

A bin is propagating when the root is real and ``kz - kt cos(theta) >= 0``,
which holds on the branch where ``kt`` rises with ``kz``. The other bins are
evanescent and are output as zero. The Jacobian of the change of variable,
``dkt / dkz = (kz - kt cos(theta)) / (kz cos(theta) + kx sin(theta))``, weights
every propagating bin. The mapping places a scatterer at its true lateral
position, so pass 4 applies no lateral shift.

2.3 Stolt mapping
-----------------

The image is wanted on the depth axis ``z = n c / (2 fb)``, which is the
inverse axial FFT grid of output bin ``k`` with ``kz = 2 F(k) fb / (N c)``.
With ``kx = m / (128 p)`` and ``rho = p fb / c``, the pitch in baseband
samples, the mapping of section 2.2 in units of ``fb / N`` is

``F_src = (F_out^2 + K^2) / (F_out cos(theta) + K sin(theta))`` with
``F_out = F(k)`` and ``K = m N / (256 rho)``.

The bin is propagating when ``F_out > 0``, the denominator is positive and
``2 F_out - F_src cos(theta) >= 0``. The obliquity weight is

``w = (2 F_out - F_src cos(theta)) / (F_out cos(theta) + K sin(theta))``,

which is ``dF_src / dF_out``. At ``theta = 0`` and ``m = 0``, ``F_src =
F_out`` and ``w = 1``.

The numerator minus ``F_out`` times the denominator is a quadratic in
``F_out`` with a negative discriminant, so ``F_src >= F_out`` for every
``F_out > 0``. ``F_src`` is convex in ``F_out`` where the denominator is
positive, so it rises on the propagating bins, and the evanescent bins are
the falling branch below its minimum. On the propagating bins ``0 <= w <=
1 / cos(theta)``, the bound being reached at ``m = 0``. The source therefore
advances by at most the number of bins in the following table per output bin,
which is at most 2.31 rows of the 2N grid. The first propagating bin of a
column can map anywhere in the band.

========= ============================
Angle     Largest source advance
========= ============================
0         1.000 bins per output bin
10        1.015
20        1.064
30        1.155
========= ============================

The float model ``dv/py/stolt_float.py --check`` migrates 16 single point
targets at random quarter columns from 16 to 48.75 for each of the angles 0,
+-10, +-20 and +-30 degrees, for linear and sinc interpolation, with
``L = 128`` and a band of -96..95 and with ``L = 512`` and a band of
-512..511, 384 images in all. With this mapping every peak lands within one
pixel of its true position. The largest error of the peak pixel is 1.00 pixel
(at 30 degrees with ``L = 512``) and the largest error of a parabola fitted
through the peak is 0.86 pixel.

The image after the inverse axial FFT of pass 3 is demodulated by
``kz0 = 2 f0 / c`` when every depth sample ``n`` is multiplied by ``(-1)^n``,
which the sign stage does (section 7).

2.4 Time origin
---------------

Pass 2 advances every echo by ``L/2`` output samples, half the record, and
the Stolt interpolator multiplies each output by ``e^(-j 2 pi F_src L / (2N))``
at the fractional source frequency, which removes that advance exactly. With
the time origin at the record centre and the source spectrum on the 2N grid,
no echo of the record turns the spectrum by more than a quarter turn per
source bin (section 11).

Pass 2 also advances every echo by ``TIME_OFFSET * 2^-6`` output samples,
which is not removed. The offset compensates the group delay of the DDC
filter and any transmit delay, so a scatterer is imaged at its true depth.
The DDC forms output ``m`` from the input samples ``z[4 m + 3 - k]`` (AFE
ingest and DDC arithmetic, section 7.1), so its symmetric 32-tap filter,
centred at ``k = 15.5``, delays every echo by 12.5 input samples, which are
3.125 output samples. ``TIME_OFFSET = 200`` removes this delay.


3. Registers
============

The registers that the constants read have the encodings listed in the
following table. Both are RW, 16 bits in ``[15:0]``, and their reset values
describe a 0.3 mm array sampled at 20 MHz.

============ ====== ============================================= ===========
Register     Offset Encoding                                      Reset value
============ ====== ============================================= ===========
ARRAY_PITCH  0x064  element pitch ``p`` in units of 2^-24 m         5033
ADC_RATE     0x068  ADC sample rate ``fs`` in units of 2^10 Hz      19531
============ ====== ============================================= ===========

With these encodings ``rho = ARRAY_PITCH * ADC_RATE / (SOUND_SPEED * 2^16)``.
The constants are exact to the formats of section 8 for ``1/4 <= rho < 4``.
Outside that range the image is wrong but the passes end normally. The
descriptor checks of the sequencer already limit the angle to 30 degrees,
the sound speed to 1000..2000 m/s and DEMOD to 1..32767, and the arithmetic
relies on these limits.

4. Phase, sine and cosine
=========================

4.1 Phase
---------

Phases are unsigned 32-bit fractions of a turn. Every phase sum is taken
``mod 2^32``. Over the longest line (1,024 positions) the truncation of an
increment to 32 bits moves a phase by less than ``2^-22`` turn.


4.2 Sine and cosine
-------------------

``rdg_sincos`` returns ``(C, S)``, approximately ``2^18 (cos, sin)`` of a
32-bit phase ``P``, as 20-bit signed values. It reads a table of 256 entries
that samples the first quadrant at the midpoints of its segments,

``T[i] = round(2^20 K sin(2 pi (i + 1/2) / 1024))`` for ``i = 0..255``,

with ``K = 1 - (pi / 1024)^2 / 4``, as unsigned 20-bit values (``T[0] =
3217``, ``T[255] = 1048569``). The cosine of midpoint ``i`` is
``T[255 - i]``. The table is generated by ``scripts/gen_sincos_rom.py`` into
``rtl/steer/rdg_sincos_rom.sv``. The result is the first-order expansion
about the midpoint of the segment. The gain ``K`` lowers every entry by half
the largest second-order term, which halves that error across a segment.

1. Quadrant ``h = P[31:30]``, segment ``i = P[29:22]`` and residual
   ``r = P[21:6] - 2^15`` (signed, in units of 2^-26 turn from the midpoint).
2. The midpoint pair ``(C0, S0)``, with 20 fractional bits, is
   ``(T[255-i], T[i])`` for ``h = 0``, ``(-T[i], T[255-i])`` for ``h = 1``,
   ``(-T[255-i], -T[i])`` for ``h = 2`` and ``(T[i], -T[255-i])`` for
   ``h = 3``.
3. The residual angle is ``e = rnd(r * 25736, 14)`` in units of 2^-24 rad
   (``25736 = round(2 pi 2^12)``, ``|e| <= 51472``).
4. ``S = rnd(S0 2^24 + e C0, 26)`` and ``C = rnd(C0 2^24 - e S0, 26)``.

Over all 2^26 values of ``P[31:6]`` the largest error of ``C`` or ``S``
against ``2^18 (cos, sin)(2 pi P[31:6] / 2^26)`` is 1.2358 LSB, and the
largest error within each of the 256 segments of a quadrant lies between
0.995 and 1.236 LSB. The dropped bits ``P[5:0]`` add at most 0.025 LSB, so
the error against ``2^18 (cos, sin)(2 pi P / 2^32)`` is below 1.27 LSB for
every ``P``. ``python3 scripts/gen_sincos_rom.py --check`` computes these
figures, and test ``steer_sincos_segments`` of ``make test`` checks the bound
at both ends and the middle of every segment of every quadrant.

The generator is a pipeline of seven register stages, all enabled by
``i_en``. The result of a phase is at ``o_cos`` and ``o_sin`` after the
seventh enabled clock edge, counting the edge that samples the phase.


5. Rotator
==========

``rdg_rotator`` multiplies an element ``x`` (``cplx16_t``) by ``(C + jS) /
2^18`` with a shift ``h`` of 0 or 1 and saturates:

``y.re = sat16(rnd(x.re C - x.im S, 18 + h))``,
``y.im = sat16(rnd(x.re S + x.im C, 18 + h))``.

Each component changed by ``sat16`` counts one saturation event.


6. Steering unit
================

6.1 NCO
-------

The NCO keeps one phase accumulator and one increment for each of the 16
lines in flight and delivers one phase per lane per element. For global line
``l = 16 strip + line`` and position ``q`` the phase is

``phi(l, q) = start(l) + q inc(l) mod 2^32``.

The ramps of passes 1 and 2 are listed in the following table, with the
constants of section 8. ``H(l)`` is 1 for the lines of the odd half-grid and
0 otherwise. Pass 4 rotates by a constant (section 6.4) and uses no phase.

==== ====================================================== ================================================ ===
Pass ``start(l)``                                           ``inc(l)``                                       h
==== ====================================================== ================================================ ===
1    0                                                      ``P1_INC``                                       1
2    ``P2_START0 + l P2_START_STEP + H(l) P2_START_JUMP``   ``P2_INC0 + l P2_INC_STEP + H(l) P2_INC_JUMP``   0
==== ====================================================== ================================================ ===

The NCO computes these phases incrementally, which is exact because all terms
are integers ``mod 2^32``. The column h is the rotator shift of section 5.

6.2 Pass 1
----------

Line ``l`` is channel ``l mod 64`` of half-grid ``l div 64``, and position
``n`` is record sample ``n``. Lines of half-grid 0 (strips 0 to 3) are
rotated by ``(C, S) = (2^18, 0)``, so ``y = rnd(x, 1)`` per component. Lines
of half-grid 1 (strips 4 to 7, ``H(l) = 1``) are rotated by
``sincos(n P1_INC)``, so ``y`` is ``x e^(-j pi n / N) / 2``. Both use
``h = 1`` and neither can saturate.

Every pass-1 line is therefore scaled by 1/2, which the exponent bookkeeping
does not see (pass 1 starts from exponent 0) and the reference model must
apply.

6.3 Pass 2
----------

Line ``c`` (``l`` of section 6.1) holds 2N-grid bin ``j(c)`` and position
``x`` is channel ``x`` for ``x < 64``. Element ``(c, x)`` is rotated by
``sincos(phi(c, x))`` with ``h = 0``, and ``H(c) = 1`` for ``c >= B/2``, which
are the strips from ``P2_HALF_STRIPS`` on. For ``x < 64`` the phase equals

``F2(j(c)) (L/2 + TIME_OFFSET / 64 + (x - e_ref) rho sin(theta)) / (2N)`` turns,

the advance of channel ``x`` by its steering delay (section 2.2), by the
centring and by the time offset (section 2.4), at the absolute frequency of
bin ``j(c)``. Positions 64 to 127 are aperture padding. They are rotated like
the others and stay zero. Pass-1 lines leave the FFT output buffer filled to
15 bits and the input alignment and channel repair do not enlarge them, so
the rotation cannot saturate. No exponent changes.

6.4 Pass 4
----------

Every element is rotated by ``(C, S) = (2^18, 0)`` with ``h = 1``, so
``y = rnd(x, 1)`` per component, which cannot saturate. The mapping of
section 2.3 needs no lateral correction, and the halving is kept so that the
scale of the image stays that of the other passes. It scales every image by
1/2, which the exponent bookkeeping does not see and the reference model must
apply.

6.5 Ports
---------

``rdg_steer`` has the ports in the following table. The element stream
follows the engine's conventions. The configuration inputs are stable from
``i_start`` to ``o_done``.

=================== ======= ============== =================================================
Port                Dir     Width          Meaning
=================== ======= ============== =================================================
i_clk, i_rst_n      in      1              Clock, synchronous active-low reset
i_start             in      1              Pass start pulse
i_pass              in      pass_e         PASS_AXIAL, PASS_LATERAL or PASS_INV_LAT
i_const             in      job_const_t    Per-job constants (section 8)
i_flush             in      1              Clears all control state in one cycle
o_done              out     1              One-cycle pulse when the last element has left
i_valid, o_ready    in, out 1              Input handshake
i_data              in      NUM_LANES x 32 One ``cplx16_t`` per lane
i_strip, i_line     in      6, 4           Strip and lane-0 line of the beat
i_pos, i_last       in      10, 1          Position and last beat of the strip
o_valid, i_ready    out, in 1              Output handshake, same fields as the input
o_sat_inc           out     4              Saturations of the beat taken one cycle earlier
=================== ======= ============== =================================================

The unit computes 1 element per lane per cycle. An element accepted at the
input is offered at the output 16 cycles later when nothing stalls. The NCO
sets up its lane bases in the eight cycles after ``i_start``, so the first
input beat is accepted in the ninth cycle. The pass ends after strip 7 in
pass 1, strip ``2 P2_HALF_STRIPS - 1`` in pass 2 and strip ``N/16 - 1`` in
pass 4.


7. Stolt interpolator
=====================

7.1 Mapping
-----------

The interpolator reads the source spectrum on the 2N grid of the band window.
Row ``r`` (``0 <= r <= B - 1``) of a column is 2N-grid bin ``BAND_LO + r``,
which is M2 row ``r / 2`` for even ``r`` and M2 row ``B / 2 + (r - 1) / 2``
for odd ``r``. A row outside ``0..B-1`` reads as 0. ``B = BAND_HI - BAND_LO +
1`` and ``D = N + BAND_LO`` are taken from the constants as ``D = (ROW_LO +
N/2) mod 2^11`` and ``B - 1 = (ROW_HI - ROW_LO) mod 2^11``, which hold even
where ``ROW_HI`` itself does not fit its field.

For output position ``k`` of line ``q`` (kx index ``m``), with the constants
``CO``, ``SQ`` and ``BQ`` of section 8:

1. ``Fo = F_BASE + 256 k`` (8 fractional bits, signed, ``|Fo| < 2^20``).
2. ``NUM = 256 Fo^2 + m^2 BQ`` (24 fractional bits, unsigned, below 2^47).
3. ``DEN = Fo CO + m SQ`` (32 fractional bits, signed, ``|DEN| < 2^46``).
4. When ``DEN > 0`` and ``NUM < 32 DEN``, ``Fs = floor(2^20 NUM / DEN)``, the
   exact quotient, which has 12 fractional bits and is below 2^25.
   Otherwise ``Fs = 2^25 - 1``. ``Fs`` is the absolute source frequency in
   units of ``fb / N``.
5. ``WN = 2^29 Fo - CO (Fs + 1)`` (36 fractional bits, signed), which is
   ``2 F_out - F_src cos(theta)`` with ``F_src`` taken at the top of the
   interval that ``Fs`` truncates.
6. ``js = 2 Fs + 1 - 32 F_BASE - 4096 D``, the source position in rows with
   12 fractional bits, ``r0 = js >> 12`` and ``mu = js mod 4096``. The added
   unit places the source half a unit of ``Fs`` above the truncated quotient,
   so the truncation of step 4 leaves no bias in the source frequency.
7. The bin is propagating when ``Fo > 0``, ``DEN > 0`` and ``WN >= 0``, and
   valid when it is propagating and ``0 <= r0 <= B - 1``. Any other bin is
   evanescent or outside the band window. An invalid bin is output as 0 and
   counts no saturation.

A bin with ``Fs = 2^25 - 1`` is never propagating, because ``Fo < CO / 16``
within the limits of section 3, which makes ``WN`` negative. ``WN`` is
negative for every bin with ``Fo <= 0`` as well, because ``CO (Fs + 1) > 0``.

The exact quotient ``2^20 NUM / DEN`` lies below ``Fs + 1``, so ``WN >= 0``
proves that the exact quotient rises with ``k`` at that bin. The quotient is
convex in ``Fo`` while ``DEN > 0``, so it keeps rising, and along a
column the propagating bins have non-decreasing ``Fs`` and ``r0``. ``r0``
advances by at most 3 rows from one propagating bin to the next at angles up
to 30 degrees, and every valid bin satisfies ``r0 >= 2 k - D - 1``. A bin
at which the exact ``2 F_out - F_src cos(theta)`` is positive but below
``2^-12`` can be taken as evanescent.

7.2 Obliquity weight
--------------------

The reciprocal ``rdg_recip`` takes a mantissa ``M`` with ``2^24 <= M < 2^25``
and returns the exact quotient ``Y = floor(2^49 / M)``, so ``2^24 < Y <=
2^25``. For a valid bin, ``e`` is the index of the leading one of ``DEN``, and
``DEN`` and ``WN`` are normalized by the same shift,

``M = DEN << (24 - e)`` and ``WS = WN << (24 - e)`` for ``e <= 24``,
``M = DEN >> (e - 24)`` and ``WS = WN >> (e - 24)`` otherwise.

The weight is

``W = (WS * Y) >> 36``,

which is ``w`` with 17 fractional bits. For a valid bin ``0 <= WS < 2^30``,
and ``W`` is at most about ``2^17 / cos(theta)`` and below 151,400 at 30
degrees.

7.3 Interpolation weights
-------------------------

Each valid bin is interpolated from the rows around ``r0`` with weights
``h`` of 14 fractional bits. With linear interpolation (SINC is 0, or the
build has ``SINC_EN = 0``) the weights are

``h(r0) = 4 (4096 - mu)`` and ``h(r0 + 1) = 4 mu``.

With the six-tap windowed sinc the weights of rows ``r0 - 2 + t`` (``t =
0..5``) come from the table ``H[p][t]`` (``p = 0..127``) in
``rtl/stolt/rdg_sinc_rom.sv``. With ``p8 = mu >> 4``, the weight of tap ``t``
is ``H[p8][t]`` for ``p8 < 128`` and ``H[255 - p8][5 - t]`` otherwise. The
table is generated by ``scripts/gen_sinc_table.py``. Row ``p`` samples the
Kaiser-windowed sinc

``h(d) = sinc(d) I0(5 sqrt(1 - (d/3)^2)) / I0(5)``

at the tap distances ``d = t - 2 - f`` from the fractional position ``f =
(p + 1/2) / 256``, scales the row to a sum of 1, rounds each weight to
nearest at 14 fractional bits and adds the rounding remainder to the weight
of largest magnitude, so every row sums to exactly 16384. The largest sum of
weight magnitudes in a row is 24078.

7.4 Interpolation and output
----------------------------

For a valid bin, per component:

1. ``S = sum(h(r) x(r))`` over the rows of the weights, where ``x(r)`` is row
   ``r`` of the column (0 outside the band window). ``S`` is exact and fits
   31 bits.
2. ``u = rnd(S W, 32)``, which is ``w`` times the interpolated sample, halved.
   The factor 1/2 leaves room for the rotation that follows. ``|u| <= 18925``
   with linear interpolation and ``|u| <= 27813`` with the sinc. With linear
   interpolation ``u`` equals ``rnd((4096 x(r0) + (x(r0 + 1) - x(r0)) mu) W,
   30)``.
3. The centring phase is ``Pr = -((2 Fs + 1) * RSTEP) * 2^8 mod 2^32`` with
   ``RSTEP = L / (2N)`` in 11 fractional bits (section 8). It is the phase of
   the advance of ``L / 2`` samples at the absolute source frequency
   ``Fs + 2^-13`` of step 6 of section 7.1, the frequency at which pass 2
   applied it.
4. The output is the rotation of ``u`` by ``sincos(Pr)`` with ``h = 0``
   (section 5), which saturates and counts. Linear interpolation never
   saturates. The sinc can, for a column near full scale whose samples
   alternate with the signs of the weights.

7.5 Column buffer and order
---------------------------

Each lane holds its ``I = 16 / NUM_LANES`` source columns in four one-port
banks of 64-bit words. Word ``w`` of slot ``s`` holds rows ``2 w`` (low half)
and ``2 w + 1`` (high half) and sits in bank ``(w + s) mod 4`` at address
``s N_max / 4 + (w >> 2)``. An input beat at position ``i`` fills word ``i``
of its slot, row ``2 i`` from ``data[lane][0]`` and row ``2 i + 1`` from
``data[lane][1]``. The beats of a strip arrive position-major and slot-minor,
positions ``0`` to ``B/2 - 1``, so successive beats go to different banks,
and any four consecutive rows of a slot lie in at most three words in three
different banks. A bank holds ``I N_max / 4`` words, 1,024 in both the default
and the layout build, and maps to one 1024 x 64 one-port macro, so the default
build uses 16 macros and the layout build 8.

A bank takes one read or one write per cycle. Reads have the port, and every
beat waits in a four-entry queue of its bank until a cycle in which the bank
is not read. The load stops while the queue of the next beat's bank is full
in any lane. Each lane reports its front, the oldest beat that it has not yet
written (or the next beat of the load when its queues are empty), through a
register.

Every slot keeps a window of the rows around its current source position in
registers, six rows for the sinc and two for linear interpolation. A valid bin
reads only the rows that its window lacks, at most three when ``r0`` advanced
by up to three rows, from the banks. With the sinc, the first valid
bin of a column and a bin whose ``r0`` advanced by five rows or more reload
the window. A reload reads the six rows over two cycles and holds the mapping
stages for one cycle, while the later stages go on. Invalid bins read
nothing.

Two rules keep one buffer enough.

* A beat of strip ``g + 1`` at position ``i`` is accepted only when the
  interpolation of strip ``g`` has passed output position ``k`` with ``i + D/2
  + 2 < k``, or has issued all its reads. Every later read of strip ``g`` is
  at a row of at least ``2 k - D - 3``.
* A valid bin of strip ``g`` and slot ``s`` is read only when the front of
  every lane has passed the beat that holds the highest row that it reads
  (row ``min(r0 + 3, B - 1)`` for the sinc, ``min(r0 + 1, B - 1)`` for linear
  interpolation). An invalid bin reads nothing and never waits, so a column
  whose bins are all invalid (an entirely evanescent column, or one pushed off
  the band window) streams zeros at once and never holds back the load.

Because invalid bins never wait, the interpolation can finish strips, and
even the whole pass, before they are loaded. A beat of a strip whose reads
have all been issued is accepted as soon as its bank's queue has room, and the
pass ends only when the last output has left and the last input beat has been
written into its bank.

Assertions check that ``r0`` never decreases along a column for propagating
bins, that no read falls below the row bound of the first rule, and that the
load never overtakes a read. The unit computes one output per lane per cycle.
An output position is offered at the output 65 cycles after it is issued when
nothing stalls. A shared reciprocal request returns its result 27 cycles
later. The load of strip ``g + 1`` trails the interpolation of strip ``g``,
so the strips overlap. Without stalls a pass at ``N = 1024`` over the full
grid (``B = 2048``) takes 34,135 cycles with linear interpolation at 20
degrees and 35,015 with the sinc at 30 degrees for its 32,768 output beats
(tests ``stolt_full_size`` and ``stolt_sinc_full_size`` of ``make test``). At
``N = 512`` and ``B = 768`` at 20 degrees with the sinc a pass takes 16,527
cycles for its 16,384 output beats (test ``stolt_budget_pass``).

7.6 Ports
---------

``rdg_stolt`` has the parameters ``NUM_LANES``, ``FFT_MAX_LOG2`` and
``SINC_EN`` and the ports in the following table, with the element stream
and per-pass control of the engine.

=================== ======= ================== =========================================================
Port                Dir     Width              Meaning
=================== ======= ================== =========================================================
i_clk, i_rst_n      in      1                  Clock, synchronous active-low reset
i_start             in      1                  Pass start pulse
i_const             in      job_const_t        Per-job constants (section 8)
i_sinc              in      1                  SINC of the job, taken at ``i_start``, ignored where SINC_EN is 0
i_flush             in      1                  Clears all control state in one cycle
o_done              out     1                  One-cycle pulse when both streams are complete
i_valid, o_ready    in, out 1                  Input element stream (M2 column pairs)
i_data              in      NUM_LANES x 2 x 32 ``data[lane][0]`` row ``2 i``, ``[1]`` row ``2 i + 1``
i_strip ... i_last  in                         As the engine stream, ``i_pos`` is ``i``
o_valid, i_ready    out, in 1                  Output element stream to the FFT lanes
o_data ... o_last   out                        As the engine stream, positions ``0..N-1``
o_sat_inc           out     4                  Saturated components in this cycle
i_share_valid       in      1                  Shared reciprocal request (idle only)
i_share_mant        in      25                 ``M``, ``2^24 <= M < 2^25``
o_share_valid       out     1                  Result valid, a fixed latency later
o_share_recip       out     26                 ``Y = floor(2^49 / M)``
=================== ======= ================== =========================================================

7.7 Sign stage
--------------

``rdg_stolt_sign`` follows the FFT output buffer in pass 3. When ``i_en`` is 1
it replaces every element at an odd position ``n`` by ``sat16(-x)`` per
component and counts a saturation for each ``-32768``. When ``i_en`` is 0 it
passes elements unchanged. It has one register stage and the element stream
ports of the engine, with ``o_sat_inc`` (4 bits).

8. Per-job constants
====================

8.1 Results
-----------

``rdg_job_const`` produces the structure ``rdg_stolt_pkg::job_const_t`` with
the fields in the following table.

================ ====== ======== ===============================================
Field            Bits   Frac     Value
================ ====== ======== ===============================================
p1_inc           32     32       ``-1 / (2N) mod 1`` turns
p2_start0        32     32       ``g2 D0 mod 1``
p2_start_step    32     32       ``D0 / N mod 1``
p2_start_jump    32     32       ``(1 - B) D0 / (2N) mod 1``
p2_inc0          32     32       ``g2 d mod 1``
p2_inc_step      32     32       ``d / N mod 1``
p2_inc_jump      32     32       ``(1 - B) d / (2N) mod 1``
p2_half_strips   7      0        ``B / 32``
co               25     24       ``cos(theta)``
sq               37     32       ``N sin(theta) / (256 rho)`` (signed)
bq               33     24       ``(N / (256 rho))^2``
f_base           22     8        ``F_base`` (signed)
row_lo, row_hi   11     0        ``BAND_LO + N/2``, ``BAND_HI + N/2`` (signed)
rstep            12     11       ``L / (2N)``
log2_n           4      0        ``n``, ``N = 2^n``
================ ====== ======== ===============================================

Here ``d = rho sin(theta)`` is the steering delay between adjacent elements in
output samples, ``D0 = L/2 + TIME_OFFSET / 64 - e_ref d`` is the advance of
element 0 (``e_ref`` being 0 or 63), ``g2 = F2(BAND_LO) / (2N) = DEMOD / 16384
+ BAND_LO / (2N)`` and ``B = BAND_HI - BAND_LO + 1`` is the width of the band
window. With these values the pass-2 ramp of section 6.1 is exactly the phase
of section 6.3, to the truncation of each constant to 32 bits.

8.2 Steps
---------

The datapath has one signed 48 x 28-bit multiplier, an adder and the shared
reciprocal (section 7.2). The helper ``rcp(x)`` normalizes an unsigned
``x > 0`` with leading one at bit ``e``: ``M = x << (24 - e)`` for
``e <= 24`` and ``M = x >> (e - 24)`` otherwise, and returns
``Y = floor(2^49 / M)`` and ``e``, so that ``1/x`` is about ``Y 2^-(25+e)``.
The steps run in the order of the following table, one at a time.
``N = 2^n`` with ``n = max(6, ceil(log2(L)))``.

==== ======================================================== =========================
Step Operation                                                Meaning
==== ======================================================== =========================
1    ``W = ANGLE * ANGLE``                                    exact
2    ``H = C3 - ((W * C4) >> 33)``
3    ``H = C2 - ((W * H) >> 31)``
4    ``H = C1 - ((W * H) >> 30)``
5    ``CS = 2^26 - ((W * H) >> 47)``                          cos, 26 frac bits
6    ``H = T3 - ((W * T4) >> 33)``
7    ``H = T2 - ((W * H) >> 32)``
8    ``H = T1 - ((W * H) >> 31)``
9    ``H = T0 - ((W * H) >> 29)``
10   ``SN = (H * ANGLE) >> 32``                               sin, 26 frac bits
11   ``PR = ARRAY_PITCH * ADC_RATE``                          unsigned, 32 bits
12   ``(YC, eC) = rcp(SOUND_SPEED)``                          ``1/c``
13   ``RHO = (PR * YC) >> (9 + eC)``                          ``rho``, 32 frac bits
14   ``D = (RHO * SN) >> 24``                                 ``d``, 34 frac bits
15   ``D0 = L 2^33 + TIME_OFFSET 2^28 - XREF * D``            ``D0``, 34 frac bits
16   ``p2_inc0 = (FB * D) >> (n + 16) mod 2^32``
17   ``p2_start0 = (FB * D0) >> (n + 16) mod 2^32``
18   ``p2_inc_jump = (BM * D) >> (n + 3) mod 2^32``
19   ``p2_start_jump = (BM * D0) >> (n + 3) mod 2^32``
20   ``(YR, eR) = rcp(RHO)``                                  ``1 / rho``
21   ``bq = (YR * YR) >> (2 eR - 2n - 22)``
22   ``sq = (YR * SN) >> (eR - n - 5)``
23   ``p2_inc_step = D >> (n + 2) mod 2^32``,                 exact
     ``p2_start_step = D0 >> (n + 2) mod 2^32``
24   ``p1_inc = 2^32 - 2^(31 - n)``,                          exact
     ``p2_half_strips = (BAND_HI - BAND_LO + 1) >> 5``
25   ``GD = 2 DEMOD - 16384``,                                exact
     ``f_base = (GD << n) >> 7``
26   ``row_lo = BAND_LO + 2^(n-1)``,                          exact
     ``row_hi = BAND_HI + 2^(n-1)``
27   ``rstep = L << (10 - n)``,                               exact
     ``co = CS >> 2``
==== ======================================================== =========================

Steps 1 to 10 evaluate the Taylor series of ``cos(theta)`` to the term in
``theta^8`` and of ``sin(theta)`` to the term in ``theta^9`` by Horner's rule in
``W``, with ``theta = kappa ANGLE`` and ``kappa = 2 pi / 65536``. The
coefficients are the constants of the following table, each rounded to the
nearest integer. Within the angle limit of 30 degrees the omitted terms are
below ``2^-31``, and the truncations keep ``CS`` and ``SN`` within 2 LSB of
``2^26 cos(theta)`` and ``2^26 sin(theta)``.

========== ============================================= ===================
Constant   Definition                                    Value
========== ============================================= ===================
``C1``     ``kappa^2 / 2 * 2^73``                        43,406,979,202,188
``C2``     ``kappa^4 / 24 * 2^103``                      35,700,809,414,326
``C3``     ``kappa^6 / 720 * 2^134``                     23,490,191,047,872
``C4``     ``kappa^8 / 40320 * 2^167``                   33,119,841,849,787
``T0``     ``kappa * 2^58``                              27,633,741,218,861
``T1``     ``kappa^3 / 6 * 2^87``                        22,727,841,162,686
``T2``     ``kappa^5 / 120 * 2^118``                     22,431,480,116,651
``T3``     ``kappa^7 / 5040 * 2^150``                    21,084,746,179,262
``T4``     ``kappa^9 / 362880 * 2^183``                  23,122,011,520,744
========== ============================================= ===================

``FB = (DEMOD << n) + (BAND_LO << 13)`` is ``2^13 F2(BAND_LO)`` and
``BM = BAND_LO - BAND_HI`` is ``1 - B``, both exact and within 28 bits.
``XREF`` is 63 when ``ANGLE < 0`` and 0 otherwise. Every shift is the floor
of section 1. A ``mod 2^32`` takes the low 32 bits of the two's complement
result. In the stated ranges ``eC`` is 9 or 10 and ``eR`` is 30 to 33, so
every shift count is positive (18 to 32 in step 21 and 15 to 22 in step 22).
``bq`` is at most 2^32 and ``|sq|`` at most about 2^35.

The constant ``co`` sets the depth scale of the image, and a small error in
it turns the phase of the deepest echoes of a long record. The cosine and
sine of the angle are therefore resolved to ``2^-26`` here, where the
generator of section 4.2 that the rotators use gives ``2^-18``.

8.3 Ports
---------

``rdg_job_const`` has the ports in the following table. The sequencer pulses
``i_start`` with the descriptor fields and registers stable, waits for
``o_done`` and keeps ``o_const`` stable for the job.

=================== ======= ============== =================================================
Port                Dir     Width          Meaning
=================== ======= ============== =================================================
i_clk, i_rst_n      in      1              Clock, synchronous active-low reset
i_start             in      1              Start pulse, the Stolt unit must be idle
i_flush             in      1              Abandons the computation
i_angle             in      16             Descriptor ANGLE (signed)
i_sound_speed       in      16             Descriptor SOUND_SPEED
i_rec_len           in      11             Descriptor REC_LEN
i_demod             in      16             Descriptor DEMOD
i_band_lo, _hi      in      11, 11         Descriptor BAND_LO, BAND_HI (signed)
i_time_offset       in      16             Descriptor TIME_OFFSET (signed)
i_pitch, i_rate     in      16, 16         ARRAY_PITCH, ADC_RATE
o_busy              out     1              High from ``i_start`` to ``o_done``
o_done              out     1              One-cycle pulse, ``o_const`` valid from then on
o_const             out     job_const_t    Results (section 8.1)
o_rcp_valid         out     1              Request to the Stolt unit's shared port
o_rcp_mant          out     25
i_rcp_valid         in      1
i_rcp_recip         in      26
=================== ======= ============== =================================================

The computation takes 303 cycles, fixed by its step sequence. Each of the 20
multiply steps takes 12 cycles (the issue cycle and 11 digit cycles), and
each of the two reciprocal steps takes 30 cycles (the issue cycle, two
request registers and the 27 cycles of the shared reciprocal of the idle Stolt
unit). Two cycles of start and setup and one finish cycle complete the count.
The assertion ``a_const_cycles`` of ``rdg_job_const`` checks the bound in
every simulation that computes constants, and test ``steer_job_const_random``
of ``make test`` measures 303 cycles as the longest of its 200 jobs.

9. Implementation
=================

Every product wider than about 16 x 16 bits is built by ``rdg_mac``, which
forms narrow partial products in one register stage, reduces them with an
addend to two carry-save vectors in the next and propagates the carry over
one further stage per chunk of about 20 bits. The sine and cosine generator
uses one such multiply-add for each output. The divider and the
reciprocal resolve one digit per stage. The NCO splits its 32-bit sums into
two halves, which the line queue and the free-running set-up registers allow.
Its lane bases keep the carry of the low half apart and add it at the next
step or when the base is read. The steering unit registers the sine and
cosine after the half-grid select, one stage before the rotators. None of
this changes the arithmetic of sections 4 to 8.

Synthesis at the slow corner gives the figures in the following table. Each
unit was synthesized alone by ``make synth`` with ``SYNTH_TOP`` set to it,
empty ``SYNTH_PARAMS`` and a file list of the common, macro and unit lists
(the Stolt list for the constants). Slack is the layout estimate of
synthesis at 12.5 ns. The generator and rotator rows are the instances inside
``rdg_steer``, each with its multiply-adds.

======================== ======= ========= ========================================
Module                   Cells   Slack     Worst path
======================== ======= ========= ========================================
rdg_steer, 4 lanes       96,687  +0.64 ns  output FIFO count to ``o_ready``
rdg_sincos, one          7,708             (9,877 with the 1,025-entry table)
rdg_rotator, one         8,836
rdg_nco                  12,307  +0.15 ns  ``i_en`` to an increment register
rdg_job_const            10,019  +0.07 ns  step register to the reciprocal exponent
                                           register
======================== ======= ========= ========================================

The Stolt interpolator instantiates the same generator and rotator in each
lane, so four more of each are part of ``rdg_stolt``. It was synthesized by
``make synth`` with ``SYNTH_TOP=rdg_stolt`` or ``SYNTH_TOP=rdg_stolt_lane``, the
parameter defaults and a file list of ``rtl/rdg_pkg.sv`` and the common and
Stolt lists, and for the layout build with ``BUILD=layout`` and
``SYNTH_PARAMS="NUM_LANES=2 FFT_MAX_LOG2=9"``. The following table gives its
figures, with the slack of the layout estimate. The area includes the 16
one-port macros of the default build and the 8 of the layout build.

======================== ======= ========== ========= ========================================
Module                   Cells   Area       Slack     Worst path
======================== ======= ========== ========= ========================================
rdg_stolt, 4 lanes       488,186 11.08 mm2  +0.02 ns  load position register to a load queue
                                                      word
rdg_stolt, 2 lanes       258,290 5.79 mm2   +0.04 ns  ``i_ready`` to ``o_sat_inc``
rdg_stolt_lane, one      116,062 2.71 mm2   -0.04 ns  ``i_sinc`` to ``o_need_pos_pre``
======================== ======= ========== ========= ========================================

The worst paths of the lane alone and of the two-lane unit run from port to
port, so they take the port delays of the constraints. Inside ``rdg_stolt``
and the whole design both ends are registers and the paths meet the clock. Before the column buffer moved to one-port
banks, ``rdg_stolt`` took 13.82 mm2 (374,546 cells, 32 two-port macros) in
the default build and 7.19 mm2 (204,433 cells) in the layout build. The load
queues add about 10,000 cells to each build.

The lanes carry no value that is the same in every lane. The terms ``Fo^2``
and ``Fo CO``, and ``2^29 Fo - CO`` at the stage of the slope, are formed once
from the position in the control pipeline and handed to every lane. The
divider and the reciprocal of ``DEN`` run side by side, and ``WN`` is shifted
by the leading one of ``DEN`` before it meets ``Y``, so the weight product is
31 by 26 bits. The pair sums and ``S`` are carried in 31 bits.

10. Saturation
==============

The steering unit counts the components saturated by its rotator into
CNT_STEER_SAT. The Stolt interpolator and the sign stage count theirs into
CNT_STOLT_SAT. No other step of these units can overflow.

11. Interpolation with a full-length record
===========================================

An echo at sample ``n0`` of the record turns the phase of its spectrum by
``360 n0 / N`` degrees per bin of the N grid. Linear interpolation between two
bins follows a turn of up to about 90 degrees with a loss of a few dB, and it
fails near 180 degrees, where two bins of opposite phase cancel. With ``L = N
= 512`` an echo at sample 384 turns by 270 degrees per bin, which the
interpolation takes as -90 degrees with the wrong sense, so the echo is both
attenuated and misplaced.

The design samples the source spectrum on the 2N grid and centres the time
origin (section 2.4). The source spectrum then turns by at most ``90 L / N``
degrees per source bin, a quarter turn for a record that fills its transform.
The centring advance is free in the pass-2 ramp, and its removal costs one
sine and cosine and one rotation per lane in the Stolt interpolator.

12. Limitations
===============

* The steering advance is circular over the ``N`` samples of an image
  column. The first ``63 rho |sin(theta)| + TIME_OFFSET / 64`` samples of the
  farthest channel (about 35 at 30 degrees for a 0.3 mm pitch at 5 MHz
  baseband with the FIR delay removed) reappear at the bottom of the image,
  where they overlay the deepest echoes when ``L = N``. Blanking these
  samples, or a record with ``L <= N - 40``, avoids it. The centring advance
  wraps nothing, because the Stolt rotation removes it in the spectrum.
