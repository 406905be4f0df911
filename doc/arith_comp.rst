==================================
Compounder and detector arithmetic
==================================

1. Design
=========

The compounder (``rdg_compounder``) takes the pass-4 rows of a job from the
FFT engine and adds them into the coherent sum of its frame. The sum is kept
in memory as the accumulator. On the last angle of a frame the sum is
detected instead of stored. A pipelined CORDIC gives the magnitude of every
pixel, a table gives its logarithm, and a gain and range map it to an 8-bit
B-mode pixel. The sum can also be written as a 16+16-bit complex image. The
rows arrive already aligned to ``OUT_EXP`` by the FFT engine, so every angle
and every frame is on one scale and the compounder shifts nothing on input.

.. code-block:: text

   pass-4 rows --> four-row --> adder --+--> write-back ------------+
                   beats         ^      |                           |
                                 |      +--> CORDIC, log, gain --> pack --> image  --> AW, W
   AR --> read buffer -----------+      +--> shift, saturate ----> pack     buffer     B
   R      (128 beats)                                                       (16 bursts)

The angle's place in its frame selects what the compounder does, as the
following table lists.

================ ================ ================= ==================================
Angle            Accumulator read Accumulator write Images
================ ================ ================= ==================================
First, not last  no               sum = rows        none
Middle           yes              sum + rows        none
Last, not first  yes              no                B-mode and complex from sum + rows
First and last   no               no                B-mode and complex from the rows
================ ================ ================= ==================================

The B-mode image is written when ``BMODE_EN`` is set and the complex image
when ``CPLX_EN`` is set. A last angle with neither has an empty pass 4
(interface datasheet, section 6.6), so the compounder is not started for it
and the accumulator is neither read nor written.

Without the compounder option (``COMPOUND_EN = 0``) the output unit
``rdg_img_out`` takes its place (section 10).

2. Number formats
=================

Every value is a two's complement integer. The rounding shift of ``v`` by
``k`` bits is ``rnd(v, k) = floor((v + 2^(k-1)) / 2^k)`` for ``k >= 1`` and
``rnd(v, 0) = v``. The saturation ``satW(v)`` clamps ``v`` to
``[-2^(W-1), 2^(W-1) - 1]``. ``floor`` of a negative value rounds towards
minus infinity, which is what an arithmetic right shift gives.

3. Input rows
=============

Pass 4 delivers the ``N`` depth rows of the image in strips of 16, each row
with the 128 lateral positions ``x`` in order. The compounder works on
four-row beats. Beat ``k`` (``0 <= k < 32 N``) holds column ``x = k mod 128``
of rows ``4g`` to ``4g + 3`` with ``g = k div 128``. The rows of beat ``k``
are the real and imaginary parts of four pixels, row ``4g + r`` in place
``r``.

With four lanes, beat ``k`` is one engine beat, with lane ``l`` carrying row
``4g + l``. With two lanes, each four-row beat is formed from two engine
beats. The first carries rows ``4g`` and ``4g + 1`` and is held in a register,
the second carries rows ``4g + 2`` and ``4g + 3`` (see the FFT engine
arithmetic, section 6.3). The sideband fields of the stream are checked
against this order by an assertion and are not otherwise used.

4. Accumulation
===============

The accumulator of a frame holds 32+32-bit pixels in the layout of the
interface datasheet (section 7.2), so accumulator beat ``k`` is at
``ACCUM + 32 k`` and holds exactly the pixels of input beat ``k``. Place
``r`` of a beat is bits ``64 r + 31 .. 64 r`` (real part) and
``64 r + 63 .. 64 r + 32`` (imaginary part).

For every component of every pixel the sum is

``s = sat32(a + v)``

where ``v`` is the 16-bit input component and ``a`` is the accumulator
component read from memory, or 0 on a first angle. The first angle therefore
cannot saturate. Every clipped component counts one event in
``CNT_COMP_SAT`` (section 8).

First and middle angles write ``s`` to the address it was read from. A last
angle passes ``s`` to detection and to the complex image.

5. Detection
============

5.1 Magnitude
-------------

The magnitude of a pixel ``(re, im)`` of the sum is computed in the following
steps.

1. ``X = max(|re|, |im|)`` and ``Y = min(|re|, |im|)``, both 32-bit unsigned
   (``|-2^31| = 2^31``). If ``X = 0``, ``X`` is set to 1, so a zero pixel is
   detected as a magnitude of 1.
2. ``z`` is the number of leading zeros of ``X`` as a 32-bit word
   (0 to 31). Both values are shifted left by ``z`` and only their upper 20
   bits are kept, giving ``x0 = floor(X 2^z / 2^12)`` and
   ``y0 = floor(Y 2^z / 2^12)`` with ``2^19 <= x0 < 2^20``. The normalization exponent is ``e = 12 - z``,
   from -19 to 12.
3. Two guard bits are added, so ``x = 4 x0`` and ``y = 4 y0`` as 25-bit
   signed values.
4. Twelve vectoring iterations ``i = 0 .. 11`` follow. If ``y >= 0``, then
   ``x' = x + (y >> i)`` and ``y' = y - (x >> i)``. Otherwise
   ``x' = x - (y >> i)`` and ``y' = y + (x >> i)``. The shift ``>>`` is
   arithmetic (floor) and both updates use the values before the iteration.

The result ``M = x`` after the last iteration is ``K |(re, im)| 2^(2 - e)``
to within the iteration error, where
``K = prod(sqrt(1 + 2^(-2i)), i = 0 .. 11) = 1.6467602``. ``M`` always lies
in ``[2^21, 2^24)``. The gain ``K`` is not divided out. It is removed in the
log domain as a constant (section 5.2), so no multiplier is needed.

5.2 Logarithm
-------------

The detected level is ``D = 256 log2 |(re, im)|`` in fixed point, computed
from ``M`` and ``e``. Let ``q`` be the position of the leading one of ``M``
(21, 22 or 23) and ``j`` the eight bits of ``M`` below it,
``j = floor(M / 2^(q-8)) - 256``. Then

``D = 256 (q - 2 + e) + T[j] - 184``

where ``184 = round(256 log2 K)`` and ``T`` is the log table. ``T`` has 256
entries of nine bits. Entry ``j`` is the fraction of the logarithm at the
middle of its mantissa interval,

``T[j] = floor(256 log2(1 + (2j + 1) / 512) + 0.5)``,

which runs from ``T[0] = 1`` to ``T[255] = 256``. No entry lies within 10^-6
of a rounding tie. The table is generated by ``scripts/gen_log_table.py``,
which also checks the constant 184 in ``rdg_comp_pkg``, and is committed as
``rtl/comp/rdg_log_rom.sv``. ``D`` lies in ``[-184, 8520]``. A magnitude of
``2^n`` gives exactly ``256 n``, and every magnitude of 16 or more gives a
level within 1.5 units (0.035 dB) of ``256 log2`` of the magnitude, which the
unit tests check for every detected pixel.

5.3 Gain and range
------------------

The level is mapped to an 8-bit pixel by two frame registers. ``DET_GAIN`` is
a signed 16-bit offset in the units of ``D`` (1/256 octave, about
0.0235 dB). ``DET_RANGE`` is an unsigned 16-bit slope, the pixel steps per
unit of ``D`` times 2^16, so a display range of ``R`` dB is programmed as
``DET_RANGE = 255 * 2^16 * 6.0206 / (256 R)``. The pixel is

``t = D + DET_GAIN`` (17-bit signed)

``u = floor((t * DET_RANGE + 2^15) / 2^16)``

``pixel = min(max(u, 0), 255)``

The product is formed exactly. A pixel whose ``u`` lies outside 0 to 255 is
clipped and counts one event in ``CNT_DET_SAT``, at either end. The reset
values are listed in the following table. They give a range of 60 dB with a
magnitude of ``2^15`` at pixel 255.

=========== ========= ========== ===================================
Register    Bits      Reset      Meaning
=========== ========= ========== ===================================
DET_GAIN    15:0      0xFAF7     Offset of ``D``, signed (-1289)
DET_RANGE   15:0      0x1996     Slope, pixels per unit times 2^16 (6550)
CPLX_SHIFT  4:0       0          Right shift of the complex image
=========== ========= ========== ===================================

6. Complex image
================

On a last angle with ``CPLX_EN``, each component of the sum becomes

``c = sat16(rnd(s, CPLX_SHIFT))``

with the rounding add formed in 33 bits. Every clipped component counts one
event in ``CNT_DET_SAT``. A first-and-last angle uses its input rows as ``s``.

7. Memory traffic
=================

7.1 Bursts
----------

Every burst is 16 beats (512 bytes) at a 512-byte aligned address, so none
crosses a 4 KiB boundary. The accumulator, B-mode and complex buffers must be
512-byte aligned, which the descriptor checks (4 KiB) already ensure. The
bursts of a pass are listed in the following table for ``N`` rows.

=========== ====== =============================== ============================================
Traffic     ID     Bursts                          Burst ``i`` or order
=========== ====== =============================== ============================================
Accumulator RD 1   ``2 N`` reads (not first)       ``ACCUM + 512 i``, in order
read
Accumulator WR 2   ``2 N`` writes (not last)       ``ACCUM + 512 i``, in order
write
Complex     WR 2   ``N`` (last, ``CPLX_EN``)       row ``z`` at ``CPLX + 512 z``
image
B-mode      WR 2   ``N / 4`` (last, ``BMODE_EN``)  rows ``4g`` to ``4g + 3`` at ``BMODE + 512 g``
image
=========== ====== =============================== ============================================

On a last angle the write bursts of row group ``g`` are issued in the order:
complex rows ``4g``, ``4g + 1``, ``4g + 2``, ``4g + 3``, then the B-mode
burst of the group. Groups follow in increasing ``g``. Beat ``b`` of the
complex burst of row ``z`` holds pixels ``x = 8b`` to ``8b + 7``, pixel ``x``
in bits ``32 (x mod 8) + 31 .. 32 (x mod 8)`` with the real part low. Beat
``4r + b`` of the B-mode burst of group ``g`` holds pixels ``x = 32b`` to
``32b + 31`` of row ``4g + r``, pixel ``x`` in byte ``x mod 32``. Every write
beat has all strobes set.

7.2 Flow
--------

Accumulator reads are issued ahead of the rows. A read burst is issued only
when the read buffer has room for its 16 beats, counting beats still in
flight, because the client has no R ready. The buffer holds 128 beats (eight
bursts), which covers the 32-cycle read latency with room for the manager's
queues. A four-row beat is taken from the engine only when its accumulator
beat is in the buffer.

Write data is collected in an image buffer of 16 burst slots. A row group
(128 beats) on a last angle, or an accumulator burst (16 beats) on a first or
middle angle, is started only when its slots are free, one slot per
accumulator burst and up to five per group. A write address is issued only
for a slot that holds all 16 beats, so the W beats of a burst never wait for
data, and its W beats are sent only after the address is taken. Past the
reservation point nothing stalls, because the adder, detection and packing
are fixed-latency pipelines.

8. Saturation counts
====================

Saturation events are reported per cycle on two outputs, as the following
table lists. Only beats of the current pass count, and every event of a pass
is reported before its ``o_done``.

===================== ===== ======================================================
Output                Width Events
===================== ===== ======================================================
``o_comp_sat_count``  4     Clipped components of the accumulator sum (0 to 8),
                            added to ``CNT_COMP_SAT``
``o_det_sat_count``   4     Clipped pixels (0 to 4) and clipped complex image
                            components (0 to 8) of the cycle, added to
                            ``CNT_DET_SAT``
===================== ===== ======================================================

9. Errors, stop and flush
=========================

An error response (any ``RRESP`` or ``BRESP`` other than OKAY) is reported by
a one-cycle ``o_err`` pulse with the response in ``o_err_resp``. Only the
first error of a pass is reported, a read error taking precedence over a
write error in the same cycle. From the cycle of the pulse on, no new read
or write address is presented and no further rows are taken. ``i_stop`` has
the same effect from the cycle after it is sampled high, for as long as it
stays high.
Addresses already presented stay until they are taken, and the W beats of
every write address taken are sent. ``o_done`` is not given for a pass with
an error.

``i_flush`` clears the stream side in one cycle: the beat counters, the two-lane
holding register, every pipeline valid, the read buffer and the slots that
were not yet issued. Read beats of bursts still in flight are dropped as
they arrive. The unit then waits until every presented address is taken,
every accepted write burst has sent its W beats and every response is back,
and returns to idle. ``o_idle`` is high only in idle. After reset the unit is
idle, presents no address and takes no rows.

10. Output unit without compounding
===================================

``rdg_img_out`` replaces the compounder when ``COMPOUND_EN = 0``. On every
angle with ``CPLX_EN`` it writes the 16+16-bit pass-4 rows unchanged as the
complex image in the format and burst order of section 7.1 (``N`` bursts,
row ``z`` at ``CPLX + 512 z``), through the same image buffer. It reads
nothing, counts no saturation and does not use ``CPLX_SHIFT``. Without
``CPLX_EN`` it takes the rows and writes nothing. Its errors, stop and flush
follow section 9.

11. Ports
=========

11.1 Compounder
---------------

``rdg_compounder`` has the parameter ``NUM_LANES`` (4 or 2) and the ports in
the following table.

===================== ===== ============ =================================================
Port                  Dir   Width        Description
===================== ===== ============ =================================================
i_clk                 in    1            Clock
i_rst_n               in    1            Synchronous reset, active low
i_start               in    1            Pass start pulse, taken in idle
i_flush               in    1            Clears the stream side (section 9)
i_stop                in    1            No new bursts or rows, one cycle after it rises
o_done                out   1            Pulse when every beat is taken and every write
                                         response is back
o_idle                out   1            Idle, nothing outstanding
o_err                 out   1            Pulse on the first error response of the pass
o_err_resp            out   2            Response of that error
i_first_angle         in    1            FIRST of the descriptor
i_last_angle          in    1            LAST of the descriptor
i_bmode_en            in    1            BMODE_EN of the descriptor
i_cplx_en             in    1            CPLX_EN of the descriptor
i_accum_base          in    40           ACCUM buffer
i_bmode_base          in    40           BMODE buffer
i_cplx_base           in    40           CPLX buffer
i_rows                in    11           ``N``, a power of two from 64 to 1024
i_det_gain            in    16           DET_GAIN (frame shadow)
i_det_range           in    16           DET_RANGE (frame shadow)
i_cplx_shift          in    5            CPLX_SHIFT (frame shadow)
i_valid, o_ready,     in,   stream       Pass-4 element stream from the FFT engine
i_data ... i_last     out
o_ar_valid, o_ar,     out,  AXI client   Accumulator reads, ID ``RD_ID_COMP``
i_ar_ready, i_r_valid in
i_r
o_aw_valid ... i_b    out,  AXI client   Accumulator and image writes, ID ``WR_ID_COMP``
                      in
o_comp_sat_count      out   4            Section 8
o_det_sat_count       out   4            Section 8
===================== ===== ============ =================================================

The configuration inputs must be stable from ``i_start`` until ``o_done``.
``o_ready``, ``o_ar_valid``, ``o_aw_valid`` and ``o_w_valid`` depend on
registers only and are low in reset.

11.2 Output unit
----------------

``rdg_img_out`` has the parameter ``NUM_LANES`` and the ports of the
compounder without the read client, the angle flags, ``i_bmode_en``, the
accumulator and B-mode bases, the detection registers and the saturation
outputs.

12. Timing and RAMs
===================

Both units take one four-row beat per cycle while the memory keeps up. A row
beat and its accumulator beat are registered when taken, the 33-bit sum is
formed in two halves over the next cycle (low 16 bits with their carry, then
the upper half moved by -1, 0 or +1) and saturated in the cycle after. A beat
is therefore written into the image buffer 3 cycles after it is taken on a
first or middle angle. On a last angle the detector adds 22 cycles (16 for
the CORDIC, 6 for the log, gain and range) and the complex path 3 cycles (a
shift by ``CPLX_SHIFT - 1``, an increment and a shift by one, which equals
``rnd`` of section 2, then the saturation), followed by packing. A write
burst can be presented one cycle after its last beat is in the buffer.

The rates measured by the unit tests are listed in the following table, with
a fixed read latency of 32 cycles. Cycles are counted from the first row beat
taken to the last.

===================== ========= ==================== =================== =========================
Test                  Lanes     Angle, rows          Memory ready        Beats in cycles
===================== ========= ==================== =================== =========================
comp_perf_middle      4         middle, 512          100%                16,384 in 16,384
comp_perf_ready80     4         middle, 512          80%                 16,384 in 20,444
comp_l2_perf_middle   2         middle, 256          100%                8,192 in 16,417
===================== ========= ==================== =================== =========================

The first line is checked by the test (at least 0.99 beats per cycle), the
others are reported only. With two lanes the engine delivers a four-row beat
every second cycle.

The units use the RAMs in the following table, all through the wrappers of
``rtl/common``.

=================== ============ ============ =======================================
Array               Words        Bits         Notes
=================== ============ ============ =======================================
Read buffer         128          256          ``rdg_fifo``, compounder only
Image buffer        256          256          ``rdg_ram_2p``, 16 slots of 16 beats
W skid buffer       4            256          ``rdg_fifo``, flip-flops
=================== ============ ============ =======================================

Every multiply spans two register stages. The only multiply is the range
scaling of section 5.3, split into two 17 x 8 partial products that are
registered before their sum.

Synthesis of each unit on its own at the slow corner, with the port delays of
the top level (40% of the period at every input and output), gave the
results in the following table. They were measured with
``make synth SYNTH_TOP=<unit> SYNTH_LIST=rtl/comp/comp_standalone.f
SYNTH_PARAMS=NUM_LANES=<lanes>``. The slack column gives the layout estimate
of the run, and the last column the worst path between registers as
synthesis reports it before any layout repair.

=================== ======= ========== ========== =============== ==================== ==================
Unit                Lanes   Cells      Registers  SRAM macros     Slack (estimate)     Between registers
=================== ======= ========== ========== =============== ==================== ==================
rdg_compounder      4       63,857     12,927     16 (256 x 32)   +0.13 ns             +1.06 ns
rdg_compounder      2       64,309     12,992     16 (256 x 32)   +0.005 ns            +1.08 ns
rdg_img_out         4       15,718     4,095      8 (256 x 32)    +0.38 ns             +3.35 ns
=================== ======= ========== ========== =============== ==================== ==================

The latest path of each estimate starts or ends at a port (``i_valid`` into
the read buffer, or the W skid buffer into ``o_w``), which the 40% port delay
makes longer than it is inside the block, where the engine, the sequencer and
the AXI manager sit behind registers. Between registers the latest paths of
the compounder are the range products of the detector and the CORDIC
iterations, and those of the output unit the writer's burst addresses. Each
detector registers its own copy of the gain and the range, so the range
products start from flip-flops next to them. The writer's burst addresses move
without the flush term, so the flush input no longer reaches the address
registers.

Each CORDIC iteration is one 25-bit addition or subtraction, chosen by the
sign of ``y``, which drives about 50 inputs ahead of the carry chain. A second
adder for the other direction with a late select is folded back into one
adder by synthesis. In the last whole-design run this path (``y_r[8]`` to
``y_r[9]``) was late by 0.91 ns, and it is unchanged.

13. Verification
================

The testbench (``dv/units/comp``) drives the pass-4 stream in the engine's
order with random gaps, and serves the unit from a memory model with random
ready and read latency that can answer one chosen read or write burst with
SLVERR or DECERR. Its reference model (``rdg_comp_model_pkg``) is written
from this document. The log table is computed from its formula, and the
magnitude, level, pixel and complex image follow sections 4 to 6 step by
step. A test is a list of jobs (first, middle, last, or first and last). After
each job the testbench compares the whole accumulator, or the whole B-mode
and complex images, with the model, checks the saturation counts, the exact
number of read and write bursts, that a first-and-last angle touches no
accumulator address, that every write lies in the job's buffers, and that
every detected level is within 1.5 units of the float logarithm. Errors,
stops, flushes and resets are followed by containment as the sequencer does
it (stop and flush, idle, flush again), checks that no burst is presented
after the error or stop, and a clean job, which after a reset starts in the
first cycle out of reset.

The tests are listed in ``dv/units/comp/tests.list`` and run by
``make test``. The following table groups them.

=========================== ================================================================
Tests                       Checks
=========================== ================================================================
comp_single_angle,          One-angle frame, three-angle frame, and a one-angle frame after
comp_three_angles,          a three-angle frame with no accumulator traffic
comp_frame_then_single
comp_cplx_only,             Each image alone, neither image, the black floor, small
comp_bmode_only,            magnitudes, 1,024 rows
comp_no_images,
comp_black_floor,
comp_small_signal,
comp_rows_1024
comp_saturation             Accumulator saturation against a preloaded full-scale
                            accumulator, pixel and complex image saturation
comp_random_latency,        Random latency and ready on every channel, stalls on the
comp_random_frames,         stream
comp_slow_memory
comp_read_*, comp_write_*,  Error responses on accumulator reads and on accumulator and
comp_image_write_decerr     image writes. In comp_read_error_on_write the read error
                            arrives in the cycle a write-back burst would be loaded
comp_stop_mid,              Stop, flush (also a single flush with reads in flight) and
comp_flush_*, comp_reset_*  reset in the middle of a pass, and a start in the first cycle
                            after reset
comp_random_init            Random two-state start
comp_perf_*                 Rates of section 12
comp_l2_*                   The same in the two-lane build
img_out_*                   The output unit with rows, no image, an error, stop, flush,
                            reset, two lanes and a random start
=========================== ================================================================

The testbench also builds and runs under Verilator (``--binary --timing
--assert``). All tests of the list were run once that way by hand with
``--coverage-line``, which no make target does yet. Every line and branch of
the unit's modules was reached except the unreachable ``default`` of the two
state machines and three early ``return`` lines of the saturation and
shift functions of ``rdg_compounder``. Verilator counts those three as not
reached, although each is taken by every sum that does not clip or by every
complex image with ``CPLX_SHIFT = 0``, whose values the tests check.
