=================================================
Acquisition writer, slot table and AXI manager
=================================================

1. Design
=========

The acquisition writer (``rdg_acq_writer``) stores each acquisition that the
DDC delivers as one record in a slot of the raw-record ring. It collects 16
output samples of all 64 channels in a double buffer, writes them as four
tiles of eight 16-beat bursts, and after the last data burst writes the 1 KiB
slot header. The slot table (``rdg_slot_table``, inside the writer) holds the
state of every slot and is shared with the sequencer. Inside the writer,
``rdg_acq_header`` keeps the overrange counts, the channel health statistics
and the header beats, and ``rdg_acq_track`` the state of every slot until its
outcome. The AXI manager
(``rdg_axi_mgr``) connects the four write clients and three read clients of
the block to the single AXI4 manager port, with fixed priority, fixed IDs,
outstanding limits and a write guard.

The writer is the first write client of the manager. Its bursts go ahead of
every other client's, both for the address and for the write data, and part
of the outstanding budget is kept for it. It never stalls the DDC. When
memory is slower than the service of section 2.9, the acquisition is
abandoned instead.

The slot format, header words and acquisition numbering are those of the
interface datasheet (Raw-record ring). This document adds the exact order of
the bursts, the rules that decide a slot's outcome, and the manager's
arbitration, guard and response rules.

2. Acquisition writer
=====================

2.1 Ports
---------

The writer has the ports in the following table. Widths come from ``rdg_pkg``.

=================== ===== ====================== ===================================================
Port                Dir   Width                  Description
=================== ===== ====================== ===================================================
i_clk               in    1                      Clock
i_rst_n             in    1                      Synchronous reset, active low
i_ring_base         in    AXI_ADDR_W             Ring base, bits 9:0 ignored
i_ring_stride       in    AXI_ADDR_W             Slot stride, bits 9:0 ignored
i_ring_slots        in    SLOT_W + 1             Slot count, 0 means no ring
i_acq_start         in    1                      Acquisition start pulse
i_acq_len           in    LEN_W                  Record length L, valid with i_acq_start
i_smp_valid         in    1                      Sample beat
i_smp_phase         in    2                      Channel phase p of the beat
i_smp_index         in    LEN_W                  Output sample index m of the beat
i_smp_data          in    16 x cplx16_t          Lane l carries channel 4l + p
i_acq_end           in    1                      End of a complete record
i_acq_abort         in    1                      The acquisition ended early
i_acq_flags         in    acq_flags_t            Damage flags, valid with end or abort
i_ovr_lanes         in    16                     Overrange pulse per lane
i_ovr_phase         in    2                      Channel phase of i_ovr_lanes
o_aw_valid          out   1                      Write request to the AXI manager
o_aw                out   axi_ax_t               ID WR_ID_ACQ, address, length 15
i_aw_ready          in    1
o_w_valid           out   1                      Write data
o_w                 out   axi_w_t                All strobes set
i_w_ready           in    1
i_b_valid           in    1                      Write response, always accepted
i_b                 in    axi_b_t
o_slots             out   MAX_SLOTS x            Every slot table entry
                          slot_entry_t
o_oldest            out   SLOT_W                 Oldest used slot
o_used_count        out   SLOT_W + 1             Slots from the oldest to the newest
o_next_num          out   ACQ_NUM_W              Number the next start takes
i_release           in    1                      Release the oldest slot
o_evt_filled        out   1                      A slot became FILLED
o_evt_dropped       out   1                      An acquisition was dropped
o_evt_damaged       out   1                      A slot became DAMAGED
=================== ===== ====================== ===================================================

2.2 Input stream
----------------

An acquisition is a start pulse, ``4 L`` sample beats and then one end or
abort pulse. The beats come in the order ``m = 0 .. L-1``, and for each ``m``
the phases ``p = 0 .. 3``. Two beats are never in consecutive cycles. The DDC
delivers the four phases of one ``m`` in four consecutive cycles and then
nothing for twelve, so a four-entry queue (``rdg_acq_pace``) sits between the
DDC and the writer. It passes the start, beats, end and abort in their order
and holds a beat back for one cycle when the previous cycle carried a beat.
The four beats of one ``m`` then leave within eight cycles, well inside the
sixteen-cycle period.

Every start, end and abort leaves the queue exactly 4 cycles after it
entered, which is the delay of the last beat of a group, so an end that
follows a group never overtakes its beats. The queue delays the DDC's
overrange pulses (``o_ovr_lanes``, ``o_ovr_phase``) by the same 4 cycles in a
shift register and passes them to ``i_ovr_lanes`` and ``i_ovr_phase``. The
writer therefore sees every pulse between the start and the end or abort of
its own record, exactly as the DDC delivers it, and back-to-back records at
the least gap the ingest allows keep their counts apart.

A start pulse while an acquisition is still open ends the open one as if an
abort had arrived with the ``restarted`` flag set, and then starts the new
one. An abort or end in the same cycle as a start applies to the open
acquisition. Beats outside an open, kept acquisition are ignored.

2.3 Numbers, slots and drops
----------------------------

Every start takes the number ``o_next_num`` and increments it, modulo 2^16.
The acquisition is kept when the slot at the newest pointer is FREE and
``i_ring_slots`` is not 0. A kept acquisition turns that slot FILLING with its
number and ``L``, clears its flags and discard bit, and moves the newest
pointer on. Otherwise the acquisition is dropped: ``o_evt_dropped`` pulses,
nothing is written and the slot table is unchanged apart from the number.

The slot address is ``i_ring_base + s * i_ring_stride`` with ``s`` the slot
index. Base, stride and ``L`` are taken at the start and held for the whole
acquisition.

2.4 Collection buffer
---------------------

Each half of the double buffer holds one group of 16 output samples of all
64 channels (four tiles, 4 KiB). Halves are used alternately, and an
acquisition continues with the half after the last one that the previous
acquisition used. A half is busy from the beat that completes its group
(``m mod 16 = 15``, ``p = 3``) until the last beat of its eighth burst has
been read out.

If a beat arrives for a busy half, the buffer would overflow. The acquisition
is abandoned with the ``overflow`` flag and its remaining beats are ignored.

The buffer is built from eight two-port banks of 256 x 32 bits. Element
``(c, r, q)`` (channel group, tile row, tile column) of a half is in bank
``(q + 4c + r div 4) mod 8`` so that a beat can be written in two cycles and a
32-byte read of one tile row is one word from each bank.

2.5 Burst order
---------------

Group ``t`` (samples ``16t`` to ``16t + 15``) is written as eight bursts in
the order of the following table. Every burst has 16 beats of 32 bytes, with
all strobes set, and ID ``WR_ID_ACQ``.

====== ============== ======== =========================================================
Burst  Channel group  Rows     Address
====== ============== ======== =========================================================
0      0              0 to 7   slot + 1 KiB + t KiB
1      0              8 to 15  slot + 1 KiB + t KiB + 512
2      1              0 to 7   slot + 1 KiB + (L/16 + t) KiB
3      1              8 to 15  slot + 1 KiB + (L/16 + t) KiB + 512
4, 5   2              as above slot + 1 KiB + (2 L/16 + t) KiB, + 512
6, 7   3              as above slot + 1 KiB + (3 L/16 + t) KiB, + 512
====== ============== ======== =========================================================

Beat ``j`` of a burst carries tile row ``8 (k mod 2) + j div 2`` of burst
``k`` and columns ``8 (j mod 2)`` to ``8 (j mod 2) + 7``, with column ``q``
in bits ``32 (q mod 8)`` upwards. Groups are written in order ``t = 0`` to
``L/16 - 1``. After the last group of an acquisition that ends with
``i_acq_end``, the header is written as two 16-beat bursts, first to the slot
address and then to slot + 512.

AW requests run ahead of the write data. W beats follow the order of the AW
requests. The writer keeps at most 16 of its own bursts waiting for a
response.

2.6 Header
----------

The header words are those of the interface datasheet. The writer fills them
as the following table lists. Every other word is 0.

========== ====================================================================
Word       Value
========== ====================================================================
0          ``{5'b0, L, number}``
1          ``i_acq_flags`` of the end pulse in bits 4:0
2 to 7     health marks, threshold and counts (*Channel health arithmetic*, section 6)
8 to 71    channel energies
72 to 103  overrange counts, channel ``2w`` in bits 15:0 of word ``72 + w``
104        median energy
========== ====================================================================

Words 2 to 71 and 104 are 0 without channel health. With it the statistics
unit (``rdg_health_stats``) sits inside the writer, takes the snapshot's
overrange counts, and the first AW request of a header is held back until
the marks of its record are complete. The marks are then written into the
slot table entry (section 3.2).

An overrange pulse on lane ``l`` with phase ``p`` adds one to the count of
channel ``4l + p``. Counts saturate at 65535. Every pulse up to and including
the cycle that closes an acquisition (its end, its abort or a new start)
counts toward it, and the counts restart at 0 in the next cycle. The pulses
must reach the writer on the timeline of the record events (section 2.2),
because a pulse that is late or early by even one cycle at a record boundary
is counted in the neighbouring record.

The header values are captured in a snapshot at the end pulse, which is busy
until the header has been read out. An end while the snapshot is still busy
abandons the acquisition with the ``overflow`` flag. This can only happen
after an earlier group overflow, because the two halves fill far more slowly
than a header drains.

2.7 Outcome of a slot
---------------------

A kept acquisition ends in one of the ways in the following table. "Stop"
means that no further burst of the acquisition is issued. An AW request that
is already presented is still completed, and every burst whose AW was accepted
sends all its W beats.

======================================== ====== ================= ===============
Event                                    Header Flags added       Outcome
======================================== ====== ================= ===============
``i_acq_end`` with all flags 0           yes    none              FILLED
``i_acq_end`` with a flag set            yes    ``i_acq_flags``   DAMAGED
``i_acq_end`` with fewer than L/16       no     ``i_acq_flags``   DAMAGED
groups collected
``i_acq_abort``                          no     ``i_acq_flags``   DAMAGED
Start during the acquisition             no     restarted         DAMAGED
Beat for a busy half, or busy snapshot   no     overflow          DAMAGED
Error response (SLVERR or DECERR)        no     bus error         DAMAGED
======================================== ====== ================= ===============

The slot takes its outcome when the acquisition has stopped or ended, none of
its bursts is waiting to be issued, and every burst issued has its response.
The outcome is FILLED only when every response was OKAY. A slot whose discard
bit is set becomes FREE instead and never FILLED. An error response stops the
acquisition at once, even when its end has not yet arrived. Later events of
a stopped acquisition change nothing. The flags of the end or abort pulse of
an acquisition that was stopped earlier are not recorded.

2.8 Events
----------

The event outputs are one-cycle pulses, one cycle after the cause.
``o_evt_dropped`` pulses for a dropped start. ``o_evt_filled`` pulses when a
slot becomes FILLED. ``o_evt_damaged`` pulses when a slot becomes DAMAGED, and
also when a discarded slot with a damaged outcome is freed. A discarded slot
with a good outcome raises no event.

2.9 Bus service
---------------

At 5 MS/s per channel a group of 16 samples arrives every 256 cycles, and
its 4 KiB leave as eight bursts of 16 beats, which is 0.5 W beats per cycle.
The half that holds group ``t`` must be read out before the first beat of
group ``t + 2`` arrives, about 256 cycles after group ``t`` completed. Within
that window the writer needs the 128 beats of its own bursts and, at most,
the rest of one burst of another client that was already on the W channel
(section 4.4). About 12 cycles go to the job queue, the AW register, the
manager's guard stage and the read pipeline of the buffer.

No acquisition is lost to other traffic when the memory gives the service of
the following table. The manager testbench checks the W budget in the test
``axi_acq_load`` (section 7) at 70 % W ready against three clients that
keep full bursts ready at all times.

============================= =========================================================
Channel                       Service
============================= =========================================================
W                             At least 160 beats accepted in every 256 cycles (62.5 %)
AW                            Every request accepted within 16 cycles
B                             Every response within 64 cycles of its WLAST beat
============================= =========================================================

The writer keeps at most 16 bursts waiting for a response, which is two
groups, and the manager keeps 8 of its 16 write bursts for the writer alone
(section 4.3), so engine bursts with slow responses cannot hold off a group.

3. Slot table
=============

3.1 Entries and pointers
------------------------

The table holds ``MAX_SLOTS`` entries of ``slot_entry_t`` in flip-flops, an
oldest and a newest pointer and a used count. Pointers step from
``i_ring_slots - 1`` back to 0. The used count is the number of slots from the
oldest pointer up to, but not including, the newest. Every one of them is
FILLING, FILLED or DAMAGED. A slot outside that range is FREE, or FILLING with
its discard bit set while its acquisition drains.

3.2 Changes
-----------

The changes are applied in the order of the following table when they meet in
one cycle. Each row sees the result of the rows above it. A start is decided
on the state at the start of the cycle, so a slot freed in the same cycle is
not taken until the next start.

===================== ==========================================================
Event                 Change
===================== ==========================================================
Health marks          At the marked slot, if it is FILLING with the record's
                      number, the unusable bit and the flagged mask are set
Outcome of slot s     FILLING becomes FILLED or DAMAGED and the flags are ORed
                      in, or FREE when the discard bit is set
i_release             At the oldest slot, FILLED or DAMAGED becomes FREE and
                      FILLING sets the discard bit. The oldest pointer moves on
                      and the used count falls by one
Kept start            The slot at the newest pointer becomes FILLING with its
                      marks cleared, the newest pointer moves on and the used
                      count rises by one
===================== ==========================================================

A release with a used count of 0 is ignored. The sequencer must not issue one.
A change of ``i_ring_slots`` moves both pointers to slot 0 and clears the used
count in the cycle in which it is seen, so a start in that cycle (such as the
first cycle after reset) takes slot 0. The register file accepts a
``RING_SLOTS`` write only while every slot is FREE and no acquisition is
pending or in flight (interface datasheet, section 4.1).

4. AXI manager
==============

4.1 Ports
---------

The manager has the ports in the following table. Client arrays are indexed by
``wclient_e`` and ``rclient_e``.

=================== ===== ============================ =====================================
Port                Dir   Width                        Description
=================== ===== ============================ =====================================
i_clk, i_rst_n      in    1                            Clock and reset
i_aw_valid          in    NUM_WCLIENTS                 Write request per client
i_aw                in    NUM_WCLIENTS x axi_ax_t
o_aw_ready          out   NUM_WCLIENTS
i_w_valid           in    NUM_WCLIENTS                 Write data per client
i_w                 in    NUM_WCLIENTS x axi_w_t
o_w_ready           out   NUM_WCLIENTS
o_b_valid           out   NUM_WCLIENTS                 Write response, no ready
o_b                 out   NUM_WCLIENTS x axi_b_t
i_guard             in    NUM_WCLIENTS x 3 x           Write windows per client
                          guard_win_t
o_guard_fault       out   1                            Pulse: a burst failed its guard
o_guard_client      out   2                            Client of that burst
i_ar_valid          in    NUM_RCLIENTS                 Read request per client
i_ar                in    NUM_RCLIENTS x axi_ax_t
o_ar_ready          out   NUM_RCLIENTS
o_r_valid           out   NUM_RCLIENTS                 Read data, no ready
o_r                 out   axi_r_t                      Shared by every read client
o_axi_*, i_axi_*                                       AXI4 manager port of the top level
=================== ===== ============================ =====================================

4.2 Arbitration and IDs
-----------------------

Each cycle the manager accepts at most one write request and one read request,
from the lowest-numbered client that presents one and is eligible. An accepted
write request spends the next cycle in the guard stage, where the write guard
(section 4.5) is evaluated against the windows of its client as they were in
the cycle of acceptance. Priority is fixed and a lower client can be held off
for as long as a higher one keeps requesting. A write client is eligible when
its share of the outstanding budget (section 4.3) is not used up, its previous
request is not in the guard stage, its pending queue (section 4.4) is not full
and it has no guard fault waiting (section 4.5). A read client is eligible
when fewer than 16 read bursts are outstanding.

The write ID on AXI is the client's own ``WR_ID_*``. The read ID is the
client's ``id`` field, which must be ``RD_ID_DESC`` for the descriptor client,
``RD_ID_COMP`` for the compounder and ``RD_ID_DMA_BASE`` to 7 for the DMA.
``AWSIZE`` and ``ARSIZE`` are 5 and ``AWBURST`` and ``ARBURST`` are INCR.
The length is the client's. Clients must keep bursts within 16 beats and
4 KiB pages.

4.3 Outstanding bursts
----------------------

A write burst counts from the cycle its request is accepted from the client
until its response is delivered to the client. A read burst counts from the
cycle its request is accepted until its RLAST beat arrives. Each count stays
at or below 16, so the AXI port never has more than 16 bursts outstanding in
either direction. Write clients other than the acquisition writer are
eligible only while fewer than 8 write bursts are outstanding
(``ACQ_RESERVE`` in ``rdg_axi_pkg``), so the writer can always start a whole
group.

4.4 Write data order
--------------------

Each write client has a pending queue of four accepted bursts, faulted ones
included, in its own order. The W channel carries one burst at a time. When it
is free, or in the cycle of the last beat of the current burst, the manager
selects the next burst among the clients whose pending queue is not empty and
whose first W beat is valid, with the fixed priority of section 4.2. The AW
request of the selected burst enters the AXI AW queue in the same cycle, so
AXI sees the write data in AW order. A client whose data is not ready never
holds the W channel, and the acquisition writer waits for at most the rest of
the burst already on it.

The manager counts the beats and drives ``WLAST`` on beat ``len``. The
client's ``last`` bit must agree, which an assertion checks. W beats may
reach AXI before their AW request, as AXI allows. A lower client can be held
off the W channel for as long as a higher one keeps its data ready.

4.5 Write guard
---------------

A burst of ``len + 1`` beats at ``addr`` passes the guard when it stays inside
its 4 KiB page and, for at least one of its client's windows, ``en`` is 1,
``addr >= base`` and its last byte ``addr + 32 (len + 1) - 1`` is below
``limit``. Only the page offset of the last byte is added, so a burst that
leaves its page fails instead of wrapping. A burst that fails is never issued
on AXI.
The manager still takes its W beats from the client and drops them, pulses
``o_guard_fault`` with the client number, and returns a B response with
SLVERR to the client.

That response keeps the client's response order. It is delivered only after
the W beats of the burst have been taken and every earlier burst of the client
has its response. Until then the client is not eligible, so at most one guard
fault per client is waiting.

4.6 Responses
-------------

A B response is routed by BID to the client of that write ID, and R beats by
RID to the descriptor client (0), the compounder (1) or the DMA (2 to 7).
Both are registered, so a client sees its response one cycle after AXI does.
``o_r`` carries the beat to every read client, and only the addressed
client's ``o_r_valid`` is high. A response with a write ID of 4 or more is
dropped, and an assertion fires.

4.7 Latency
-----------

The cycle counts of the following table hold with an idle manager and ready
AXI, and for a write they assume that the client's first W beat is valid by
the cycle after its request was accepted. A read request accepted from a
client in cycle ``T`` appears on AXI in cycle ``T + 1``, and a write request
in cycle ``T + 3``.

================================================ =========
Path                                             Cycles
================================================ =========
Client AW accepted to AXI valid                  3
Client AR accepted to AXI valid                  1
Burst's AW accepted to its first client W ready  3
Client W beat accepted to AXI WVALID             1
AXI B or R beat to the client                    1
Last W beat of a faulted burst to its B          2
================================================ =========

The manager sustains one AW, one W beat, one AR and one R beat per cycle. A
single client can have one AW request accepted every two cycles.

5. Reset
========

While ``i_rst_n`` is low, and in the cycle it is sampled low, every ready and
valid output of the writer and the manager is low, and the writer ignores the
DDC. Reset empties every queue, clears the slot table to FREE with both
pointers at 0, and restarts the acquisition number at 0. Bursts in flight are
abandoned, because the memory is reset with the block. The first cycle with
``i_rst_n`` high is a normal cycle in which a client request can be accepted.

6. Assertions
=============

The RTL carries the concurrent assertions in the following table, with
assertions on in every test.

================ ======================================================================
Module           Property
================ ======================================================================
rdg_slot_table   Slots from oldest to newest are used and the used count matches the
                 pointers. Only a FILLING slot carries the discard bit. An outcome only
                 reaches a FILLING slot. No release with an empty ring
rdg_acq_writer   The input order of section 2.2, with every beat inside the record and
                 never in the cycle of a start, end or abort. Legal L. The slot of every
                 issued burst is FILLING. The writer's outstanding count stays within 0 to 16 and a
                 response never arrives with none outstanding. Handshake stability on
                 its AW and W outputs. The job queue never overflows, and no job is
                 queued before its slot address is known
rdg_acq_track    A slot is only taken when the writer no longer tracks it
rdg_acq_header   A header closes only while the snapshot is free
rdg_acq_pace     At most one event per cycle from the DDC, no push into a full queue,
                 no two beats in consecutive cycles, and no start, end or abort held
                 in the queue past its 4-cycle delay
rdg_acq_collect  No beat in two consecutive cycles
rdg_axi_mgr      AXI valid held until ready with the payload stable (AW, W, AR). At
                 most 16 bursts outstanding each way. The client's last bit agrees with
                 the beat count. Client IDs, lengths and 4 KiB pages are legal. No
                 response for an unknown write ID. The guard stage never pushes into
                 a full pending queue and the W selection never into a full AW
                 queue. No other client takes a burst of the writer's reserve. A
                 burst is selected only when the W channel is free or at the last
                 beat of the current burst, and the writer is never passed over at
                 a selection. A client holds its request until it is accepted
================ ======================================================================

7. Unit tests
=============

The writer testbench (``dv/units/acq``) drives the DDC interface and plays
the AXI manager with random ready, in-order responses of random latency and
injected error responses. It acts as the sequencer and releases the oldest
slot once it has an outcome. For every FILLED slot it compares every word of
the record and of the header in its memory model with values computed from
the acquisition number, channel and sample index and from the overrange pulses
it drove. For every outcome it checks the state, flags, number and length of
the entry, that the acquisition had ended or stopped, and that no response was
still missing. It counts the three events against its own expectation. The
manager testbench (``dv/units/axi``) runs four random write clients and three
random read clients against an AXI memory that reorders responses across IDs,
and checks data, response codes, routing, per-client order, priority, guard
pulses, the outstanding peak and reset behaviour. Both testbenches change
the inputs of the design only at the falling clock edge and sample its outputs
two time units later, so their processes at the rising edge never race the
design. The tests are listed in the following table. All of them passed in
the simulator and with Verilator 5.052 when this document was last revised.

=================== ===================================================================
Test                Case
=================== ===================================================================
acq_basic           Eight acquisitions of random L, 80 % ready, latency up to 40
acq_basic_fast      Ready always high, short latency
acq_basic_slow      60 % AW ready, 70 % W ready, latency up to 120
acq_long_1024       Three records of 1,024 samples
acq_one_slot        A ring of one slot, released quickly
acq_drop            Two slots and no release, so two starts are dropped, then recovery
acq_abort           Abort with lost sync, restart by a start, short frame at the end,
                    abort right after a start
acq_overflow        AW held off until the double buffer overflows
acq_slverr          SLVERR on a data burst and DECERR on a header burst
acq_release_filling Release of a FILLING slot that then fills, and of one that aborts
acq_reset           Reset in mid-acquisition, then a start in the first cycle after it
acq_health          With channel health built: every header word and the slot marks
                    against energies, median and marks computed from the samples
                    (also slow memory, and SLVERR and DECERR)
acq_chain_gap       Ingest, DDC, pace queue and writer driven from the AFE port:
                    back-to-back records of L = 64 at the least gap, with overrange
                    on every lane in every cycle and then at random. Header overrange
                    counts, hot mask and flagged count against the DDC model
acq_chain_restart   As above, with a start pulse at each of the 16 slot offsets of a
                    block aborting a record, so the next record begins 2 to 5 cycles
                    after the abort, and lost sync at each frame of a block
acq_chain_blank     The restart case with ``ACQ_BLANK`` 5
acq_chain_power_up  The back-to-back case after a one-cycle reset from a random
                    two-state start
axi_random          Random traffic on every client, 10 % guard faults, error responses
axi_random_slow     40 % ready, latency up to 100
axi_full_ready      Ready always high
axi_outstanding     Latency of 150 to 250 cycles, so 16 bursts are outstanding each way
axi_faults          40 % guard faults
axi_no_errors       No guard faults and no error responses
axi_reset           Reset in mid-traffic, then a write request in the first cycle after it
axi_acq_load        Client 0 asks for eight 16-beat bursts every 256 cycles while the
                    other three keep full bursts ready, 70 % ready. Each group must
                    have all its data taken within 256 cycles of its request
=================== ===================================================================

8. Synthesis
============

The AXI manager was synthesized alone at the slow corner with
``make synth SYNTH_TOP=rdg_axi_mgr SYNTH_LIST=rtl/axi/axi.f SYNTH_PARAMS=``.
It has 12,540 cells, of which 2,349 are registers, in 0.205 mm2. The pending
queues account for most of the growth. The worst slack before layout repair
is +0.03 ns at 12.5 ns, on the combinational path from a client's
``i_aw_valid`` through the write grant to another client's ``o_aw_ready``.
The writer has not been synthesized on its own.

9. Limits
==========

The following points are known and accepted for this revision.

* The flags of the end or abort pulse of an acquisition that was already
  stopped are not recorded in its slot.
* After an acquisition stops, W beats of its bursts that were already accepted
  can carry data of the next acquisition, because its halves are released at
  once. Only the stopped slot, which ends DAMAGED, receives them.
* The writer issues at most one AW request every two cycles. A group needs one
  every 32 cycles, so this does not limit throughput.
* The service of section 2.9 is derived, not measured at its limit. The test
  ``axi_acq_load`` runs at 70 % random W ready. Run by hand at 60 %, which is
  below the stated service, it missed the 256-cycle budget by 4 and 7 cycles
  with seeds 12 and 13 and met it with seed 11.
* ``axi_acq_load`` uses model clients. The writer and the manager together
  under engine traffic are exercised only by the top-level tests.
* While an acquisition runs, the engine's writes get what the writer leaves
  of the W channel, at most 0.3 beats per cycle at 80 % ready, and a client
  other than the writer can wait on the W channel for as long as a higher
  one keeps its data ready.
* The slack of the manager after synthesis is +0.03 ns, on the write grant.
