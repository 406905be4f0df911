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
                    by address range, separately for reads and writes. A throughput
                    mode with a fixed 32-cycle read latency and 80% ready
APB driver          Setup and access phases with random idle cycles, byte strobes,
                    random PPROT and a check of PSLVERR on every access
AFE driver          Four cycles per sampling instant with the strobe in phase 0. Faults
                    per instant: a short frame (strobe in an earlier phase), a missing
                    strobe, a start pulse in a chosen phase, overrange bits per channel
Scoreboard          Checks every byte written on AXI against the expected image as the
                    write happens, flags writes outside every expected region, and
                    checks that every expected byte was written
Checkers            Concurrent assertions on the AXI and APB ports (section 4)
Watchdog            Fails the test after ``+MAX_CYCLES`` clock cycles (200,000 unless
                    set)
=================== ==================================================================

Reset is synchronous and shared by the block, the register bus and the memory
model. The testbench asserts and releases it right after a clock edge, so the
first cycle out of reset can carry an APB setup phase or an AFE start pulse.
A reset in mid-traffic drops every burst in flight in the memory model and
keeps the memory contents. The testbench relies on no initial value of the
design.

A test passes when the simulator exits 0 and prints ``TEST PASSED``. Every
mismatch, failed assertion and watchdog expiry prints ``TEST FAILED`` and ends
in ``$fatal``. A check that cannot run, such as a missing test input or a
record that the model cannot predict, fails the test.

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

The job path (descriptor checks, pairing, the four passes, compounding,
detection and the status word) is not yet modelled, so the job tests fail
with that reason.

3. Tests
========

The tests are listed in ``dv/tests/top.list`` and run by ``make test``. The
following table gives what each one checks. Tests marked *known issue* in the
list fail for the reason given on their line.

=================== ===============================================================
Test                Checks
=================== ===============================================================
tb_selftest         Memory model, APB driver and AFE driver against a small AXI
                    requester, an APB register stub and an AFE monitor, including
                    error ranges, reordering and a reset with bursts in flight
reg_reset           Reset value of every register, write and read back of every
                    writable field with random strobes, PSLVERR on read-only and
                    unmapped addresses and on ring registers while ACQ_EN is 1,
                    reset values again after a second reset
apb_reset           APB setup phase in the first cycle out of reset, an access held
                    across the release, resets in the middle of APB traffic
acq_zero            Two 64-sample acquisitions with zero FIR taps: record layout,
                    header, slot states, counters and interrupt
acq_64, acq_128     Two acquisitions of random data with random taps, compared bit
                    for bit with the model
acq_planewave       Point targets at 10 degrees from the stimulus generator, with
                    its DDC taps, compared bit for bit
acq_speckle         Speckle at 0 degrees, as above
acq_ring_full       Three acquisitions into a ring of two slots with no job: the third
                    is dropped, counted and reported, and writes nothing
acq_short_frame     A short frame in the middle of a record: the record completes
                    with rotated channels, header flag, DAMAGED slot, counters
acq_lost_sync       A missing strobe in the middle of a record: abort, no header,
                    DAMAGED slot, counters; the next acquisition is clean
acq_slverr_data     SLVERR on one data burst: the record stops, no header, DAMAGED
                    slot; the next acquisition into the other slot is clean
acq_slverr_header   SLVERR on the first header burst: DAMAGED slot, header data
                    still checked
acq_reset           Reset in the middle of an acquisition, an APB read and a refused
                    start pulse in the first cycle out of reset, reset values, then
                    a clean acquisition into the same ring
job_*               Job path: descriptor checks, pairing after drops, rejected and
                    aborted jobs, a single angle, a three-angle frame, a one-angle
                    frame after it, SLVERR on a compounding read, DECERR on a
                    descriptor fetch and on a status write, the steepest angle, an
                    evanescent column, an AFE resync during migration, all channels
                    overranged, reset in the middle of a job
throughput_single   One angle at 64 x 512 into 128 x 512 in the throughput mode,
                    against the 90,000-cycle target
throughput_middle   A middle angle of a frame with an acquisition running
=================== ===============================================================

The accuracy targets (60 dB below peak against the float64 migration, point
peaks within one pixel) are measured by ``dv/py/fkmig.py`` on images that the
job tests dump. ``dv/py/gen_cases.py`` checks the float model itself: point
targets at -10, 0 and +10 degrees and their compounded image peak within one
pixel of their geometric positions.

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
======================= ==========================================================

The cover points in the following table must each be hit by at least one
test.

======================= ==========================================================
Cover point             Event
======================= ==========================================================
c_aw_wait, c_w_wait     AW or W held by a low ready
c_rd_full, c_wr_full    16 bursts outstanding in one direction
c_access_at_release     APB access phase in the first cycle out of reset
c_setup_at_release      APB setup phase in the first cycle out of reset
c_slave_error           An APB access completed with PSLVERR
Start phase 3           A start pulse in phase 3, which skips one frame
Short frame, lost sync  Each in the middle of a record
Drop                    An acquisition start on a full ring
Bus error               SLVERR on a data burst and on a header burst
Reset in traffic        Reset with APB accesses and with AXI bursts in flight
======================= ==========================================================

The cover points without a name are reached by construction of the tests that
the previous section lists. Coverage is not yet collected, because the
coverage run is not in place. The self-test also builds and passes under
Verilator 5.052, and ``tb_top`` builds there.

5. Known gaps
=============

The following gaps remain in this plan.

* The job-path model is not written, so every job and throughput test fails.
* The accuracy comparison of a migrated image against the float64 model is not
  yet run, because no job completes at the top level.
* The random reset option is applied by named tests only (``apb_reset``,
  ``acq_reset``), not by a plusarg to every test.
* Acquisition tests assume ``CTRL.ACQ_EN`` is 1 for the whole AFE stream that
  the model replays, so a start pulse refused by ``ACQ_EN = 0`` can only be
  placed before the point from which the model replays.
* Per-channel counters are read for three random channels per check, not all 64.
