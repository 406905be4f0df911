==============================
FFT engine arithmetic
==============================

1. Design
=========

The FFT engine transforms the lines of one pass in ``NUM_LANES`` radix-2²
single-path delay-feedback (SDF) lanes in decimation-in-frequency form. Each
lane carries ``I = 16 / NUM_LANES`` lines of a strip interleaved, so every
delay line is ``I`` times the single-line length. All lanes, the twiddle
generators and the output buffers advance together on one step signal. The
datapath inside the lanes is 18 bits per component (``cplx18_t``). Elements
enter and leave as 16-bit components (``cplx16_t``) on the element stream.

A transform of ``N = 2^n`` points (``6 <= n <= FFT_MAX_LOG2``) enters the
pipeline at stage ``t0 = FFT_MAX_LOG2 - n``, so a smaller size skips the
leading stages and has a shorter fill. Natural order goes in, bit-reversed
order comes out of the last stage, and the output buffer of each lane restores
natural order, normalizes each line to a block exponent and writes that
exponent into an on-chip table. In pass 1 only the ``B / 2`` bins of the
band window leave each line, where ``B`` is the width of the band window on the
2N grid. The aligner ``rdg_fft_align`` sits at the tiled DMA's output in the
next pass and shifts every element to the common exponent of its pass. In pass
3 it takes two elements per lane and cycle, one from each half-grid of the
source spectrum.

Sections 2 to 8 give the arithmetic of one line, and section 9 lists the
ports of both modules. Lines map to lanes and slots as on the element stream
of the engine units.

2. Number formats
=================

Every value is a two's complement integer. Two operators are used throughout.
The rounding shift ``rnd(v, k)`` divides ``v`` by ``2^k`` (``k >= 0``) and
rounds to the nearest integer, and a tie goes to the even neighbour
(convergent rounding). With ``q = floor(v / 2^k)`` and the remainder
``ρ = v - q * 2^k``, the result for ``k >= 1`` is

* ``q + 1`` if ``ρ > 2^(k-1)``, or if ``ρ = 2^(k-1)`` and ``q`` is odd, and
* ``q`` otherwise,

and ``rnd(v, 0) = v``. In bits, with the arithmetic shift ``v >>> k``, the
guard bit ``g`` (bit ``k - 1`` of ``v``), the sticky bit ``t`` (the OR of bits
``0 .. k-2`` of ``v``, 0 for ``k = 1``) and the lowest kept bit ``l`` (bit
``k`` of ``v``), the rule is

``rnd(v, k) = (v >>> k) + (g AND (t OR l))``.

For example ``rnd(5, 1) = 2``, ``rnd(7, 1) = 4``, ``rnd(-5, 1) = -2`` and
``rnd(-7, 1) = -4``. The error of ``rnd`` is at most half a unit of the result
and has a mean of zero, where rounding half up adds a quarter of a unit to
every one-bit shift on average. That bias does not cancel in the DC bin of a
transform and grows through the stages, so no right shift in the FFT lanes
or the aligner rounds half up.

The saturation ``satW(v)`` clamps ``v`` to ``[-2^(W-1), 2^(W-1) - 1]``. A
component whose value is changed by a saturation counts as one saturation
event (section 7). Saturation always follows rounding.

The following table lists every right shift of the datapath. All of them use
``rnd``, and every left shift is exact.

============================== ============ ================= ===============
Shift                          Section      Bits ``k``        Rounding
============================== ============ ================= ===============
Butterfly stage shift          3.1          ``σs`` (0 or 1)   ``rnd``
Twiddle product                3.2          16                ``rnd``
Normalization, passes 1 to 3   6.1          1 to 3            ``rnd``
Alignment to ``OUT_EXP``       6.3          ``d >= 1``        ``rnd``
Input alignment                8            1 to 16           ``rnd``
============================== ============ ================= ===============

The input components (16 bits) are sign-extended to 18 bits. Each line carries
a block exponent ``E``, so that a component ``v`` stands for ``v * 2^E``.
Elements of a pass enter the engine at the common exponent ``A`` of that pass
(``A = 0`` in pass 1, section 8).

3. Stage arithmetic
===================

3.1 Butterflies
---------------

An ``N``-point line ``x[0 .. N-1]`` passes ``n`` radix-2 stages
``s = 0 .. n-1``, counted from the first stage that the transform uses. Stage
``s`` has ``r = n - s`` and span ``h = 2^(r-1)``. For every pair of indices
``i0 = b + j`` and ``i1 = b + j + h`` (``b`` a multiple of ``2h``,
``0 <= j < h``):

* ``a = x[i0]`` and ``c = x[i1]``.
* If ``r`` is odd and ``s > 0`` (the second stage of a radix-2² pair) and bit
  ``r`` of ``i1`` is 1, then ``c`` is replaced by ``-j * c`` (forward) or
  ``+j * c`` (inverse). This is exact: ``-j * (p + jq) = q - jp``.
* ``x[i0] = sat18(rnd(a + c, σs))`` and ``x[i1] = sat18(rnd(a - c, σs))``,
  applied to the real and imaginary parts separately, where ``σs`` is bit
  ``s`` of the pass schedule (section 5).

The sums are formed exactly (19 bits plus sign is enough), and only the
rounded result is saturated. When ``n`` is odd the first stage (``s = 0``,
``r = n``) is a plain radix-2 butterfly, since bit ``n`` of an index below
``N`` is always 0.

3.2 Twiddle multiplication
--------------------------

After every stage whose ``r`` is odd and at least 3, every element ``x[i]`` is
multiplied by a twiddle factor. With ``n3 = i mod 2^(r-1)``, ``k1`` = bit ``r``
of ``i`` and ``k2`` = bit ``r-1`` of ``i``, the factor is
``W_1024^e`` with

``e = n3 * (k1 + 2 * k2) * 2^(9 - r)``,

where ``W_1024 = exp(-2πj / 1024)``. The exponent ``e`` lies in
``[0, 768)``. It is independent of ``FFT_MAX_LOG2``, so both builds compute
identical results. The factor is taken from the table of section 4 as
``w = wr + j * wi`` and the element is replaced by

``re = sat18(rnd(x.re * wr - x.im * wi, 16))``

``im = sat18(rnd(x.re * wi + x.im * wr, 16))``

with both products and their sum formed exactly.

No multiplier follows the stage with ``r = 1``, and none is needed after the
stage with ``r = 2`` because all its factors would be 1.

3.3 Output order
----------------

After the last stage, ``x[i]`` holds frequency bin ``rev_n(i)``, where
``rev_n`` reverses the ``n`` low bits of its argument. The transform is
unnormalized in both directions. Without shifts, the forward transform is
``X[k] = Σ x[m] W_N^(mk)`` and the inverse is ``Σ x[m] W_N^(-mk)`` with no
``1 / N``.

4. Twiddle table
================

The table holds 256 entries ``k = 0 .. 255`` for the first quadrant of a
1,024-point circle. Each entry is two unsigned 17-bit values

``C[k] = floor(65536 * cos(2πk / 1024) + 0.5)``

``S[k] = floor(65536 * sin(2πk / 1024) + 0.5)``

so ``C[0] = 65536`` and ``S[0] = 0``. Components of ``w`` are 18-bit signed
values with 16 fractional bits. The table is generated by
``scripts/gen_twiddles.py``, which also checks that no entry lies within
10^-6 of a rounding tie, and is committed as ``rtl/fft/rdg_fft_twiddle_rom.sv``.

For an exponent ``e``, the quadrant ``q = e div 256`` and ``k = e mod 256``
give the forward factor as listed in the following table. The inverse
transform uses the conjugate, so ``wi`` is negated.

=========== ============ ============
``q``       ``wr``       ``wi``
=========== ============ ============
0           ``C[k]``     ``-S[k]``
1           ``-S[k]``    ``-C[k]``
2           ``-C[k]``    ``S[k]``
=========== ============ ============

In the build with ``FFT_MAX_LOG2 = 9`` only even ``e`` occur in the stage of
``r = 9``, and the table is addressed the same way.

5. Schedules
============

The schedule of a pass is the 10-bit register ``FFT_SCHED_Pn`` of that pass.
Bit ``s`` selects a shift of one bit with rounding in stage ``s``, counted
from the first stage that the transform uses, so the same value applies to
every size. Bits ``n`` and above are ignored. ``S`` is the number of set
bits among bits ``0 .. n-1``.

Every right shift that a signal does not need adds rounding noise at a larger
fraction of that signal, and an echo line rarely adds in phase over its whole
length. The defaults therefore leave as many leading stages unshifted as the
signals of each pass allow, as the following table lists.

====== ========== ================= ==========================================
Pass   Default    Unshifted stages  Headroom
====== ========== ================= ==========================================
1      ``0x3E0``  5                 Echo records, saturation counted
2      ``0x3F8``  3                 Any input, at most 92,682
3      ``0x3F8``  3                 Echo frames, saturation counted
4      ``0x3FC``  2                 Any input, at most 92,682
====== ========== ================= ==========================================

An input element of passes 1, 2 and 4 has a magnitude of at most
``32768 * √2 / 2 = 23,170``. In passes 1 and 4 the steering rotation halves
it, and in pass 2 the lines of M1 are filled to 15 bits. An unshifted stage
can at most double the largest magnitude, every shifted stage halves the sum
of two elements, and a twiddle factor has a magnitude within ``1 + 2^-16`` of
1, so each step adds at most about one unit of rounding. Two unshifted stages
therefore keep every component below 92,700, well inside the 18-bit range of
131,071, which covers pass 4. In pass 2 only the 64 channel positions of a
128-point line are nonzero, so the first stage adds a zero to every element
and three unshifted stages reach the same bound.

Passes 1 and 3 trade this bound for precision. A line of ``N`` inputs that
all add in phase at full scale can saturate in them, which a record does for
a strong tone that lasts the whole record. Because the schedule counts stages
from the first stage of the transform, a short transform keeps fewer shifts,
and in pass 1 a speckle record of 64 samples near full scale can also
saturate. The Stolt interpolator halves the input of pass 3 (Steering, Stolt
and per-job constants, section 7.4), and a pass-3 column takes its largest
values for an isolated point target, whose spectrum adds in phase across the
band.
Saturation does not wrap under any schedule (section 7) and is counted in
``CNT_FFT_SAT``, so software that sees the count rise can program ``0x3FC``
into ``FFT_SCHED_P1`` and ``FFT_SCHED_P3`` at the cost of accuracy. With
``0x3FC`` neither pass can overflow for a record or for linear
interpolation.

6. Output buffer
================

6.1 Normalization in passes 1 to 3
----------------------------------

Each lane writes its output into a buffer of ``I * 2^FFT_MAX_LOG2`` words.
While a line is written, the buffer tracks its width ``W``, the largest
``bits(v)`` over both components of every element of the line that is read
out (section 6.2), where ``bits(v)`` is the number of significant bits of
``v`` for ``v >= 0`` and of ``-v - 1`` for ``v < 0`` (0 for 0 and -1). In
passes 2 and 3 every element is read out. In pass 1 the bins outside the band
window are left out of ``W``. The line is read out with the shift
``sh = F - 1 - W``, where the fill width ``F`` is 15 in pass 1 and 16 in
passes 2 and 3. Pass 1 leaves one bit free because the steering rotation at
the input of pass 2 can raise a component by up to √2.

* If ``sh >= 0``: ``y = v * 2^sh``, which always fits in ``F`` bits.
* If ``sh < 0``: ``y = sat16(rnd(v, -sh))``.

The exponent of the line is ``E = sat8(A + S - sh)``, where ``A`` is the
common exponent of the pass. ``sh`` lies in ``[F - 18, F - 1]``, so a line of
zeros leaves with ``sh = F - 1``.

6.2 Output order and the band window
------------------------------------

In passes 1 to 3 a strip leaves in the order of the element stream (position
major, slot minor). In passes 2 and 3 a line leaves all ``N`` positions, and
position ``p`` holds bin ``p``.

In pass 1 a line leaves only the ``B / 2`` bins of the band window, with
``B = BAND_HI - BAND_LO + 1`` on the 2N grid. Position ``c`` (0 to
``B / 2 - 1``) holds bin ``(BAND_LO / 2 + c) mod N`` of the N-point
transform, so a line leaves in increasing frequency. The same positions are
read out of half-grid-0 and half-grid-1 lines, because the half-bin rotation
of the half-grid-1 input is applied before the engine. The descriptor checks
keep the window inside ``-N / 2 <= BAND_LO / 2`` and
``BAND_LO / 2 + B / 2 <= N / 2``, so the positions never wrap. The engine
takes ``BAND_LO`` and ``B`` on ``i_band_lo`` and ``i_band_bins`` and ignores
them in passes 2 to 4.

The buffer is single. Frame ``f`` (one strip, ``I`` lines) is read in output
order while frame ``f + 1`` is written, word for word, into the addresses
just read. For the address map, pass 1 counts ``N`` output positions ``q``
per line, where ``q`` holds bin ``(q + N/2) mod N``, and reads only
``q = q0 + c`` with ``q0 = BAND_LO / 2 + N / 2``. A position outside the
window is never read and is free as soon as the frame is written. The write
address of beat ``k = I * j + slot`` of a frame is ``slot + I * g(j)``, where
``g`` starts as the identity and after every frame becomes ``g(π(j))`` with
``π(j) = rev_n(j) xor o`` and ``o`` = 1 in pass 1 and 0 otherwise. Every
``g`` has the form ``R(j) xor X``, where ``R`` is the identity or ``rev_n``
and ``X`` a constant. The state therefore toggles ``R`` and updates ``X``
once per frame, and no address table is needed. A frame is read only when
all of it is written, because its normalization depends on every element
that is read out.

6.3 Pass 4
----------

Pass 4 aligns every row to the programmed absolute exponent ``OUT_EXP``
instead of normalizing it. With ``d = OUT_EXP - (A + S)``, every component
becomes

* ``y = sat16(rnd(v, d))`` for ``d >= 0``, and
* ``y = sat16(v * 2^(-d))`` for ``d < 0``.

Every row leaves at the exponent ``OUT_EXP``. Saturations here are counted
separately (``CNT_ALIGN_SAT``), and pass 4 writes no line exponents.

In pass 4 the buffer holds two frames of 128-point rows at once, one in each
bank of section 11, and releases the rows of a strip one row per lane. With
``G = 4 / NUM_LANES``, beat ``i`` of a strip has ``u = i mod G``,
``p = (i div G) mod 128`` and ``g = i div (128 * G)``. It carries slot
``g * G + u`` at position ``p`` on every lane, so lane ``l`` carries row
``(g * G + u) * NUM_LANES + l``. The following table gives the rows of each
beat for both builds. ``o_line`` is the row of lane 0 and ``o_pos`` is ``p``.

=========== ======================================= ==================================
NUM_LANES   Beat ``i`` of the strip                 Rows on lanes 0 to NUM_LANES-1
=========== ======================================= ==================================
4           ``i = 128 g + p``, ``g = 0 .. 3``       ``4g``, ``4g+1``, ``4g+2``, ``4g+3``
2           ``i = 256 g + 2p + u``, ``u = 0, 1``    ``4g + 2u``, ``4g + 2u + 1``
=========== ======================================= ==================================

With two lanes, four consecutive rows are complete every two cycles. Pass 4
requires ``N <= 2^(FFT_MAX_LOG2 - 1)``, which the lateral size of 128 meets.

7. Saturation counts
====================

Every saturated component counts one event, so an element with both parts
clipped counts two. The engine reports the events of a cycle on two outputs,
as the following table lists. Only elements of the current pass count,
never the contents of the pipeline before its first element or after its last.

===================== ===========================================================
Output                Events
===================== ===========================================================
``o_sat_count``       Butterfly sums and differences, twiddle products, and the
                      rounding of a normalization right shift in passes 1 to 3.
                      Added to ``CNT_FFT_SAT``.
``o_align_sat_count`` Pass-4 alignment to ``OUT_EXP``. Added to
                      ``CNT_ALIGN_SAT``.
===================== ===========================================================

The input alignment of section 8 cannot saturate.

8. Exponent tables and input alignment
======================================

The aligner holds two tables of ``2 * N_max`` exponents (``exp_t``,
``N_max = 2^LOG2_N_MAX``), each in two banks of ``N_max`` entries. At every
``i_start`` the tables swap roles. The table written in the previous pass
becomes the read table, and the other table is written in the new pass. While a
pass runs, the engine writes the exponent of each output line at the global
line index ``l = strip * 16 + line``. With ``H = i_lines / 2`` (64 in passes
1 and 3, ``B / 2`` in pass 2), line ``l`` is stored in bank ``b = (l >= H)``
at address ``l - b * H``. The aligner tracks the largest exponent written
(``o_pass_exp_max``). The engine writes the 16 exponents of a strip on 16
consecutive cycles once the strip is complete, in increasing line order, and
all of them before ``o_done``.

At the start of pass 2, 3 or 4 the largest exponent of the previous pass
becomes the common exponent ``A`` (``o_align_exp``). In pass 1, ``A = 0`` and
no element is shifted. Each lane carries two elements per beat, of which
element 1 is used in pass 3 only. Element ``k`` at position ``p`` of a beat
is aligned with the exponent ``T`` of its source line, as the following table
lists. ``H`` is the half line count of the current pass in pass 2.

====== =========================================== ===========================
Pass   Element 0                                   Element 1
====== =========================================== ===========================
1      not shifted                                 not shifted
2      line ``64 h + p`` (bank ``h``, address      not shifted
       ``p``) for ``p < 64``, with ``h = 1`` when
       the strip's first line ``16 * strip`` is
       at least ``H``, and not shifted for
       ``p >= 64``
3      line ``p`` (bank 0, address ``p``)          line ``B / 2 + p`` (bank
                                                   1, address ``p``)
4      line ``p`` (bank ``p >= 64``, address       not shifted
       ``p mod 64``)
====== =========================================== ===========================

A shifted component becomes ``y = rnd(v, min(A - T, 16))``, and an element
that is not shifted passes unchanged. A shift of 16 or more gives 0, and a
rounding shift of at least one bit cannot leave the 16-bit range, so the
aligner never saturates. Every lane of a beat uses the same two exponents,
because the lanes' lines share the position in passes 3 and 4 and, in pass
2, the strip.

9. Ports
========

9.1 Engine
----------

The engine ``rdg_fft_engine`` has the parameters ``NUM_LANES`` (4) and
``FFT_MAX_LOG2`` (10) and the ports in the following table. The configuration
inputs must be stable from ``i_start`` until ``o_done``.

===================== ===== ============ ===============================================
Port                  Dir   Width        Description
===================== ===== ============ ===============================================
i_clk                 in    1            Clock
i_rst_n               in    1            Synchronous reset, active low
i_start               in    1            Pass start pulse
i_flush               in    1            Clears all control state in one cycle
i_pass                in    pass_e       Pass of the run
i_log2_n              in    4            ``n``, from 6 to ``FFT_MAX_LOG2``
i_inverse             in    1            Inverse transform
i_sched               in    10           Schedule of the pass (section 5)
i_out_exp             in    exp_t        ``OUT_EXP``, used in pass 4
i_align_exp           in    exp_t        Common exponent ``A`` of the pass
i_lines               in    12           Lines of the pass, a multiple of 16 up to
                                         ``2 N_max``
i_band_lo             in    11           ``BAND_LO``, signed, used in pass 1
i_band_bins           in    12           ``B``, used in pass 1
o_done                out   1            Pulse after the last beat of the pass has left
i_valid               in    1            Input beat valid
o_ready               out   1            Input beat accepted when both are high
i_data                in    L x cplx16_t One element per lane
i_strip               in    7            Strip of the beat (assertion only)
i_line                in    4            Line of lane 0 (assertion only)
i_pos                 in    10           Position of the beat (assertion only)
i_last                in    1            Last beat of the strip (assertion only)
o_valid               out   1            Output beat valid
i_ready               in    1            Output beat taken when both are high
o_data                out   L x cplx16_t One element per lane
o_strip               out   7            Strip of the beat
o_line                out   4            Line of lane 0
o_pos                 out   10           Position of the beat
o_last                out   1            Last beat of the strip
o_exp_valid           out   1            Line exponent write, no ready
o_exp_line            out   11           Global line index of the write
o_exp                 out   exp_t        Line exponent
o_sat_count           out   8            FFT saturation events in the cycle
o_align_sat_count     out   4            Pass-4 alignment saturation events
===================== ===== ============ ===============================================

9.2 Aligner
-----------

The aligner ``rdg_fft_align`` has the parameter ``NUM_LANES`` and the ports
in the following table. An element pair (``cplx16_pair_t``) holds element 0
in index 0.

===================== ===== ============ ===============================================
Port                  Dir   Width        Description
===================== ===== ============ ===============================================
i_clk                 in    1            Clock
i_rst_n               in    1            Synchronous reset, active low
i_start               in    1            Pass start pulse, swaps the tables
i_flush               in    1            Clears all control state in one cycle
i_pass                in    pass_e       Pass of the run
i_lines               in    12           Lines of the pass, stable from ``i_start``
i_valid, o_ready      in,   1            Element stream in (from the tiled DMA)
                      out
i_data                in    L x pair     Two elements per lane
i_strip ... i_last    in    stream       Sideband of the beat
o_valid, i_ready      out,  1            Element stream out
                      in
o_data                out   L x pair     Two elements per lane
o_strip ... o_last    out   stream       Sideband of the beat
i_exp_valid           in    1            Line exponent write from the engine
i_exp_line            in    11           Global line index
i_exp                 in    exp_t        Line exponent
o_align_exp           out   exp_t        Common exponent ``A`` of the pass
o_pass_exp_max        out   exp_t        Largest exponent written in the current pass
===================== ===== ============ ===============================================

The aligner passes the sideband fields through unchanged.

10. Timing
==========

Both modules take and deliver one beat per cycle when neither side stalls.
``o_ready`` and ``o_valid`` depend on registers and ``i_rst_n`` only and are
low while ``i_rst_n`` is low.

Inside the engine the stage control, the lanes and the output buffer take the
reset from a register, one cycle after ``i_rst_n``. The engine holds
``o_ready``, ``o_valid``, ``o_done`` and ``o_exp_valid`` low and the
saturation counts at zero until both resets are released, and no step takes
place in that time. An ``i_start`` in the first cycle after ``i_rst_n`` is
sampled high is taken, because the start and settings registers take
``i_rst_n`` directly and the pass begins one cycle later.

The engine takes the settings and starts the pass one cycle after
``i_start``. Input beats enter a FIFO of two beats, so ``o_ready`` does not
wait for the lanes. Inside the engine one step advances every lane, stage and
twiddle generator together. A step takes place when the FIFO holds a beat and
the output buffer can take the lane output, and after the last input beat
whenever the output buffer can take the lane output, until the pipeline is
empty. The lane latency in steps from the input register to the output buffer
is

``Λ(n) = 1 + I * (N - 1) + 2 * n + 4 * floor((n - 1) / 2)``

which is the SDF delay ``I * (N - 1)``, two registers per butterfly (sums,
then rounding and saturation) and four per twiddle multiplier (partial
products of at most 10 x 10 bits, products, complex sums, then rounding and
saturation). The multiplier forms the complex product of ``x = a + jb`` and
``w = c + jd`` from three exact real products, ``k1 = c (a + b)``, ``k2 = a
(d - c)`` and ``k3 = b (c + d)``, as ``k1 - k3`` and ``k1 + k2``, which equal
the sums of section 3.2. The butterfly before registers ``a + b`` with its
output, and the lane registers ``c + d`` and ``d - c`` with the factor. Each
complex sum is formed in two parts split at bit
16, a 21-bit sum of the bits above and an 18-bit sum of the fraction bits, so
no carry crosses the split before the rounding register. A strip is read only
when all of it is written, and the next strip is written behind the read, so
the lanes wait about two cycles at each strip boundary. Without stalls, the
first beat of a pass leaves the engine ``Λ(n) + I * N + 7`` cycles after the
first beat enters.

The following table lists the cycles measured from the first input beat to
``o_done`` for the pass sizes of the throughput case (64 channels of 512
samples, a band window of ``B = 768`` bins) with four lanes and no stalls. In
pass 1 the 16,384 input beats give 12,288 output beats. The figures are
printed by the tests named in the table, which ``make test`` runs.

====== ======= ======= ============== ============== ========== ===============================
Pass   N       Lines   Input beats    First output   Done       Test
====== ======= ======= ============== ============== ========== ===============================
1      512     128     16,384         4,134          20,014     ``fft_cycles_pass1``
2      128     768     24,576         1,054          25,725     ``fft_cycles_pass2``
3      512     128     16,384         4,134          20,533     ``fft_cycles_pass3``
4      128     512     16,384         1,054          17,470     ``fft_cycles_pass4``
====== ======= ======= ============== ============== ========== ===============================

``i_flush`` returns both modules to idle in one cycle. It does not clear the
RAM contents, which are never read before they are written in a pass.

11. RAMs
========

Every array of the engine and the aligner sits behind the RAM wrappers
``rdg_ram_1p`` and ``rdg_ram_2p``. A delay line of more than 1,024 bits
(32 steps and more) is one-port, with two 36-bit words per 72-bit row, and
takes one access every other cycle from each side. It is built from macros
with the wrapper's ``SPLIT`` option, which may tile the high and the low part
of a row from separate macro shapes and builds the low part from flip-flops
where they are smaller. A shorter delay line is a two-port flip-flop array.
All lanes step together on one delay address, so the delay lines of 64 steps
and more sit in one RAM per stage in the engine, with the rows of every lane
side by side, and the butterflies hand their rows to it. The output buffer
has two one-port banks that hold the rows of all lanes in the same way. The
following table lists the arrays for the default build (``I = 4``,
``FFT_MAX_LOG2 = 10``) and the macros that the wrapper picks by area.

================================== ======== ================ ====================================
Array                              Wrapper  Words x bits     Macros
================================== ======== ================ ====================================
Delay line, stage 0 (2,048 steps)  1p       1,024 x 288      4 of 1P_1024x64, 1 of 1P_1024x32
Delay line, stage 1 (1,024 steps)  1p       512 x 288        4 of 1P_512x64, 1 of 1P_512x32
Delay line, stage 2 (512 steps)    1p       256 x 288        3 of 1P_256x64, 2 of 1P_256x48
Delay line, stage 3 (256 steps)    1p       128 x 288        3 of 1P_256x64, 2 of 1P_256x48
Delay line, stage 4 (128 steps)    1p       64 x 288         4 of 1P_64x64, 1 of 1P_256x32
Delay line, stage 5 (64 steps)     1p       32 x 288         4 of 1P_64x64, 1 of 1P_256x32
Delay line, stage 6 (32 steps)     1p       16 x 72 a lane   1 of 1P_64x64 a lane, low 8 bits in
                                                             flip-flops
Delay lines, stages 7 to 9         2p       16 to 4 x 36     flip-flops, per lane
Output buffer, two banks           1p       2 x 1,024 x 288  8 of 1P_1024x64, 2 of 1P_1024x32
Exponent tables, four banks        1p       4 x 1,024 x 8    4 of 1P_1024x8 (aligner)
================================== ======== ================ ====================================

The layout build (``I = 8``, ``FFT_MAX_LOG2 = 9``) has delay lines of
``I * 2^(8 - t)`` steps, from 2,048 down to 8, whose shared rows are 144 bits
wide. Its macros are listed in the interface datasheet, section 11.

A one-port delay line of ``D`` steps holds ``D - 4`` words. A word
takes one step in the lower output register of the butterfly, one in a write
register, ``D - 4`` in the RAM, one on the RAM output and one in the register
between the RAM and the adders. Even steps read a row and odd steps write the
row of the two words before, at the same row address, and the RAM output
keeps a row until the next read. A shorter delay line holds ``D - 3`` words in
a two-port array that reads the old word of the address it writes in the same
step, with a register that holds the read word across a stall.

Each output buffer bank holds the addresses with one value of the top address
bit. In pass 4 the two frames sit in the two banks, so a read and a write
never meet in one bank and every read fetches a row. In passes 1 to 3 an even
word is read with its row and the odd word after it comes from the bank
output. A row write that meets a row read waits one cycle in a register, and
the next cycle is always free of reads because the next read is of an odd
word. The cycle counts of section 10 are the same as with two-port arrays.

Each exponent table bank is only written or only read during a pass, so one
port serves. The two-port wrapper gives the old word on a read of the address
written in the same cycle, and the one-port wrapper keeps the word last read
on its output until the next read. Both properties are asserted in the
wrappers or checked by the ``ram_1p_random`` and ``ram_2p_random`` tests.
Those tests use the wrappers without ``SPLIT``, so the split rows are
exercised only by the FFT unit and top-level tests.

12. Synthesis
=============

The engine was synthesized alone at the slow corner with
``make synth SYNTH_TOP=rdg_fft_engine SYNTH_LIST=rtl/fft/fft.f SYNTH_PARAMS=``
(default build, the parameter defaults ``NUM_LANES = 4`` and
``FFT_MAX_LOG2 = 10``) and with ``make synth BUILD=layout
SYNTH_TOP=rdg_fft_engine SYNTH_LIST=rtl/fft/fft.f SYNTH_PARAMS="NUM_LANES=2
FFT_MAX_LOG2=9"``. The aligner was synthesized with ``make synth
SYNTH_TOP=rdg_fft_align SYNTH_LIST=rtl/fft/fft.f SYNTH_PARAMS=NUM_LANES=4``.
The following table gives the results of the current tree. The worst slack
is the one that synthesis reports before any layout repair, with ideal clocks
and wires estimated from fan-out. The layout estimate adds wires, the clock
tree and port buffers. The area includes the SRAM macros.

==================== ================ ================ ============== ====================
Figure               Engine, default  Engine, layout   Aligner        Clock of 12.5 ns
==================== ================ ================ ============== ====================
Cells                228,224          116,586          12,150
Registers            25,618           13,150           2,314
SRAM macros          44               26               4
Area                 8.95 mm2         4.56 mm2         0.40 mm2
Worst slack          -0.20 ns         +1.04 ns         +1.25 ns
Layout estimate      +0.86 ns         +2.10 ns         +0.48 ns       met by all three
==================== ================ ================ ============== ====================

In the default build the worst path before repair, which is also the latest
path of the layout estimate, runs from the size setting of the output buffer
to its in-band flag. In the layout build both lie inside a twiddle multiplier,
from its partial products to a product register. In the aligner the latest
path of the layout estimate runs from the read pointer of the output FIFO to
``o_pos``, and the worst path between registers from an exponent macro to the
stage-2 difference register (+1.74 ns in the estimate). Neither module has
been placed and routed.

The aligner had 10,452 cells, 1,728 registers and a worst slack of -0.30 ns
(+0.46 ns in the layout estimate) while the clamp, the rounding shift and the
rounding add of every lane followed the shift amount register in one cycle
and wrote the output FIFO directly. The clamp now follows the difference
register, and the shift and sticky bit are registered ahead of the rounding
add. The extra stage takes one more FIFO entry (five instead of four) so a
stream of one beat per cycle is not stalled. No result bit changes.

12.1 Area
---------

Before the one-port arrays of section 11, the default build of the engine
took 19.94 mm2 with 120 two-port macros, and the layout build 10.01 mm2. With
the delay lines and output buffers in one-port macros of two-word rows the
default build took 11.63 mm2 (303,234 cells) and the layout build 5.85 mm2
(154,644 cells). The delay lines of 64 and 32 steps were then moved from
flip-flops to one-port macros, the 72-bit rows were split between a 64-bit
and an 8-bit macro shape, and the output buffer lanes were joined into one
RAM per bank. That brought the default build to 9.44 mm2 and the layout build
to 4.79 mm2. The three-product twiddle multipliers then brought them to 9.19
mm2 and 4.66 mm2, and the delay lines shared by the lanes to 8.95 mm2 and
4.56 mm2. One lane of the default build now holds 0.73 mm2 with the delay
lines of stages 6 to 9 (2.01 mm2 with all its delay lines before), the shared
delay lines 3.23 mm2 and the output buffer 2.67 mm2 (3.47 mm2 before). The stage-3
registers of the output buffer load every cycle, because their enable loaded
the read credit path with some 300 register enables.

12.2 Timing changes
-------------------

The changes below removed the worst paths in turn without altering a result
bit or the cycle figures of section 10. Each was followed by the default
``make synth`` command above, and the following table gives its figures. The
first row is the tree with the band read-out, the one-port arrays and a
control register in every butterfly, and it missed the clock on the band
check of the output buffer, which that tree added.

===================================== ============ ============ ========================================
After change                          Estimate     Cells        Latest path of the estimate
===================================== ============ ============ ========================================
Band read-out, one-port arrays,       -1.81 ns     302,565      Write position, through the bit
control register per butterfly                                  reversal and the band compare, to the
                                                                line width registers
In-band flag formed a position ahead  -0.81 ns     302,532      Size setting to the start value of the
                                                                in-band flag
Band window ends set up in the cycle  -0.90 ns     302,933      Size setting, through the schedule
after the start                                                 count, to the pass-4 shift
Pass-4 shift set up in that cycle     -0.59 ns     302,683      ``i_flush`` to the step register
Flush applied at the step's last gate -0.07 ns     302,354      Rotation bit of a butterfly's control
                                                                register to its upper sum register
Lower input rotated by the stage      +0.18 ns     303,234      Output FIFO read pointer to ``o_data``
before
===================================== ============ ============ ========================================

Before these changes the engine missed the clock by 0.39 ns in the default
build, on the rotation control of a stage reaching the butterfly sums of
every lane. The control register is now copied into every butterfly, and the
rotation by -j or +j of the lower input is made by the stage before, from a
rotation flag registered one step ahead, so the control reaches only the
carry inputs of the sums.
