=========================
Ridgeline-FKM test plan
=========================

1. Testbench
============

The top-level testbench ``tb_top`` drives ``rdg_top`` through its ports only.
It is written from the interface datasheet and the unit arithmetic documents,
and its expected values come from the transaction-level model in
``dv/model/``, never from the RTL. The components are classes in
``rdg_tb_pkg`` and are listed in the following table.

=================== ==================================================================
Component           Behaviour
=================== ==================================================================
AXI memory model    Sparse byte memory. Random AWREADY, WREADY and ARREADY, random read
                    latency per burst, responses reordered across IDs and kept in order
                    within an ID, W beats accepted ahead of their AW. SLVERR or DECERR
                    by address range, separately for reads and writes. In the
                    throughput mode AWREADY, WREADY and ARREADY are each high with
                    probability 0.8, drawn anew in every cycle. RVALID of the first
                    beat of a burst rises 32 cycles after the edge of its AR
                    handshake, or later when the R channel is busy, and each later
                    beat of the burst is held back for one cycle with probability
                    0.2, so RVALID is high in about 80% of the cycles of a burst.
                    Write responses are not held back, and BVALID rises 32 cycles
                    after the edge of the later of the AW handshake and the last W
                    handshake of the burst. WREADY can be held low for a set number
                    of cycles in every period of a set length. A W beat with an
                    unknown strobe, or an unknown byte under a set strobe, fails the
                    test
APB driver          Setup and access phases with random idle cycles, byte strobes,
                    random PPROT and a check of PSLVERR on every access
AFE driver          Four cycles per sampling instant with the strobe in phase 0. Faults
                    per instant: a short frame (strobe in an earlier phase), a missing
                    strobe, a start pulse in a chosen phase, overrange bits per channel
Scoreboard          Checks every byte written on AXI against the expected image as the
                    write happens, flags writes outside every expected region, and
                    checks that every expected byte was written
Checkers            Concurrent assertions on the AXI and APB ports and on unknown
                    values at the top-level handshakes (section 4)
Watchdog            Fails the test after ``+MAX_CYCLES`` clock cycles (200,000 unless
                    set)
=================== ==================================================================

The testbench builds the default build from ``dv/tb/tb.f``. The file lists
``dv/tb/tb_noopt.f`` and ``dv/tb/tb_layout.f`` define ``RDG_BUILD_NOOPT`` or
``RDG_BUILD_LAYOUT``, which set the parameters of ``rdg_top``, the expected
``BUILD`` value and the build options of the job and migration models, and
read the file list of that build.

A second top, ``tb_model``, runs the migration model alone. It checks the
model against its own definitions (FFT stages against a float DFT, sine and
cosine, per-job constants, detection level) and against the float64 migration
of ``dv/py/stolt_float.py`` (section 3).

Reset is synchronous and shared by the block, the register bus and the memory
model. It lasts 8 cycles unless ``+RESET_CYCLES`` gives another length. The
testbench asserts and releases it right after a clock edge, so the first cycle
out of reset can carry an APB setup phase or an AFE start pulse. A reset in
mid-traffic drops every burst in flight in the memory model and keeps the
memory contents. The testbench relies on no initial value of the design. With
``+random_init`` the runners start every variable of the design and the
testbench from a random two-state value drawn from the seed. The assertions of
the block are on from the first cycle after the reset release.

A test passes when the simulator exits 0, prints ``TEST PASSED`` and prints no
error, fatal or assertion message of the simulator. Every mismatch, failed
assertion and watchdog expiry prints ``TEST FAILED`` and ends in ``$fatal``. A
check that cannot run, such as a missing test input or a record that the model
cannot predict, fails the test.

2. Reference model
==================

The acquisition model runs AFE ingest and the DDC cycle by cycle over the AFE
stream since the last reset: frame alignment, the start rule with its two-cycle
gap, blanking, DC tracking, fs/4 mixing, the 32-tap FIR with rounding and
saturation, and the damage flags. It then maps each record onto the ring with
the slot table rules and the tile format, and predicts the header, the slot
states, the acquisition number, the counters, the per-channel counter window
and the interrupt bits. On the plane-wave case of ``acq_planewave`` the
model's record was compared once with the float DDC of ``dv/py/planewave.py``
and differed by at most 0.7 LSB. That comparison is not part of ``make test``.

With channel health in the build, the health model (``rdg_health_model``)
works inside the acquisition model. It replaces impulses in the corrected
samples of each channel before the FIR, with the rule, edges and blanking of
``doc/arith_health.rst``, counts them per channel, takes the energy of every
channel from the filtered record, finds the median above the floor by sorting,
and marks dead, hot and unusable records. It predicts header words 2 to 71
and 104 of every record that gets a header. The health registers of each
acquisition are those in force at its start, and a test that rewrites them
gives the model the values of each earlier acquisition. In pass 2 the
migration model replaces every channel that is outside ``CH_MASK`` or flagged
in the record by the phase-step estimates of ``doc/arith_health.rst``
section 9, after the input alignment. Without channel health the model writes 0 into
the health words and zeroes the channels outside ``CH_MASK``.

The job model follows the job through the descriptor checks, pairing with
the slot table of the acquisition model, the frame rules and the four passes,
and predicts M1, M2 and M3 in the tile format, the accumulator, the B-mode and
complex images, the status word, the saturation counters and the slot states.
It computes every table from its formula (twiddles, quarter-wave sine, log
table) and never reads a generated ROM. Every right shift of the FFT engine
and the aligner (butterfly, twiddle product, normalization, input alignment
and the pass-4 alignment to ``OUT_EXP``) rounds half to even, and the shifts
of the other units round half up, as their documents state. Without the
compounder each angle with ``CPLX_EN`` writes its pass-4 rows unchanged as
its complex image. The slot table carries the discard flag: a slot released
while FILLING stays FILLING, becomes FREE at its outcome, and counts only a
damaged outcome. The scoreboard accepts a queue of
values per address, so scratch A holds M1 and then M3, and an accumulator can
be written by every angle of a frame. The model's readings of the documents
are listed in the following table.

=========================================== =================================================
Question                                    Reading in the model
=========================================== =================================================
Meaning of "image error 60 dB below peak"   The largest pixel error against the peak, as
                                            ``fkmig.error_db`` defines it. The RMS error is
                                            reported beside it
Impulses of a dropped or aborted record     Counted in ``CH_IMPULSE`` up to the last sample
                                            whose later neighbour arrived, because the
                                            detector sits ahead of the writer
Marks of a dropped record                   None, and ``CH_DEAD`` and ``CH_HOT`` do not count
                                            it, since it gets no header
Meaning of "within -35 dB of the model's    The largest pixel error against the peak of the
image of the clean data"                    float64 image of the clean scene (section 3.2)
Record length of a slot in pairing          The ``ACQ_LEN`` in force, which the tests never
                                            change between acquisitions
Float reference of the migration            ``stolt_float.migrate``, which uses the specified
                                            mapping, source grid, band window and time
                                            origin. ``fkmig.migrate`` uses the same exact
                                            steered mapping on a 4N source grid, without the
                                            band window or the centring
=========================================== =================================================

3. Tests
========

The tests are listed in ``dv/tests/top.list`` and run by ``make test``. The
long tests are listed in ``dv/tests/long/top_long.list``, which ``make test``
does not read, because it reads only ``dv/units/*/tests.list`` and
``dv/tests/*.list``. ``make test-long`` runs the long list. ``make test``
runs 433 unit, top-level and random tests. The health and accuracy tests run
``dv/py`` scripts that import NumPy and SciPy, and fail without them.

A line of a list may end in a known-issue marker,
``# KNOWN-ISSUE[<failure text>]: <reason>``. The failure text is the fixed
part of the error line that the test prints for its known miss, with ``*``
standing for any text such as a measured figure, and it cannot hold ``]``.
The runners (``scripts/test_lists.sh``) report such a test as KNOWN only if
the simulator exited with status 1, the log holds the testbench's closing
``TEST FAILED: N errors``, and every error line of the log holds the failure
text, exactly N of them. Any other failure of a marked test is a FAIL, so a
crash, a time-out, a compile error, a watchdog expiry or any other failed
check still fails the run. A marked test that passes is reported as STALE and
also fails the run, because its marker and the known issues of section 5 must
then be removed together. The known issues are listed in section 5.

The following table gives what each test checks.

======================= ===============================================================
Test                    Checks
======================= ===============================================================
tb_selftest             Memory model, APB driver and AFE driver against a small AXI
                        requester, an APB register stub and an AFE monitor, including
                        error ranges, reordering and a reset with bursts in flight
reg_reset               Reset value of every register, write and read back of every
                        writable field with random strobes (``DESC_TAIL`` below the
                        random ``DESC_COUNT``, or refused while it is 0), PSLVERR on
                        read-only and unmapped addresses and on ring registers while
                        ACQ_EN is 1, reset values again after a second reset
apb_reset               APB setup phase in the first cycle out of reset and at the edge
                        that releases it, an access held across the release, resets in
                        the middle of APB traffic
idle_random_init        Every variable of the block starts from a random two-state
                        value and reset lasts 4 cycles (``idle_reset_1``: 1 cycle).
                        With no register write and only quiet AFE frames, neither an
                        AXI valid nor ``o_irq`` rises in the next 4,000 cycles, and
                        every assertion of the block is on from the first cycle after
                        the reset release
acq_zero                Two 64-sample acquisitions with zero FIR taps: record layout,
                        header, slot states, counters and interrupt
acq_64, acq_128         Two acquisitions of random data with random taps, compared bit
                        for bit with the model
acq_planewave           Point targets at 10 degrees from the stimulus generator, with
                        its DDC taps, compared bit for bit
acq_speckle             Speckle at 0 degrees, as above
acq_slow_b              Two acquisitions with write responses 400 to 440 cycles late, so
                        16 bursts are outstanding, compared bit for bit
acq_ovr_gap             Every overrange bit set in every cycle, ``ACQ_LEN`` 64 and
                        ``HEALTH_OVR`` 256, and the second record started 5 cycles
                        after the first, the least gap: each header counts 256
                        overranged samples on every channel and marks no channel hot,
                        and every ``CH_OVR`` matches
acq_ovr_restart         The same stimulus with a start pulse inside each of four
                        records, in each phase of the frame: every record that follows
                        its restart 1 to 4 cycles later is complete and checked as
                        above
acq_ring_full           Three acquisitions into a ring of two slots with no job: the third
                        is dropped, counted and reported, and writes nothing
acq_short_frame         A short frame in the middle of a record: the record completes
                        with rotated channels, header flag, DAMAGED slot, counters
acq_lost_sync           A missing strobe in the middle of a record: abort, no header,
                        DAMAGED slot, counters; the next acquisition is clean
acq_slverr_data         SLVERR on one data burst: the record stops, no header, DAMAGED
                        slot; the next acquisition into the other slot is clean
acq_slverr_header       SLVERR on the first header burst: DAMAGED slot, header data
                        still checked
acq_reset               Reset in the middle of an acquisition, an APB read and a refused
                        start pulse in the first cycle out of reset, reset values, then
                        a clean acquisition into the same ring
reg_det_reset           Reset values of DET_GAIN and DET_RANGE, after one reset and after
                        a second one that follows writes
model_selftest          FFT of 64 to 1,024 points in both directions against a float
                        DFT, sine and cosine within 1.2 LSB, per-job constants against
                        their float definitions, detection level within 2 units
model_acc_*             Accuracy of the specified arithmetic (section 3.1)
job_desc_checks         Every descriptor check, each status in its own entry
job_single_angle        One random angle at 64 samples: M1, M2, M3, B-mode and complex
                        image bit for bit, status, counters, no accumulator read
job_frame_3             Three angles of one frame on one accumulator: the accumulator
                        after the first and middle angles, the images of the last, and
                        2 N accumulator read bursts for each of the middle and last
job_one_angle           The same, then a one-angle frame that never touches its
                        accumulator
job_pairing             Two-slot ring with a dropped acquisition: a rejected descriptor,
                        a stale slot, ERR_NO_RECORD, then a later record
job_abort               ABORT in pass 2: ERR_ABORT with PASS 2 or 3, then a clean job
job_slverr_comp         SLVERR on an accumulator read of the last angle: passes 1 to 3
                        exact, ERR_SLVERR with PASS 4, then a clean one-angle frame
job_decerr_fetch        DECERR on a descriptor fetch: FATAL_STATUS, SEQ_STOP, head kept,
                        one fetch only, then SEQ_RESTART runs the descriptor
job_decerr_status       DECERR on the status write of a rejected job: FATAL_STATUS,
                        LAST_STATUS, one write only, nothing ends while stopped, restart
job_steep_angle         30 degrees either way with a band of 17 bins
job_evanescent          DEMOD 4096 with the band at -32 to -20, so every bin of pass 3
                        is evanescent and the image is zero
job_resync              A short frame in an acquisition recorded while a job migrates:
                        the job is exact, the damaged record ends its job with
                        ERR_DAMAGED and the record after it migrates
job_overranged          Every sample overranged after 16 blanked samples: header counts,
                        then an exact job
job_reset               Reset in pass 3, an APB read in the first cycle after it, reset
                        values, then a clean job from a new acquisition
job_strobe_stop         The frame strobe stops for 64 instants in a record that a queued
                        job waits for: the slot becomes DAMAGED within 512 cycles of the
                        stop, the job's status write is presented within
                        ``JOB_END_BOUND`` of that, ERR_DAMAGED, then a clean record and
                        job after the port resynchronizes
job_discard             Two-slot ring. A descriptor fails its checks while its record is
                        FILLING, the next job releases that slot as stale, the slot never
                        shows FILLED and drains to FREE, and the next acquisition takes
                        it without a drop
job_bfp_step            Two one-angle frames of one scene at amplitudes within 2% that
                        straddle a step of the pass-3 exponent, found by bisection on the
                        model. Both images are exact, and the mean B-mode change between
                        the frames is within 2 levels of the change that the amplitude
                        ratio gives
job_w_stall             One 64-sample job at 0 degrees with every ready of the memory
                        high but WREADY, which is low for 490 of every 1,197 cycles.
                        The longest wait of a W beat must reach 300 cycles, and the job
                        is exact
job_w_random            The same job with WREADY high at random in 10 to 50% of the
                        cycles, the share drawn again every 1,000 cycles
job_angle_20            Point targets of ``dv/py/gen_cases.py`` insonified at +20 and -20
                        degrees, each migrated at its own angle, linear and sinc, bit for
                        bit
job_pass_cycles         One angle in the throughput mode of the memory: the cycles of each
                        pass from ``STATUS.PASS`` read back to back, and of the pass-3
                        reads of M2 at the port. With ``+LEN=512`` (N = 512, B = 768)
                        the pass-3 reads must stay within 16,640 cycles, the paired-read
                        limit of ``doc/arith_dma.rst``
job_writer_slverr_*     SLVERR on a data burst (``_data``) or the first header burst
                        (``_hdr``) of a record written while a job migrates the record
                        before it: that job ends DONE and exact, the job on the damaged
                        record ends with ERR_DAMAGED, and a later record migrates
job_err_dma_*           SLVERR or DECERR on the tiled DMA: the record read of pass 1, the
                        M1 write and read, the M2 write and read, the M3 write and the M3
                        read of pass 4. Each job ends with the error code and its pass,
                        and a clean job follows
job_err_comp_*          SLVERR or DECERR on the accumulator write of a first angle, the
                        accumulator read of a last angle, the B-mode write and the
                        complex image write, each with PASS 4, then a clean job
job_comp_clip           A clean first angle, then the accumulator in memory set 100 from
                        the top of the 32-bit range (real parts) and from the bottom
                        (imaginary parts) in the memory and the model: the last angle
                        clips most sums, its complex image with ``CPLX_SHIFT`` 0 and its
                        B-mode image follow the model, and so do ``CNT_COMP_SAT`` and
                        ``CNT_DET_SAT``
noopt_job_err_image_*   SLVERR or DECERR on the complex image write of the image writer
                        in the build without the compounder, then a clean job
job_err_seq_slverr      SLVERR on a descriptor fetch and on a status write: FATAL_STATUS,
                        SEQ_STOP, no retry, and a restart runs the next descriptor
acq_decerr_*            DECERR on a data burst or the first header burst of a record,
                        then a clean record
job_abort_passes        ABORT early in each of the four passes: ERR_ABORT with that pass,
                        then a clean job
job_abort_reorder       ABORT in pass 3 under a fixed 32-cycle read latency and random
                        ready, written from the ports once 8 to 40 of the 64 pass-3 bursts
                        of M2 were issued, three DMA read IDs have bursts open and one
                        burst has overtaken an older one of another ID. The test fails
                        unless at least two IDs had bursts open in the cycle of the
                        ABORT write. ERR_ABORT with PASS 3, no DMA read open when the
                        status write is issued, fewer pass-3 bursts than a whole pass,
                        then a clean job on the same memory, bit for bit
job_abort_check         ABORT written 0 to 23 cycles after the last beat of a job's
                        descriptor fetch, one job per delay, each naming a record that
                        never comes. An abort before the job runs has no effect and a
                        second one ends it. Every job ends ERR_ABORT with PASS 0 and its
                        number, and the sweep must hold both outcomes, so it crosses the
                        cycle in which the sequencer takes the check result
job_reset_passes        Reset early in each of the four passes with an APB read and an AFE
                        start pulse in the first cycle after it: reset values, the pulse
                        starts nothing, then a clean record and job
job_status_codes        ERR_FRAME without an open frame and after a failed angle,
                        ERR_REC_LEN, and ``ARRAY_PITCH`` one step outside (ERR_GEOMETRY)
                        and one step inside (the next check fails) of both geometry limits
reg_fields              Read-only registers keep their value under writes with and
                        without strobes, every field stores all ones and zeros with
                        unlisted bits 0 (``RING_SLOTS`` and ``DESC_TAIL`` refuse all
                        ones and keep 0), W1C under zeros and an off strobe on byte 0
                        (ACQ_DONE, ACQ_DROP) and byte 1 (DESC_EMPTY, raised when the
                        ring runs empty after a job), ``o_irq`` against
                        ``IRQ_ENABLE``, ``CNT_CLEAR`` blocked by its strobe, and the
                        acquisition and frame shadows against registers rewritten during
                        a record and during a frame
reg_ring_slots          ``RING_SLOTS`` of 17 and 0x31 refused with PSLVERR after 16 is
                        taken, ``RING_LOCKED`` clear, then six acquisitions fill slots 0
                        to 5 of a 16-slot ring in order with no drop
reg_desc_tail           ``DESC_TAIL`` refused while ``DESC_COUNT`` is 0 and at 8 and
                        0x1FFF with a ring of 8, with no fetch, then three descriptors
                        run. With two queued and ``SEQ_EN`` 0, ``DESC_COUNT`` and
                        ``DESC_BASE_LO`` writes are refused. Once idle, a write of the
                        present size keeps ``DESC_HEAD`` and a new size sets head and
                        tail to 0
reg_ring_lock           With slot 0 FILLED and ``ACQ_EN`` 0, ``RING_SLOTS`` and
                        ``RING_BASE_LO`` writes refused and ``RING_LOCKED`` set, the next
                        acquisition still takes slot 1, a job releases both, and
                        ``RING_SLOTS`` of 3 is taken. Then a start accepted in phase 1,
                        ``ACQ_EN`` cleared before the next frame strobe and a refused
                        ring write: the acquisition fills slot 0 of the new ring
acq_counter_saturation  Twenty-two records of 1,024 samples with every sample overranged
                        and near alternate ends of the ADC range, with ``ACQ_DC_SHIFT`` 0,
                        so every sample after the first is also a DC saturation, and an
                        impulse threshold of 1, which replaces about three in four
                        samples: every ``CH_OVR``, ``CH_DC_SAT`` and ``CH_IMPULSE``
                        stops at 65,535, ``CH_DDC_SAT``, ``CNT_DC_SAT`` and
                        ``CNT_DDC_SAT`` match the model, and ``CNT_CLEAR`` empties them
health_model            The health model against hand-worked cases of
                        ``doc/arith_health.rst``: an fs/4 echo at full scale replaces
                        nothing, single spikes, pairs, edges with blanking, an aborted
                        record and the clamp, median with ties and a floor, the CORDIC
                        phase and rotation, a 120-degree plane wave with both, one and
                        no estimate, and the linear fallback
health_planted          Three dead and two hot channels and 1% spikes on a smooth fs/4
                        echo with unit-gain taps: the marks name exactly the planted
                        channels, record, header and all 64 ``CH_IMPULSE``, ``CH_DEAD``
                        and ``CH_HOT`` counters exact, then the repaired job exact, and
                        ``CTRL.CNT_CLEAR`` empties the counters
health_edges            Channels 0, 30 and 63 outside ``CH_MASK`` and 1, 31 and 62 dead,
                        so both edges take a neighbour two channels in and 30 and 31 are
                        interpolated across three, then the dead channels alone
health_overranged       Every channel overranged after 16 blanked samples: with
                        ``HEALTH_OVR`` 100 every channel is hot and the job ends with
                        ERR_UNUSABLE, then a record with the limit off migrates exactly
health_blanking         Spikes on 10% of the samples up to three past a blanking of 40,
                        1% after it: nothing counted or replaced inside the blanking or
                        on its first two samples. A second record is dropped on a
                        one-slot ring: its spikes count in ``CH_IMPULSE``, its hot
                        channel not in ``CH_HOT``
health_shadow           The five health registers rewritten half way through a record:
                        that record keeps the values of its start (threshold word,
                        marks by energy) and the next one takes the new values (marks
                        by overrange count, nothing replaced)
health_abort            Lost sync part way through a record with 5% spikes: replacements
                        counted up to the last sample whose later neighbour arrived, no
                        marks, the next record marked as usual
health_unusable         One AFE (channels 0 to 31) and channel 40 silent: 33 channels
                        below the floor, 31 above it, no live channel hot, the job ends
                        with ERR_UNUSABLE, and the next record migrates
health_random           Three records with random dead, hot and overranged channels,
                        spikes and blanking, each under random health registers written
                        before its start, then a job each with a random ``CH_MASK``,
                        two seeds
health_impulse_edges    Spikes in the first and last two samples of records, with and
                        without blanking: records, headers and counters exact
health_impulse_pairs    Two spikes on one branch two and four samples apart
health_impulse_large    Spikes above twice the threshold beside and on echo peaks
health_impulse_start    Two spikes of 7,000 four ADC samples apart on one branch of a
                        channel (samples 2 and 6, 3 and 7, and the same after a
                        blanking of 21), on noise of 3 LSB with ``HEALTH_IMPULSE``
                        1,200: exactly the planted spikes are replaced and counted, and
                        no stored sample reaches 60
health_repair_phase     A plane wave at several steering angles with masked channels at
                        both array edges, two adjacent masked channels and one whose
                        second neighbour is masked: the repaired job exact
health_robust_*         The robustness target (section 3.2)
health_limits           Fifteen records whose health registers put a chosen channel at
                        the dead limit, the hot limit and the floor, on either side. At
                        small energies (median 30 to 130) the chosen channel lies exactly
                        on the limit for the inside cases and one unit of ``256 E`` past
                        it for the outside ones, and above 2^24 the floor is met and
                        missed by one. Both ratios at 256 put the median channel on both
                        limits at once. Every mark, count and energy of the headers and
                        all 64 ``CH_DEAD`` and ``CH_HOT`` counters are exact.
                        ``health_limits_s2`` and ``_s3`` run it on two more seeds (102
                        and 106), whose bright records give the hot-ratio product a
                        non-zero carry term (section 5). ``health_limits_wide`` takes
                        the dead cases to a channel above the median and a dead ratio
                        above 256
health_bus_error        Two dead and two hot channels in three records: SLVERR on a data
                        burst of the first stops it before its end, so it has no header
                        and its marks do not count, SLVERR on the first header burst of
                        the second comes after its marks, which count, and the third is
                        clean. All 64 ``CH_DEAD`` and ``CH_HOT`` hold the marks of the
                        last two records
noopt_health_edges      ``health_edges`` without channel health: channels outside
                        ``CH_MASK`` are zeroed, the health words and counters are 0
layout_health_*         ``health_planted``, ``health_edges``, ``health_impulse_start``
                        and ``health_repair_phase`` on the layout build, whose repair
                        interleaves eight lines per lane
noopt_*                 The build without options: ``reg_reset``, ``acq_64``,
                        ``job_frame_3``, in which every angle writes its own complex
                        image and no accumulator is touched, ``job_err_image``,
                        ``acq_ovr_gap``, ``acq_ovr_restart`` and ``job_w_stall``
layout_*                The layout build: ``reg_reset``, ``idle_random_init``,
                        ``acq_64``, ``job_frame_3``, ``job_desc_checks``,
                        ``job_err_dma`` with SLVERR, ``job_abort_reorder``,
                        ``acq_ovr_gap``, ``acq_ovr_restart``, ``job_w_stall`` and
                        ``job_w_random``
======================= ===============================================================

3.1 Accuracy of the specified arithmetic
----------------------------------------

The ``model_acc_*`` tests migrate a record with the bit-exact model and
compare the 128-column image with the float64 migration of the same integer
record on the 2N source grid, with the same band window, interpolation and
time offset. ``tb_model`` runs ``dv/py/gen_mig_cases.py`` into
``build/cases`` at test time on the register-encoded geometry (ARRAY_PITCH
5033, ADC_RATE 19531, 1,540 m/s, DEMOD 16384). ``OUT_EXP`` is chosen so that
the image peak fills 15 bits. A case passes when its worst pixel error is at
least 60 dB below the peak and every point peak lies within one pixel of its
true position from the geometry.

The points cases hold seven targets spread over the record, the last eighth
included, with the band window over the whole 2N grid. The off-grid cases hold six points at quarter
columns from 16 to 48.75 and at fractional rows from 40 to 118 (to L - 10 at
other lengths), one in each sixth of that depth range, on the band window
-3N/4 to 3N/4 - 1. They and the ``TIME_OFFSET`` cases delay every echo by the
FIR delay of 12.5 input samples (3.125 output samples), which
``TIME_OFFSET`` 200 removes. The figures in the following table were printed
by these tests, the 128-sample cases under ``make test`` and the 512-sample
cases under ``make test-long``, with the default schedules.

============================ ========= ============= ===========
Case                         Samples   Worst pixel   Peak offset
============================ ========= ============= ===========
points, 0 degrees            128       77.4 / 75.8   0.4
points, 20 degrees           128       78.2 / 76.9   0.4
points, 30 degrees           128       76.6 / 75.3   0.4
speckle, 10 degrees          128       69.8 (linear) none
TIME_OFFSET 200, 10 degrees  128       78.7 (linear) 0.4
off-grid, 30 degrees         128       77.8 / 75.7   0.5
off-grid, -30 degrees        128       78.9 / 75.6   0.5
off-grid, 20 degrees         128       78.4 (linear) 0.5
off-grid, -20 degrees        128       76.4 (sinc)   0.5
points, 0 degrees            512       76.1 / 75.7   0.4
points, 10 degrees           512       76.3 / 75.2   0.4
points, 30 degrees           512       75.2 / 76.1   1.0
points, -30 degrees          512       74.9 (sinc)   0.4
speckle, 0 degrees           512       68.8 / 65.6   none
speckle, 10 degrees          512       63.6 / 62.8   none
speckle, 30 degrees          512       68.4 / 68.2   none
TIME_OFFSET 200, 10 degrees  512       75.6 (sinc)   0.4
off-grid, 30 degrees         512       72.8 (sinc)   0.5
off-grid, -30 degrees        512       75.4 (linear) 0.5
off-grid, 20 degrees         512       76.6 (linear) 0.5
off-grid, -20 degrees        512       77.3 (sinc)   0.5
============================ ========= ============= ===========

The worst pixel column gives dB below peak, linear and sinc where both run.
The peak offset is the largest distance in pixels, along either axis, from a
point's peak in the model image to its true position, over both
interpolations. Every case meets both limits. In the 30-degree points cases
at 512 samples the point at column 50.0 and row 128 peaks at column 49,
exactly one pixel off, and the float64 migration peaks there too (at column
49.43 when the peak is fitted by a parabola).

``dv/py/stolt_float.py --check`` checks the float64 migration alone. It
migrates 16 single points at quarter columns from 16 to 48.75 and rows from
40 to L - 10 for every setting of angle (+30, -30, +20, -20, +10 and 0
degrees), interpolation and length (128 and 512 samples), and fails when a
peak lies more than one pixel from its true position. The largest offsets it
printed were 0.52 pixel at 128 samples and 1.00 pixel at 512 samples. It is
run by hand and is not part of ``make test``.

Speckle synthesized at the AFE port and taken through the DDC model before
migration has no row in the test lists yet.

``dv/py/gen_cases.py`` checks the float model of ``fkmig.py`` itself: point
targets at -10, 0 and +10 degrees and their compounded image peak within one
pixel of their geometric positions. The job tests compare the block with the
bit-exact model only, so the accuracy of the block follows from section 3.1.

3.2 Robustness
--------------

The ``health_robust_*`` tests take a point or speckle frame from
``dv/py/gen_health_cases.py``, which the test runs into ``build/cases``. The
scene is synthesized at the ADC on the register-encoded geometry at 0
degrees. Channels 5, 22, 41 and 58 are dead (a few LSB of noise), channels 13
and 47 are hot (broadband noise at 64 times the median energy of the clean
channels), and 1% of all samples carry a spike from the impulse threshold to
full scale, clipped at full scale. The block acquires the faulty frame with
``ACQ_DC_SHIFT`` 15, ``HEALTH_FLOOR`` 1,024, ``HEALTH_DEAD`` 128 (half the
median) and ``HEALTH_HOT`` 1,024 (four times), and migrates it in one job.
``HEALTH_IMPULSE`` is 1.25 times the largest residual of the clean frame under
the rule of ``doc/arith_health.rst`` section 3 plus 64 LSB (2,058 to 2,733 LSB
on these frames), so no clean sample is replaced.

The test checks that the marks of the first acquisition name exactly the
planted channels, that the block's record, header, counters and job are
bit-exact against the model, and that the model's image is within the target
of the float64 image of the clean frame. That image is made by the float DDC
of ``dv/py/planewave.py`` and the float migration of ``dv/py/stolt_float.py``
from the clean ADC samples. The metric is the largest pixel error magnitude
in dB below the peak of the reference, after the model image is divided by
the real gain that fits it best to the reference. The RMS error is printed
beside it. With ``+MODEL_ONLY`` the test leaves the block idle and measures
the model alone, and ``+PLANT`` plants only the faulty channels, only the
spikes, or nothing. The ``health_model_*`` lines of
``dv/tests/long/top_long.list`` run every frame that way. The figures in the
following table were printed by those lines and, for the four full runs, by
the block tests, which were bit-exact and printed the same figures.

======================= ====== ================= ================= =================
Frame                   Target All faults        Channels only     Spikes only
======================= ====== ================= ================= =================
Points, 64 x 64         35 dB  17.7 dB (36.1)    17.8 dB (36.1)    47.3 dB (67.7)
Speckle, 64 x 64        35 dB  13.0 dB (28.3)    13.0 dB (28.3)    42.9 dB (59.6)
Points, 64 x 512        35 dB  31.5 dB (55.5)    34.0 dB (56.0)    53.6 dB (77.0)
Speckle, 64 x 512       35 dB  15.9 dB (31.5)    15.8 dB (31.5)    45.3 dB (60.6)
======================= ====== ================= ================= =================

Each entry is the worst pixel error with the RMS error in parentheses, both
below peak. The 64 x 64 frames run in ``make test`` (``health_robust_points``
and ``health_robust_speckle``), the 64 x 512 frames in ``make test-long``.
Every frame misses the target with all faults planted, and the miss comes
from the dead and hot channels. The impulse rule alone leaves the image 43 to
54 dB below peak and meets the target on every frame. The element pitch is
about one wavelength at 5 MHz, so the channel axis is undersampled for
oblique arrivals. The phase-step repair rebuilds an echo that crosses the
array as one local plane wave (the points at 64 x 512), but no estimate from
neighbouring channels can rebuild a speckle field or the wide-angle echoes of
a 64-sample record.

3.3 Random tests
----------------

``+TEST=random`` runs rounds of constrained-random work from the classes of
``dv/tb/rdg_job_item.svh`` and ``dv/tb/rdg_rand_round.svh``: descriptors with
every field drawn within the checks or, with a weighted share, against one
named check, frames of 1 to 32 angles, buffers anywhere in the 40-bit space,
plane-wave and speckle scenes with AFE faults, random memory latency and
ready, error responses on a chosen burst of any client, aborts and resets in
mid-traffic. Each round ends with every job finished and every slot
settled, so the model's slot table stays exact. ``rdg_bus_monitor.svh`` fails
a write outside its client's buffers and a status write later than
``JOB_END_BOUND`` after the last response or event. ``dv/tests/random.list``
holds the seeds of ``make test``, ``dv/tests/long/random_long.list`` those of
``make test-random-long``. The cover groups of ``dv/tb/rdg_tb_cov.svh`` sample
the cover points of section 4 and print their figures at the end of the
random test.

3.4 Verilator
-------------

``make test-verilator`` builds the unit testbenches and ``tb_top`` under
Verilator 5.052 from the same sources that the simulator takes, one build per
top and file list, and runs the lists of ``make test`` on them.
``make coverage`` runs the same builds with coverage (section 4.1).

The tests of ``tb_top`` are the methods of one class declared inside the
module. Verilator inlines every task of a module into its caller, and as
module tasks they had all become one C++ function of 280,000 lines, which
could only be compiled without optimization and ran at about 145 cycles a
second. As class methods they compile to a function each. The class object
is made in an initial block of its own and the module keeps one initialized
variable, so the simulator draws the same random sequence as it would with
module tasks.

Each top and file list is built once. The first build runs alone with
``JOBS`` compile jobs and leaves Verilator's runtime objects, which every
later build copies. The later builds then run side by side with one compile
job each. A build is redone only when its flags change or when an input
that Verilator lists in its dependency file is newer than its binary. With
coverage, ``dv/coverage_scope.vlt`` leaves every file outside ``rtl/`` and
the macro models uninstrumented, so the testbenches carry no counters. The
cover groups are user coverage and are kept.

The C++ of ``tb_top`` is compiled at ``-O1``, and the code that runs once at
``-O0``. The unit testbenches are compiled at ``-O0``, because their 269
tests take 3.4 CPU-minutes together at ``-O1`` while their builds took
49.6. The following table gives the CPU time of the largest builds with
coverage, measured by ``make coverage`` with ``JOBS=4`` on a shared
machine, where CPU times run higher than on an idle one. All 46 builds took
69.8 CPU-minutes with the units at ``-O1`` and 31.6 with the units at
``-O0``, 14.9 of them in the three ``tb_top`` builds.

=========================== ================ ================
Build                       At -O1           At -O0
=========================== ================ ================
tb_acq_writer_health        719 s            48 s
tb_acq_writer               232 s            34 s
tb_health                   205 s            46 s
tb_engine, tb_engine_l2     159 s, 102 s     73 s, 51 s
tb_top, default             466 s            331 s at -O1
tb_top, layout              379 s            286 s at -O1
tb_top, no options          366 s            276 s at -O1
=========================== ================ ================

``tb_top`` of the default build runs at about 2,800 cycles a second with
coverage, over the 53 tests of its first ``make coverage`` run that ended
(1.75 million cycles in 619 s of CPU time). A profile of
``job_single_angle`` (built without coverage) puts about half of the time
in the block's own logic, 16% in Verilator's assertion enable checks and 14%
in the signed divisions of a constant multiplier function of
``rdg_health_impulse`` that Verilator evaluates every cycle. The classes,
coroutines and clocking of the testbench take little.

Values are never unknown under Verilator, and it starts the reset pin itself
from a random value, so ``tb_top`` holds the block's assertions off until the
first reset release and turns them on in the first cycle after it. The
assertions that read pipelines without reset (the CORDIC stages of the
repair, the linear repair weights and the FFT units) wait for a fill count or
a valid shift that reset clears, or for the sampled reset, so no power-up
value of such a pipeline can fire them. Because Verilator goes on past
``$error`` and failed assertions and exits 0, ``scripts/run_verilator.sh``
fails a test whose log holds an ``%Error`` or ``%Fatal`` line.

4. Assertions and cover points
==============================

The protocol checkers carry the assertions in the following table. Each
failure is counted and fails the test.

======================= ==========================================================
Assertion               Property
======================= ==========================================================
a_aw/w/ar_stable        Valid held until ready with the payload stable
a_r/b_stable            The same rule on the memory model's responses
a_aw/ar_shape           AWSIZE and ARSIZE 5, INCR, at most 16 beats, 32-byte aligned
a_aw/ar_4k              No burst crosses a 4 KiB boundary
a_wlast                 WLAST on the last beat of the AW burst it belongs to
a_rd/wr_outstanding     At most 16 bursts outstanding each way
a_valid_after_reset     No AXI valid in the cycle after a reset edge
a_ready_in_reset        No RREADY or BREADY while in reset
a_ready_out_of_reset    RREADY and BREADY high out of reset
a_no_wait_states        PREADY high in every APB access phase out of reset
a_ready_in_reset (APB)  PREADY low while in reset
a_irq_in_reset          o_irq low after a reset edge
a_axi_handshake_known   Every AXI valid and ready known at every edge out of reset
a_apb_response_known    PREADY and PSLVERR known at every edge out of reset
a_irq_known             o_irq known at every edge out of reset
a_aw/ar_known           ID, address and length known while AWVALID or ARVALID
a_w_control_known       WSTRB and WLAST known while WVALID
a_apb_read_known        PRDATA known in a read access phase
======================= ==========================================================

The memory model's check of write data and the unknown-value checker were
run against deliberate faults planted in a copy of ``tb_top``, rows M901 to
M913 of ``dv/planted_faults.tsv``, which the mutant runner of ``make
planted`` applies one at a time, outside CI. They force X or Z onto ``WDATA`` under a
set strobe (all bytes, or one byte of one beat), and X or Z for one cycle
onto ``ARVALID``, ``BREADY``, ``PREADY``, ``PSLVERR``, ``o_irq``,
``WLAST``, ``AWSIZE``, ``ARBURST``, ``ARLEN`` and, in the first cycle after
reset, ``AWVALID``. Every row failed its test with the message of the
expected check. ``AWSIZE`` and ``ARBURST`` are not inputs of the
unknown-value checker and are caught by ``a_aw_shape`` and ``a_ar_shape``.

The cover points in the following table must each be hit by at least one
test.

======================= ==========================================================
Cover point             Event
======================= ==========================================================
c_aw_wait, c_w_wait     AW or W held by a low ready
c_rd_full, c_wr_full    16 bursts outstanding in one direction
c_access_at_release     APB access phase at the first clock edge out of reset
c_setup_at_release      APB setup phase at the first clock edge out of reset
c_slave_error           An APB access completed with PSLVERR
c_start_phase_3         A start pulse in phase 3, which skips one frame
c_short_in_record       A record header written with its short-frame flag
c_lost_in_record        A lost frame sync while a record is written
c_drop                  A read of IRQ_STATUS that shows ACQ_DROP
c_data_slverr           SLVERR on an acquisition data burst
c_header_slverr         SLVERR on an acquisition header burst
c_reset_apb             Reset asserted during an APB access
c_reset_axi             Reset asserted with AXI bursts in flight
======================= ==========================================================

Every cover point is a bin of the cover groups ``cg_ports`` and ``cg_plan``
of ``dv/tb/rdg_tb_cov.svh``, sampled in every cycle of every ``tb_top``
test. All but ``c_lost_in_record`` are taken from the ports. A header burst
is told from a data burst by its address, which is a slot base of the
model's ring, and each W burst is matched to its AW in order.
``c_lost_in_record`` observes the events ``evt_lost_sync`` and
``acq_active`` of ``rdg_top``. A record that loses sync ends without a
header, and whether an acquisition is open at the AFE port depends on the
start rule, the sync state and ``CTRL.ACQ_EN``, which only the block holds,
so no port event marks it. ``acq_lost_sync`` checks its effects at the ports
(no header, a DAMAGED slot and the counters).

``c_setup_at_release`` is hit by ``apb_reset``, whose requester drives a
setup phase in the last cycle of reset, as a requester on a reset released
earlier would.
``c_wr_full`` is hit by ``acq_slow_b``, which fails if fewer than 16 write
bursts were outstanding.

4.1 Coverage
------------

``make coverage`` runs every unit list and the lists of ``make test`` under
Verilator with line, branch and user coverage, one data file per test.
``scripts/coverage.py`` merges them and judges each build. The points of a
build are the line and branch points of ``rtl/`` (not ``rtl/macros/``) in
its ``tb_top`` data, and a point is hit when any test of that build or any
unit test hits it. A line is hit when any point that spans it is hit. Lines
and branches must each reach 90% in the default build and in the build
without options, and every cover point of section 4 must be hit. A missing
data file, a waiver that matches no line or a missed cover point fails the
run. The bins of the random test's own cover groups are shown and not
judged, because their crosses hold cases that the plan does not require.
The layout build's figures are shown and not judged.

Waivers are listed with their reasons in ``dv/coverage_waivers.txt``, by file
and by the text of the waived line. The lines and branches still missed are
written to ``build/coverage/run/holes_<build>.txt``.

The following table gives the figures of the ``make coverage`` step of one
``.ci/run`` on the present tree, on eight cores shared with a layout run.
Every figure is the share of points hit. The default build is judged over
98 ``tb_top`` tests and the build without options over 10, each with every
unit test.

========== ============== ============== ============== ==============
Unit       Default lines  Default branch No-option line No-option br.
========== ============== ============== ============== ==============
acq        99.8%          99.4%          99.8%          99.4%
afe        100.0%         100.0%         100.0%         100.0%
axi        100.0%         100.0%         100.0%         100.0%
common     80.5%          90.3%          72.8%          86.4%
comp       99.6%          98.4%          99.6%          100.0%
ddc        100.0%         100.0%         100.0%         100.0%
dma        99.8%          100.0%         99.6%          100.0%
engine     100.0%         100.0%         100.0%         97.4%
fft        99.3%          99.6%          99.3%          99.6%
health     98.9%          97.4%          not built      not built
regs       100.0%         100.0%         100.0%         100.0%
seq        99.7%          100.0%         99.6%          99.5%
steer      100.0%         98.7%          100.0%         98.7%
stolt      99.8%          98.9%          99.8%          98.9%
top        100.0%         no branch      100.0%         no branch
all        99.3%          98.9%          99.2%          99.1%
========== ============== ============== ============== ==============

The run judged 6,919 lines and 1,746 branches of the default build and
5,534 lines and 1,456 branches of the build without options, with no
waiver. 432 tests passed, and the two tests with a known issue
(``health_robust_points`` and ``health_robust_speckle``) left no data file,
as they end in ``$fatal``. Every cover point of section 4 was hit, the
rarest being ``c_access_at_release`` and ``c_reset_apb`` (once each),
``c_setup_at_release`` (twice) and ``c_data_slverr`` (3 cycles). The layout
build gave 99.2% of lines and 98.8% of branches, not judged.

Most missed lines of ``rtl/common/`` are branches of ``rdg_ram_1p`` for
sizes and macros that no build uses. In the compounder, the early returns of
the three saturation functions are marked as not reached, although every
sample that does not clip takes them and ``job_comp_clip`` clips both the
accumulator and the samples, because Verilator counts an early return of a
function as a line of its own that it does not mark. The other holes are
the default arms of complete state cases, the arms of the divider and
reciprocal digit loops for a stage count that does not divide the width, and
the following cases, which no test reaches: a collection-buffer overflow at
the end of a record while the header snapshot is busy, the linear repair
fallback in the default build and a few arithmetic corners of the FFT output
buffer and the sinc table.

The run took 72.3 CPU-minutes, 32.9 in its 47 Verilator builds (6.0 of them
in the default ``tb_top`` build) and 39.4 in its 434 tests. The slowest
tests are ``rand_junk_unused`` (132 s), ``acq_counter_saturation`` (109 s)
and ``rand_4`` (87 s).

5. Known gaps
=============

The following gaps remain in this plan.

* The tests listed with a known issue fail for the reasons in the following
  table.
* The grid tests run jobs at L = 64, 128, 256 and 512 in ``make test`` and at
  1,024 in ``make test-long``. The build without options and the layout build
  run a few tests each.
* The planted-health test keeps its spikes out of the first and last two
  samples of a record. Those samples are tested by ``health_impulse_edges``
  and ``health_impulse_start``.
* At the ports the overrange counts show only in the headers of complete
  records and in ``CH_OVR``. ``acq_ovr_restart`` also passes when the
  overrange pulses bypass the pace queue, so the restart case rests on the
  unit tests ``acq_chain_restart`` and ``acq_chain_blank``, which check the
  header counts against the DDC model for a start pulse at every slot offset
  of a block.
* A spike pair on an echo peak also replaces echo samples next to it, and the
  block tests replace slightly more samples than they plant (for example 250
  against 240 in ``health_impulse_pairs``). The replaced samples are exact
  against the model, so this is a property of the rule, not a mismatch.
* A masked channel with fewer than two good channels on either side is
  interpolated linearly, which a probe of ``health_repair_phase`` at steps of
  60 to 120 degrees per channel measured at only 2.7 and 4.5 dB from the
  unmasked image, against 30.0 dB for an adjacent pair in the middle.
* ``health_limits`` brings the ratio limits to a distance of 0 or 1 only at
  small energies. At medians of 0.8 to 4 million the closest distances found
  with the seed of ``dv/tests/top.list`` lie between 2,762 and 200,814, so a
  fault that moves a large product by less than that is caught only where it
  also acts at small energies. The hot-ratio product is kept in carry-save
  form, and its carry term was zero in every record of seed 70, so faults
  that zero, halve or mask that term passed ``health_limits`` there. Of five
  other seeds run with the carry term zeroed, two failed (102 and 106), which
  ``health_limits_s2`` and ``_s3`` now run. The same faults in the carry
  term of the dead-ratio product pass ``health_limits`` on seeds 70, 102 and
  106, and with ``+WIDE_DEAD`` (dead ratios of 354 to 942) on seeds 101 to
  104 and 106, so no test shows that term non-zero. Faults that add to it
  or invert its lowest bit are caught. The dead ratio is a 16-bit field, and
  ratios with bits 13 to 15 set (a channel at 32 to 256 times the median on
  the limit) were not reached: a trial with scenes of a wider amplitude span
  left too few channels near the other limits. The carry term of the
  dead-ratio product is therefore not covered by any test. The faults planted in the hot term,
  in a copy of the tree and listed as deliberate test bugs in rows M067 to
  M079 of ``dv/mutants.tsv``, are in the following table, in which a test
  that fails has caught the fault.

  ========================================= =========== =========== ===========
  Fault in the hot-ratio carry term          Seed 70     Seed 102    Seed 106
  ========================================= =========== =========== ===========
  Term zeroed                                passes      fails       fails
  Term halved                                passes      fails       fails
  Lower half of the term only                passes      fails       passes
  Upper half of the term only                passes      fails       fails
  Lowest bit of the term inverted            fails       not run     not run
  One added to the term                      fails       not run     not run
  One taken from the term                    fails       not run     not run
  ========================================= =========== =========== ===========
* A record whose data burst gets an error response before its end has no
  header, and ``health_bus_error`` checks that its marks do not count. A data
  burst whose error response comes after the marks are complete is not
  tested.
* Counter saturation is tested for ``CH_OVR``, ``CH_DC_SAT`` and
  ``CH_IMPULSE`` only. The 32-bit global counters would need billions of
  events. ``CH_DEAD`` and ``CH_HOT`` count at most one per record and
  ``CH_DDC_SAT`` at most ``L``, so they would need 64 to 65,535 records of
  1,024 samples.
* The robustness tests run at 0 degrees only.
* Guard faults cannot be provoked through the ports, because every buffer that
  passes the checks lies inside its window. Only the unit tests reach them.
* ``JOB_END_BOUND`` is checked on every status write of every top-level test
  by the bus monitor, for DONE endings as for errors.
* The interface states that a slot becomes DAMAGED "at once" after lost
  sync, without a cycle count. The 512-cycle bound of ``job_strobe_stop`` is
  the test's own, half the duration of a 64-sample record.
* A slot released while FILLING is not checked for completeness, because
  whether the writer goes on writing a discarded record is not specified. The
  writes that do occur are checked.
* The status CYCLES field and JOB_CYCLES are read but only checked against
  the throughput targets. No test checks the cycles at which they start and
  end, or at which ``LAST_STATUS`` and the end-of-job events are updated
  (datasheet sections 6.4 and 6.6).
* The random reset option is applied by named tests only (``apb_reset``,
  ``acq_reset``), not by a plusarg to every test.
* Acquisition tests assume ``CTRL.ACQ_EN`` is 1 for the whole AFE stream that
  the model replays, so a start pulse refused by ``ACQ_EN = 0`` can only be
  placed before the point from which the model replays.
* Per-channel counters are read for three random channels per check, not all 64.
* Verilator 5.052 keeps one sampled copy of a net declared inside a generate
  loop for every iteration of the loop, so ``$past`` or ``$stable`` of such a
  net compares each iteration with the history of the first. It also cannot
  take ``$past`` of an element of an unpacked array. ``a_filled_held`` of
  ``rdg_slot_table.sv`` and ``a_never_wraps`` and ``a_holds_at_full`` of
  ``rdg_regs_chan_counters.sv`` were written on such nets and failed under
  Verilator only. They now read a packed select of an array of the module,
  with the same properties, and both simulators fail them on a planted
  change of a FILLED slot and on a counter that wraps. No other
  assertion of ``rtl/`` takes a sampled value of a net of a generate loop.
* Verilator fixes the bucket of every ``dist`` before it solves, so a
  ``dist`` that meets a forced value fails in most draws. The forced memory
  fault and control action of ``rdg_round`` replace their ``dist`` instead,
  which lets ``rand_pass4_fault`` solve. The simulator draws the same
  rounds with either form.
* Three other Verilator failures came from the testbench and the model and
  were fixed. Verilator sorts a queue of signed values as unsigned, which
  moved the median of the model's impulse predictions on hot channels, so
  the model's median now sorts by insertion. The compounder testbench
  offered a beat again in the cycle of a flush, which took it twice. The
  impulse echo test could place its echo where the blanking or the record
  end cut it near its peak, which the rule and the model both replace. The
  repair's ``a_angle_converged`` now checks only known angles of valid beats.
* ``tb_acq_writer``, ``tb_health`` and ``tb_engine`` keep their checks in
  module tasks, which Verilator inlines (a function of 203,000 lines in the
  acquisition writer's health build), so their builds took 100 to 720 s of
  CPU time at ``-O1`` (section 3.4).

The known issues are listed in the following table.

============================ =============================================================
Test                         Failure
============================ =============================================================
health_robust_*              Repaired image below the 35 dB target (section 3.2)
health_model_*_all,          The same target for the model alone at 64 x 64 and 64 x 512
health_model_*_channels      (section 3.2)
throughput_middle_long       100,414 cycles, target 90,000 (pass 4 is bound by its
                             accumulator reads)
throughput_single_b1024_long 98,818 cycles at a band of 1,024 bins, beyond the band of
                             about 830 bins up to which the budget holds
============================ =============================================================

The long list ``dv/tests/long/top_long.list`` runs with ``make test-long``.
It measured 86,027 cycles for one angle at 64 x 512 with a band of 768 bins
(``throughput_single_long``), within the 90,000-cycle target. The job cycles
are ``JOB_CYCLES``, counted from the start of the job that section 6.4 of the
interface datasheet gives.
