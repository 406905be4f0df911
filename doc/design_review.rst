=====================
Design review record
=====================

1. Method
=========

The architecture plan was reviewed before any design work by reviewers who had
no part in it and who had only the requirements and the plan. They worked
concrete cases through the plan step by step and reported only faults that they
could show with a failing case. A second review of the plan added five cases.
Each finding below gives the case, its severity, the change made and the test
or run that covers it. Where no test exists yet, the row says so.

2. Findings
===========

The following table holds the findings of both reviews.

== ================================================ ======== ================================================ =========================================
#  Failing case                                     Severity Fix                                              Covering test or run
== ================================================ ======== ================================================ =========================================
1  Pairing jobs with the oldest filled slot slips   High     Every acquisition start takes a 16-bit number,   None yet. Planned: top-level pairing
   by one after a dropped acquisition. With two              kept or dropped. Each descriptor names its       test with a two-slot ring, a dropped
   slots and three angles a frame, a dropped A3              number. Older slots are released and counted,    acquisition, a rejected descriptor and an
   lets J3 (+10 degrees) migrate A4 (-10 degrees)            a missing record ends the job with               abort mid-frame.
   and report done. A rejected descriptor or an              ERR_NO_RECORD, and every job uses up its
   abort before pairing shifts pairing the same way.         number (interface 4.2, 6.1).
2  The Stolt mapping sqrt(f^2 + b) is right only at High     Source frequency sqrt(a f^2 + b) with a per-job  Stolt unit tests at a = 1 and a > 1
   0 degrees. At 20 degrees a flat reflector at              a >= 1 and a per-column b (Stolt arithmetic).    (dv/units/stolt). Accuracy at +-20
   30 mm lands about 12 pixels shallow. With the             The window takes up to two samples per output    degrees at the top level: none yet.
   right scale the source advances about 1.06 bins           and the column buffer delivers two words.
   per output, so a one-sample refill falls behind.
3  Frequency kept in FFT order. The pass-1 ramp     High     Pass 1 reads its output buffer with an offset    FFT unit test of the pass-1 offset
   start + k * increment has no jump at k = N/2, so          of N/2, so M1 and M2 hold frequency in           (dv/units/fft). Steered accuracy and
   half the band is steered wrong, and the Stolt             increasing order.                                pass-3 cycle count at the top level:
   columns arrive upper half first and stall the                                                              none yet.
   trailing load by 800 to 1,000 cycles a strip.
4  The status write lies outside every write-guard  High     Each client has its own windows. The status      None yet. Planned: status in every
   window, so it is refused, the guard error's               port's window is the last 32 bytes of the        descriptor; DECERR on a descriptor fetch
   status write is refused again and the job never           running job's descriptor entry. An error on a    and on a status write, each ending within
   ends. A descriptor ring in a DECERR hole loops            status write or a descriptor fetch is final,     the bound without retry.
   the same way.                                             stops the sequencer and is never retried.
5  Pass 1 fills lines to 16 bits and then rotates   High     Pass 1 fills lines to 15 bits only.              FFT unit test of the 15-bit fill and
   them. 32,000 + 20,000j rotated by -32 degrees                                                              steering unit test with a full-scale
   has a real part of 37,736 and clips to 32,767.                                                             tone at a steered angle
                                                                                                              (dv/units/fft, dv/units/steer).
6  Errors on the acquisition writer's own bursts    Medium   The writer owns its responses. Any error marks   Writer unit test with SLVERR on a data
   are not handled. SLVERR on a data burst leaves a          the slot DAMAGED, and a slot becomes FILLED      burst and on the header
   clean header, and a failed header write leaves            only after every response of record and header   (dv/units/acq). Top-level test with a
   an old header. Routing the error into the job             is OKAY. Writer errors never reach a job.        job running: none yet.
   path would fail an unrelated job.
7  Pass-4 rows carry their own exponents and only   Medium   Pass 4 aligns every row to one exponent in an    FFT unit test of the pass-4 alignment
   the compounder aligns them, so without it rows            output stage present in every build. With two    and release order (dv/units/fft).
   are written on scales up to 32 times apart. With          lanes each lane alternates rows z and z + 2.     Accuracy on the build without options:
   two lanes only two rows arrive side by side.                                                               none yet.
8  An angle that is both first and last has         Medium   A first-and-last angle detects directly and      None yet. Planned: a one-angle frame after
   conflicting rules: it adds a stale accumulator            neither reads nor writes the accumulator.        a three-angle frame.
   or never detects.
9  The cycle budget left out a concurrent           High     The budget counts both. The next descriptor is   None yet. Planned: throughput test
   acquisition and undercounted fill and drain. A            fetched and checked during pass 4.               reporting both cases against 90,000
   middle angle with an acquisition running takes                                                             cycles.
   about 88,000 cycles, not 83,000.
10 The layout build is not reduced where the cells  Medium   The layout build is stated as about 150,000      None yet. Planned: synthesis report per
   are: the DDC's 128 multipliers, the corner                cells and 1.4 Mbit of macros, and the corner     unit.
   turns and the per-lane RAM all remain.                    turns may use two-port macros.
11 The SRAM figure counted bits, not macro          Low      Both figures are budgeted. The RAM wrapper       None yet. Planned: synthesis report of
   capacity. 36-bit words waste most of a 64-bit             maps each array and the specification lists      the macros used.
   row, so the full build needs about 2.7 Mbit.              the macros.
12 With L = N = 512 an echo at sample 384 turns     High     Open. The design interpolates between adjacent   Listed as a known issue. No test yet.
   its spectrum by -270 degrees per bin, which               bins of an N-point spectrum (Stolt arithmetic
   interpolation cannot tell from +90 degrees, so            describes the limit). The planned fix is a
   points below mid-depth defocus. Padding to 2N             2N-bin source spectrum from two N-point FFTs,
   breaks the cycle budget.                                  the second rotated by half a bin.
13 Impulses clipped after the decimation filter     High     Impulse detection and replacement move to the    Not built. Channel health is not yet in
   look like echoes: 1% spikes reach 27% of the              ADC samples before DC tracking and the FIR,      the design.
   output windows, and the spike energy hides a              comparing each sample with its neighbours in
   dead channel.                                             time. Channel energy is accumulated after it.
14 A job hangs when the frame strobe stops during   High     Lost sync ends the acquisition in progress at    AFE ingest unit test of lost sync
   its acquisition: the slot stays FILLING and the           once and its slot becomes DAMAGED. A start       (dv/units/ddc). Top-level test of a job
   job waits without bound.                                  pulse during an acquisition ends it the same     waiting on it: none yet.
                                                             way.
15 The B-mode brightness jumps by 6 dB when the     Medium   Pass 4 aligns every angle of every frame to the  FFT unit test of the OUT_EXP alignment
   largest pass-3 component crosses a power of two,          programmed exponent OUT_EXP, with counted        (dv/units/fft).
   because the frame exponent follows the data.              saturation.
16 The sequencer frees a slot that the writer is    Medium   A release of a FILLING slot only sets its        Writer unit test of a release while
   still filling. The writer later sets it FILLED            discard flag. The writer frees the slot after    filling (dv/units/acq).
   behind the ring, and a later acquisition is               its last response, and it never becomes
   dropped with no record queued.                            FILLED.
== ================================================ ======== ================================================ =========================================
