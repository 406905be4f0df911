==================================
Ridgeline-FKM interface datasheet
==================================

.. contents::
   :depth: 2

1. Design
=========

Ridgeline-FKM forms B-mode images from steered plane-wave transmissions on a
64-element array. The acquisition path takes the AFE samples, removes the DC
offset, mixes the channels to baseband by fs/4, decimates them by four and
stores each acquisition as one record in a ring of raw-record slots in memory.
The migration engine then works job by job on records that are already in
memory. Each job migrates one steered transmission with f-k (Stolt) migration
in four passes through an FFT engine and adds the result into a coherently
compounded frame. The last angle of a frame is detected and written as an
8-bit log-compressed image.

The block diagram below shows the units and the paths between them.

.. code-block:: text

     AFE port          +--------+   +-----+   +------------+
    16 x 14 bit ------>| ingest |-->| DDC |-->| acquisition|----+
                       +--------+   +-----+   |   writer   |    |
                                              +------------+    |
                                                 slot table     |
     APB4  +-----------+      +-----------+         |           v
    ------>| registers |<---->| sequencer |<--------+     +-----------+  AXI4
           +-----------+      +-----------+               |    AXI    |<=====>
                 |                 |  passes              |  manager  |
               o_irq               v                      +-----------+
                       +-----+  +-------+  +-------+  +-------+  ^  ^  ^
                       | DMA |->| align |->| Stolt |->|  FFT  |  |  |  |
                       | rd  |  +-------+  | steer |  | lanes |  |  |  |
                       +-----+             +-------+  +-------+  |  |  |
                          ^                               |      |  |  |
                          |          +-------+     +------v--+   |  |  |
                          +----------| DMA wr|<----| steer,  |---+  |  |
                                     +-------+     | sign    |      |  |
                                                   +---------+      |  |
                                    +------------+  pass 4 rows     |  |
                                    | compounder |------------------+  |
                                    | detector   |---------------------+
                                    +------------+

The block runs on one clock, ``i_clk`` (80 MHz, four times the ADC sample
rate), and one synchronous active-low reset, ``i_rst_n``. The same reset is the
AXI ARESETn and the APB PRESETn, so the memory subsystem and the register bus
are reset together with the block. There is no other reset domain.

1.1 Builds
----------

The top-level parameters select the build. The following table lists them.

============== ======= ===============================================================
Parameter      Default Meaning
============== ======= ===============================================================
NUM_LANES      4       FFT pipelines (4 or 2), with 16 lines in flight in either case
FFT_MAX_LOG2   10      Largest axial transform, 2^FFT_MAX_LOG2 points (10 or 9)
HEALTH_EN      1       Channel health and repair
SINC_EN        1       Six-tap windowed-sinc Stolt interpolation
COMPOUND_EN    1       Compounder and detector
============== ======= ===============================================================

Three builds are maintained. The default build uses the defaults. The build
without options sets HEALTH_EN, SINC_EN and COMPOUND_EN to 0. The layout build
has two lanes and a largest transform of 512 points. The register BUILD reports
the parameters.

2. Ports
========

2.1 Port list
-------------

The top level ``rdg_top`` has the ports in the following table. Every input is
sampled on the rising edge of ``i_clk``. Every output changes only after that
edge.

===================== ===== ========= ==================================================
Port                  Dir   Width     Description
===================== ===== ========= ==================================================
i_clk                 in    1         Clock, 80 MHz
i_rst_n               in    1         Synchronous reset, active low
i_afe_data            in    16 x 14   ADC samples, lane-major, two's complement
i_afe_ovr             in    16        Overrange bit per lane
i_afe_frame           in    1         Frame strobe, high in phase 0
i_afe_acq_start       in    1         Acquisition-start pulse
i_apb_psel            in    1         APB select
i_apb_penable         in    1         APB enable
i_apb_pwrite          in    1         APB write
i_apb_paddr           in    12        APB byte address
i_apb_pwdata          in    32        APB write data
i_apb_pstrb           in    4         APB write strobes
i_apb_pprot           in    3         APB protection, ignored
o_apb_pready          out   1         APB ready
o_apb_prdata          out   32        APB read data
o_apb_pslverr         out   1         APB error
o_axi_aw*             out             AWID (3), AWADDR (40), AWLEN (8), AWSIZE (3),
                                      AWBURST (2), AWVALID
i_axi_awready         in    1
o_axi_w*              out             WDATA (256), WSTRB (32), WLAST, WVALID
i_axi_wready          in    1
i_axi_b*              in              BID (3), BRESP (2), BVALID
o_axi_bready          out   1
o_axi_ar*             out             ARID (3), ARADDR (40), ARLEN (8), ARSIZE (3),
                                      ARBURST (2), ARVALID
i_axi_arready         in    1
i_axi_r*              in              RID (3), RDATA (256), RRESP (2), RLAST, RVALID
o_axi_rready          out   1
o_irq                 out   1         Interrupt, level, active high
===================== ===== ========= ==================================================

2.2 Reset
---------

In every cycle in which ``i_rst_n`` is low the block accepts no transfer on
any port. ``o_apb_pready`` is low, every AXI valid and ready output is low,
``o_irq`` is low and the AFE inputs are ignored. These outputs are gated by
``i_rst_n`` itself, so they are low from the first cycle in which the pin is
low, before any register has taken its reset, and the SoC timing must include
the path from ``i_rst_n`` to them.

A reset returns the whole block to its idle state. Every register takes the
reset value of section 3, the counters and ``IRQ_STATUS`` are 0, the slot
table is empty, the acquisition number and ``DESC_HEAD`` restart at 0, the
AFE ingest is out of sync, the DC tracking state of every channel is 0, no
frame is open and the sequencer is idle. Memory is not touched. Records and
images written before the reset stay in memory, but no slot refers to them.

A reset in the middle of traffic abandons everything in flight. An
acquisition in progress ends with nothing recorded, because the slot table is
cleared as well. Bursts that were outstanding on AXI are not waited for,
because the memory subsystem is reset by the same signal and never returns
their responses.

The first cycle in which ``i_rst_n`` is sampled high is a normal cycle. An APB
setup phase in that cycle completes in the next cycle without a wait state.
An access phase whose setup phase fell in reset gets one wait state, because
its address is decoded again in the first cycle after reset. A frame strobe in
that cycle is the first one the ingest sees, and the port is in sync from it.
An acquisition-start pulse in that cycle is ignored, because ``CTRL.ACQ_EN``
resets to 0. The AXI outputs stay idle until software sets ``CTRL.ACQ_EN`` or
``CTRL.SEQ_EN``, and ``o_axi_rready`` and ``o_axi_bready`` are high from that
cycle on.

2.3 AFE port
------------

Four consecutive cycles carry the 64 channels of one sampling instant, so each
channel is sampled at 20 MS/s. Lane ``l`` carries channel ``4l + p`` in phase
``p`` of the frame, and phase 0 is the cycle in which ``i_afe_frame`` is high.
The port has no backpressure and the acquisition path never stalls. The
ingest registers every AFE input, so the rules below act one cycle after the
pins.

Frame alignment, lost sync, short frames, the acquisition window, blanking and
DC tracking are specified to the bit in *AFE ingest and DDC arithmetic*,
sections 3 and 4. The rules that concern the rest of the block are the
following.

* An ``i_afe_acq_start`` pulse is accepted while ``CTRL.ACQ_EN`` is 1 and the
  port is in sync. The acquisition begins at the first phase-0 cycle that is
  at least two cycles after the last accepted pulse, a gap that keeps the end
  of one record and the start of the next apart. The acquisition lasts ``4 L``
  sampling instants for a record of ``L`` output samples, where ``L`` is the
  shadowed ``ACQ_LEN`` limited to 64 to 1,024 and rounded down to a multiple
  of 16.
* A strobe in any phase other than 0 is a short frame. The port realigns to
  it and the event is counted. The acquisition in progress keeps its own slot
  schedule, so the rest of its record has its channels rotated, and it ends
  damaged.
* A missing strobe in phase 0 is lost sync. It is counted, samples are ignored
  until the next strobe, and the acquisition in progress ends at once as
  damaged. Its slot is marked damaged when its outstanding writes have
  completed.
* A start pulse during an acquisition ends the acquisition in progress as
  damaged and starts a new one, which takes a new acquisition number.
* Clearing ``CTRL.ACQ_EN`` ignores later start pulses. It neither drops a
  start that is already pending nor ends the acquisition in progress.
* The DC tracking state of each channel carries over from one acquisition to
  the next and is cleared only by reset.

2.4 APB port
------------

The APB4 completer has no wait states. ``o_apb_pready`` is high in every access
phase outside reset, and an access whose setup phase falls inside reset gets
one wait state after reset ends (section 2.2). The read data is taken in the
setup phase, so a read sees the register state of the setup cycle. A write
takes effect at the end of its access phase, so a read whose setup phase
follows it sees the written value. An unmapped read returns 0. Write strobes
are honoured byte by byte for read-write registers, and a strobe that is off
also blocks the W1C clears and W1P pulses of its byte. ``PPROT`` is ignored.

The accesses in the following table are refused. A refused access completes
with ``o_apb_pslverr`` high and has no effect. The conditions are those of the
setup phase, and a value is judged as the register would hold it after the
write strobes.

============================================ ==================================================
Access                                       Refused when
============================================ ==================================================
Any access                                   The address is unmapped or ``PADDR[1:0]`` is not 0
Write to a read-only register                Always, even with every strobe off
Write to ``RING_BASE_LO``, ``RING_BASE_HI``, ``STATUS.RING_LOCKED`` is 1 (section 4.1)
``RING_STRIDE`` or ``RING_SLOTS``
Write to ``RING_SLOTS``                      The slot count is above 16
Write to ``DESC_BASE_LO``, ``DESC_BASE_HI``  ``STATUS.SEQ_BUSY`` is 1, or ``DESC_HEAD`` differs
or ``DESC_COUNT``                            from ``DESC_TAIL`` (section 5.1)
Write to ``DESC_TAIL``                       The tail is at or above ``DESC_COUNT``
============================================ ==================================================

Every other register stores every value that fits its field, and the units
that use a field limit it where this document says so.

2.5 AXI port
------------

All memory traffic uses one AXI4 manager port with 256-bit data. Every burst is
INCR with 32-byte beats (``AWSIZE`` and ``ARSIZE`` are 5), at most 16 beats long
and never crosses a 4 KiB boundary. ``o_axi_rready`` and ``o_axi_bready`` are
high whenever the block is out of reset, because every client reserves room
for its responses before it issues a burst. At most 16 read bursts and 16
write bursts are outstanding, and the block counts a read burst as complete
at its RLAST beat. The last 8 of the 16 write bursts are kept for the
acquisition writer, so the other clients together have at most 8 write bursts
outstanding. Write data is never interleaved, and the W beats follow the order
in which the AW requests were accepted. ``AWLOCK``, ``AWCACHE``, ``AWPROT``,
``AWQOS`` and their read counterparts are not ports of the block. The
integration ties them to the values that the SoC requires for normal,
non-exclusive accesses.

Each client of the manager owns fixed IDs, as the following table lists. Read
data and write responses are routed back by ID. Responses with the same ID
arrive in order, as AXI requires. The memory may reorder responses across IDs.

============================== ======== ========= ==========================
Client                         Priority Read IDs  Write ID
============================== ======== ========= ==========================
Acquisition writer             1 (top)  none      0
Sequencer (descriptor, status) 2        0         1
Compounder and detector        3        1         2
Tiled DMA                      4        2 to 7    3
============================== ======== ========= ==========================

Requests of two clients in the same cycle are granted in the priority order of
the table. A granted write burst sends all its W beats before the W beats of
the next granted burst.

Every write burst is checked against the write windows of its client before
it is issued. The acquisition writer may write only the raw-record ring, the
tiled DMA only the running job's scratch buffers A and B, the compounder only
the running job's accumulator, B-mode and complex image buffers, and the
sequencer only the last 32 bytes of the running job's own descriptor entry, in
which it writes exactly the eight status bytes (section 6.4). A burst that does
not lie wholly inside one window of its client is never issued on AXI. Its
W beats are taken from the client and dropped, and the client receives an
SLVERR response after the responses of all its older bursts. A guard fault of
the tiled DMA or the compounder ends the running job with ERR_GUARD, one of
the acquisition writer damages its acquisition (section 4.2) and one of the
status write is a fatal error (section 6.6). The descriptor checks of section
5.3 keep every buffer inside its window, so a guard fault is not expected in
operation.

3. Register map
===============

The registers are 32 bits wide at word-aligned byte addresses. The following
table lists them with their reset values. Access types are RO (read only), RW
(read-write), W1C (write 1 to clear) and W1P (write 1 for a one-cycle pulse,
reads 0). Registers marked *acq* are copied into a shadow in the cycle in
which an acquisition begins, and those marked *frame* when a job with the
FIRST flag has paired with its record and passed the frame rule (section 6.2).
The hardware uses only the shadow. Unlisted bits read 0 and ignore writes.

================ ===== ======= ============ =================================================
Name             Addr  Access  Reset        Fields
================ ===== ======= ============ =================================================
ID               0x000 RO      0x52444746   Identification
BUILD            0x004 RO      build        [2:0] NUM_LANES, [7:4] FFT_MAX_LOG2,
                                            [8] HEALTH_EN, [9] SINC_EN, [10] COMPOUND_EN
CTRL             0x008 RW/W1P  0            [0] SEQ_EN, [1] ACQ_EN (RW),
                                            [8] ABORT, [9] SEQ_RESTART, [10] CNT_CLEAR (W1P)
STATUS           0x00C RO      0            [0] SEQ_BUSY, [1] SEQ_STOPPED, [2] ACQ_ACTIVE,
                                            [3] RING_LOCKED, [6:4] PASS, [31:16]
                                            JOB_ACQ_NUM, of the running job, or of the
                                            last job while none runs
IRQ_STATUS       0x010 W1C     0            [8:0] interrupt sources (section 8)
IRQ_ENABLE       0x014 RW      0            [8:0]
DESC_BASE_LO     0x020 RW      0            [31:7] descriptor ring base, bits 31:7
DESC_BASE_HI     0x024 RW      0            [7:0] descriptor ring base, bits 39:32
DESC_COUNT       0x028 RW      0            [12:0] ring size in descriptors (0 = off)
DESC_HEAD        0x02C RO      0            [12:0] next descriptor the hardware fetches
DESC_TAIL        0x030 RW      0            [12:0] one past the last valid descriptor,
                                            below DESC_COUNT
RING_BASE_LO     0x040 RW      0            [31:10] raw-record ring base, bits 31:10
RING_BASE_HI     0x044 RW      0            [7:0] bits 39:32
RING_STRIDE      0x048 RW      0            [23:10] slot stride in bytes
RING_SLOTS       0x04C RW      0            [4:0] slot count, 1 to 16 (0 = no ring)
ACQ_LEN          0x050 RW acq  64           [10:0] record length L
ACQ_BLANK        0x054 RW acq  0            [11:0] blanked input samples per channel
ACQ_DC_SHIFT     0x058 RW acq  8            [3:0] DC tracking loop shift
ACQ_NEXT_NUM     0x05C RO      0            [15:0] number the next acquisition start takes
SLOT_STATE       0x060 RO      0            two bits per slot, slot 0 in [1:0]
ARRAY_PITCH      0x064 RW      5033         [15:0] element pitch, 2^-24 m
ADC_RATE         0x068 RW      19531        [15:0] ADC sample rate, 2^10 Hz
HEALTH_OVR       0x06C RW acq  0xFFFF       [15:0] overrange limit, samples per record
HEALTH_DEAD      0x070 RW acq  0            [15:0] dead-element energy ratio, 2^-8
HEALTH_HOT       0x074 RW acq  0            [15:0] hot-element energy ratio, 2^-8 (0 = off)
HEALTH_IMPULSE   0x078 RW acq  0            [15:0] impulse threshold, ADC LSB (0 = off)
HEALTH_FLOOR     0x07C RW acq  0            [31:0] absolute energy floor
DET_GAIN         0x080 RW frm  0xFAF7       [15:0] signed detection level offset
DET_RANGE        0x084 RW frm  0x1996       [15:0] detection slope
CPLX_SHIFT       0x088 RW frm  0            [4:0] complex image right shift
OUT_EXP          0x08C RW frm  0            [7:0] signed output exponent of pass 4
FFT_SCHED_P1     0x090 RW      0x3E0        [9:0] stage shifts of pass 1
FFT_SCHED_P2     0x094 RW      0x3F8        [9:0] stage shifts of pass 2
FFT_SCHED_P3     0x098 RW      0x3F8        [9:0] stage shifts of pass 3
FFT_SCHED_P4     0x09C RW      0x3FC        [9:0] stage shifts of pass 4
JOB_CYCLES       0x0A0 RO      0            cycles of the last finished job, from its
                                            start to 5 cycles after the B handshake of
                                            its status write. A descriptor's job
                                            starts 12 cycles after the handshake of
                                            the last R beat of its fetch, and one
                                            fetched while a job runs starts at the
                                            later of that and 6 cycles after the B
                                            handshake of that job's status write,
                                            when that response is OKAY (section 6.4)
LAST_STATUS_LO   0x0A8 RO      0            last status word, bits 31:0
LAST_STATUS_HI   0x0AC RO      0            last status word, bits 63:32
FATAL_STATUS     0x0B0 RO      0            [7:0] fatal code, [28:16] descriptor index
FIR_COEF0..31    0x100 RW acq  0            [15:0] signed tap k at 0x100 + 4k
CNT_JOBS_DONE    0x200 RO      0            jobs ended done
CNT_JOBS_ERR     0x204 RO      0            jobs ended with an error
CNT_ACQ_DONE     0x208 RO      0            acquisitions filled
CNT_ACQ_DROP     0x20C RO      0            acquisitions dropped on a full ring
CNT_ACQ_DAMAGED  0x210 RO      0            acquisitions damaged, discarded ones included
CNT_SLOT_STALE   0x214 RO      0            older slots freed without a job
CNT_SHORT_FRAME  0x218 RO      0            short frames
CNT_LOST_SYNC    0x21C RO      0            lost-sync events
CNT_DC_SAT       0x220 RO      0            DC tracking saturations
CNT_DDC_SAT      0x224 RO      0            DDC output saturations
CNT_FFT_SAT      0x228 RO      0            FFT stage saturations
CNT_STEER_SAT    0x22C RO      0            steering rotator saturations
CNT_STOLT_SAT    0x230 RO      0            Stolt interpolator saturations
CNT_ALIGN_SAT    0x234 RO      0            input and pass-4 alignment saturations
CNT_COMP_SAT     0x238 RO      0            accumulator saturations
CNT_DET_SAT      0x23C RO      0            detector saturations
CH_SEL           0x300 RW      0            [5:0] channel of the window below
CH_OVR           0x304 RO      0            [15:0] overrange samples after blanking
CH_DDC_SAT       0x308 RO      0            [15:0] DDC output saturations
CH_DC_SAT        0x30C RO      0            [15:0] DC tracking saturations
CH_IMPULSE       0x310 RO      0            [15:0] impulse samples replaced
CH_DEAD          0x314 RO      0            [15:0] acquisitions marked dead
CH_HOT           0x318 RO      0            [15:0] acquisitions marked hot
================ ===== ======= ============ =================================================

The global counters are 32 bits and the per-channel counters 16 bits. Every
counter saturates at all ones and is cleared by ``CTRL.CNT_CLEAR``. A
saturation counter counts saturated components, so a complex element with both
parts clipped counts two. Counters of a unit that the build leaves out read 0.
Reads of *acq* and *frame* registers return the live value, not the shadow.

The registers without a shadow are read by the hardware at fixed points.
``ARRAY_PITCH`` and ``ADC_RATE`` are sampled when a descriptor is checked, which
for a prefetched descriptor is during pass 4 of the job before it.
``FFT_SCHED_Pn`` is sampled when pass ``n`` is set up. The ``DESC_*``
registers are read at every fetch decision. The ``RING_*`` registers are read
when an acquisition starts, when a descriptor is checked and when pass 1 is set
up, and the slot table follows ``RING_SLOTS`` in every cycle. Both groups are
locked while they are in use (sections 4.1 and 5.1). Software changes the
geometry and schedule registers only between jobs, because a change while a
job runs reaches the job's later passes or the next job, depending on its
timing.

Every event reaches the register file as a one-cycle pulse and is registered
there first. An event pulsed in cycle ``t`` is counted and sets its
``IRQ_STATUS`` bit at the end of cycle ``t + 1``, a read whose setup phase is
in ``t + 2`` or later sees it, and ``o_irq``, the registered OR of
``IRQ_STATUS & IRQ_ENABLE``, rises in ``t + 3``. A write to ``CTRL`` or
``IRQ_STATUS`` acts at the end of its access phase in cycle ``a``. The W1P
pulses reach the sequencer in cycle ``a + 1``. ``CTRL.CNT_CLEAR`` clears every
event pulsed up to cycle ``a - 1``, and an event pulsed in cycle ``a`` or later
is counted after the clear. A W1C write leaves its bit set if the event was
pulsed in cycle ``a - 1`` or later, and a write to ``IRQ_STATUS`` or
``IRQ_ENABLE`` reaches ``o_irq`` in cycle ``a + 2``. The SAT bit is set by every
nonzero saturation count, even when the counter is already full, and AFE_SYNC
by a short frame or lost sync.

The BUILD register reads 0x7A4 in the default build, 0xA4 in the build without
options and 0x792 in the layout build.

The register header ``include/rdg_regs.h`` is generated from the same register
description as the table above. The register unit tests take their expected
offsets, masks, access types and reset values from that description, and one
of them reads every register at the offset and reset value that the header
gives.

4. Raw-record ring
==================

4.1 Slots
---------

The raw-record ring has ``RING_SLOTS`` slots. Slot ``s`` starts at
``RING_BASE + s * RING_STRIDE``. A slot holds a 1 KiB header followed by the
record. ``RING_STRIDE`` must be at least ``1 KiB + 256 L`` bytes for the
longest record that will be taken, which software ensures. With
``RING_SLOTS`` at 0 every acquisition is dropped, and a ``RING_SLOTS`` write
above 16 is refused.

The ``RING_*`` registers are locked while the ring is in use, and
``STATUS.RING_LOCKED`` shows the lock. A write to any of them is refused
(section 2.4) while one of the following holds.

* ``CTRL.ACQ_EN`` is 1.
* An acquisition start has been accepted and its acquisition has not begun.
* An acquisition has begun and its start has not reached the slot table yet,
  or ``STATUS.ACQ_ACTIVE`` is 1.
* A slot is not FREE (``SLOT_STATE`` is not 0).
* ``STATUS.SEQ_BUSY`` is 1, because the descriptor checks compare a job's
  buffers with the ring.

Clearing ``CTRL.ACQ_EN`` neither drops a pending start nor ends the
acquisition in progress, and slots leave FILLED and DAMAGED only through the
sequencer's releases (section 4.2) or a reset. The slot table, the acquisition
writer and a job's record address therefore never see a ring change while
they use the ring. A change of ``RING_SLOTS``, which the lock allows only with
every slot FREE, moves the slot table's pointers to slot 0.

The record is a matrix of 64 rows (channels) by ``L`` columns (output samples)
of 16+16-bit complex elements in the tile format of section 7.1. The header
contains the words in the following table. Words not listed are written as 0.

========= ========================================================================
Word      Content
========= ========================================================================
0         [15:0] acquisition number, [26:16] L
1         damage flags, bit 0 short frame, 1 lost sync, 2 bus error, 3 overflow
          and 4 restarted
2 to 3    dead-channel mask (channel 0 in bit 0 of word 2)
4 to 5    hot-channel mask
6         impulse threshold ``HEALTH_IMPULSE`` of the acquisition
7         [6:0] channels above the energy floor, [14:8] flagged channels,
          [16] unusable
8 to 71   energy of channel ``c`` in word ``8 + c``
72 to 103 per-channel overrange count of the acquisition's own samples after
          blanking, 16 bits each, channel 2w in bits 15:0 of word 72 + w
104       median energy
========= ========================================================================

Words 2 to 71 and 104 are 0 in a build without channel health.

The writer writes the header after the last group of the record, and only for
an acquisition that delivered its whole record. A FILLED slot therefore holds
its header and its whole record. A DAMAGED slot may hold part of a record and
no header, and its contents must not be used. The exact burst order of the
writer is given in *Acquisition writer, slot table and AXI manager*, section
2.5.

4.2 Acquisition numbers and the slot table
------------------------------------------

Every acquisition start takes the next 16-bit acquisition number, whether the
acquisition is kept or dropped. ``ACQ_NEXT_NUM`` shows the number the next
start will take. Numbers wrap. Number ``x`` is older than ``y`` when
``(y - x) mod 2^16`` lies in 1 to 32767.

An on-chip slot table holds for each slot its state, its acquisition number,
its record length, its damage flags and a discard flag. ``SLOT_STATE`` shows
the states, which the following table defines.

========= ===== ============================================================
State     Code  Meaning
========= ===== ============================================================
FREE      0     Available to the writer
FILLING   1     The writer is storing an acquisition into it
FILLED    2     Every burst of record and header has an OKAY response
DAMAGED   3     The acquisition ended early, saw a short frame or had a burst fail
========= ===== ============================================================

The writer takes slots in ring order. At an acquisition start the next slot in
ring order must be FREE. Otherwise the acquisition is dropped. It is counted in
``CNT_ACQ_DROP``, raises the ACQ_DROP interrupt, writes nothing and leaves the
ring and the queued jobs untouched. A kept acquisition makes its slot FILLING.
The slot becomes FILLED only when every burst of the record and of the header
has an OKAY response. An error response on any of its bursts, an overflow of
the writer's collection buffer, lost sync or a restart ends the acquisition.
No further bursts of it are issued, and the slot becomes DAMAGED once all its
outstanding responses are back. An acquisition that saw a short frame writes
its whole record and header and then becomes DAMAGED as well. The writer's
errors never reach a job.

The sequencer releases slots in ring order from the oldest. A release frees a
FILLED or DAMAGED slot at once. A release of a FILLING slot sets its discard
flag instead. The writer then frees the slot when the acquisition has ended and
all its responses are back, and a discarded slot never becomes FILLED. The
sequencer's oldest pointer moves past a released slot at once. A discarded
slot whose acquisition ended damaged is counted in ``CNT_ACQ_DAMAGED`` and
raises ACQ_DAMAGED when it is freed. A discarded slot with a good outcome is
freed without an event.

4.3 Channel health
------------------

Channel health is an option (``HEALTH_EN``). Its arithmetic is given to the
bit in *Channel health arithmetic*. Impulses are detected after DC tracking
and the fs/4 mixing and before the FIR, because after the decimation filter a
single-sample spike is spread over about eight outputs and looks like an echo.
Each sample is tested against five predictions from its neighbours of the same
mixer branch (the three earlier outputs and three later inputs, two ADC
samples apart). When it departs from the median of the predictions by more
than ``HEALTH_IMPULSE``, it is replaced by a four-tap interpolation of its
neighbours, or by a prediction that leaves out a neighbour that looks like an
impulse itself. The energy of each channel is taken on the DDC output of the
repaired samples, so that spikes cannot hide a dead channel.

At the end of every complete record a channel is dead when its energy is below
``HEALTH_FLOOR`` or below ``HEALTH_DEAD`` times the median energy of the
channels not below the floor, and hot when it is not dead and its energy is above
``HEALTH_HOT`` times that median or its overrange count is above
``HEALTH_OVR``. A record with more than 32 flagged channels is unusable. The
marks go into the slot header and the slot table before the slot can become
FILLED, so a job never sees a record without its marks. A job that takes the
record masks the flagged channels in addition to those of its ``CH_MASK``, and
pass 2 replaces every masked channel by continuing the phase step of the two
good channels on either side along the channel axis. Where neither side has
two good channels next to it, the channel is interpolated linearly between its
nearest good neighbours, or takes the nearest good channel at the edges of the
array.

Without the option the health words of the slot header are 0, channels whose
``CH_MASK`` bit is 0 are zeroed in pass 2, and the impulse, dead and hot
counters stay 0.

5. Descriptors
==============

5.1 Descriptor ring
-------------------

Descriptors are 128 bytes long and sit in a ring of ``DESC_COUNT`` entries
from ``DESC_BASE``. Software owns ``DESC_TAIL`` and the hardware owns
``DESC_HEAD``. The ring is empty when they are equal, so it holds at most
``DESC_COUNT - 1`` descriptors and a ring of one entry runs nothing. While
``CTRL.SEQ_EN`` is 1, ``DESC_COUNT`` is not 0, the sequencer is not stopped
and the ring is not empty, it fetches the descriptor at ``DESC_HEAD`` with one
4-beat read burst and advances ``DESC_HEAD`` by one (modulo ``DESC_COUNT``)
when the whole descriptor has arrived with OKAY responses. ``DESC_TAIL`` is
sampled when the sequencer decides whether to fetch, so a tail write during a
fetch is seen at the next decision. The next descriptor is fetched and checked
while pass 4 of the running job runs. Clearing ``CTRL.SEQ_EN`` stops further
fetches, and the running job and a descriptor already fetched still run.

Software adds descriptors at ``DESC_TAIL`` and moves the tail forward, never
backwards. A ``DESC_TAIL`` write at or above ``DESC_COUNT`` is refused, so
every tail write is refused while ``DESC_COUNT`` is 0. ``DESC_HEAD`` moves
past an entry before its job runs, and the job writes its status word into
that entry when it ends. An entry behind ``DESC_HEAD`` may therefore be
written again only after its status word has arrived (the JOB_DONE or JOB_ERR
event of its job).

``DESC_BASE_LO``, ``DESC_BASE_HI`` and ``DESC_COUNT`` can be written only while
the ring is idle, which is while ``STATUS.SEQ_BUSY`` is 0 and ``DESC_HEAD``
equals ``DESC_TAIL``. A write at any other time is refused, so no fetch, check
or queued descriptor sees the ring move. ``CTRL.SEQ_EN`` may stay 1 for these
writes, because an empty ring is not fetched from. A ``DESC_COUNT`` write that
changes the size restarts the ring at entry 0, so ``DESC_HEAD`` and
``DESC_TAIL`` both read 0 after it and a new ring starts at ``DESC_BASE``
whatever the position of the old one. A write of the present size leaves both
where they are. Apart from this, ``DESC_HEAD`` is cleared only by reset.

5.2 Descriptor format
---------------------

The descriptor holds the fields in the following table. Multi-byte fields are
little-endian. Addresses are 64-bit fields of which bits 39:0 are used and bits
63:40 must be 0. Bits that the table does not list are ignored, except the
STATUS field, which the block overwrites.

====== ========== ==============================================================
Offset Bits       Field
====== ========== ==============================================================
0x00   15:0       ACQ_NUM, acquisition number of the job's record
0x00   16         FIRST, first angle of a frame
0x00   17         LAST, last angle of a frame
0x00   18         BMODE_EN, write the B-mode image at the end of the frame
0x00   19         CPLX_EN, write the 16+16-bit complex image
0x00   20         SINC, six-tap windowed-sinc interpolation in pass 3 (linear
                  when 0, and always linear where SINC_EN is 0)
0x04   15:0       ANGLE, signed steering angle in units of 2^-16 turn
0x04   31:16      SOUND_SPEED in m/s
0x08   10:0       REC_LEN, record length L in output samples
0x08   31:16      DEMOD, demodulation frequency as a fraction 2^-16 of the ADC rate
0x0C   10:0       BAND_LO, signed lowest bin of the band window on the 2N grid
0x0C   26:16      BAND_HI, signed highest bin of the band window on the 2N grid
0x10   63:0       CH_MASK, channel x used when bit x is 1
0x18   15:0       TIME_OFFSET, signed delay of every echo in the record, in units
                  of 2^-6 output samples (FIR group delay and transmit delay)
0x20   63:0       SCRATCH_A address
0x28   31:0       SCRATCH_A size in bytes
0x30   63:0       SCRATCH_B address
0x38   31:0       SCRATCH_B size in bytes
0x40   63:0       ACCUM address
0x48   31:0       ACCUM size in bytes
0x50   63:0       BMODE address
0x58   31:0       BMODE size in bytes
0x60   63:0       CPLX address
0x68   31:0       CPLX size in bytes
0x70   63:0       STATUS, written by the block (section 6.4)
====== ========== ==============================================================

5.3 Descriptor checks
---------------------

The sequencer checks every field before the job touches memory. The axial size
``N`` is the smallest power of two at or above ``L`` and at least 64. The
following table lists the checks in the order in which they are applied. The
first failing check names the error, and the job ends without migrating.

=============== ========================================================================
Error           Condition
=============== ========================================================================
ERR_LEN         L below 64, above 2^FFT_MAX_LOG2 or not a multiple of 16
ERR_ANGLE       abs(ANGLE) above 5461 (30 degrees)
ERR_SPEED       SOUND_SPEED below 1000 or above 2000
ERR_GEOMETRY    ARRAY_PITCH * ADC_RATE below 2^14 * SOUND_SPEED or at or above
                2^18 * SOUND_SPEED (the ratio ``rho`` of *Steering, Stolt and
                per-job constants* outside 1/4 to 4)
ERR_DEMOD       DEMOD equal to 0 or at or above 32768
ERR_BAND        BAND_LO below -N, BAND_HI above N - 1, BAND_LO above BAND_HI,
                or BAND_LO or BAND_HI + 1 not a multiple of 32
ERR_MASK        fewer than two channels in CH_MASK
ERR_ALIGN       a used buffer not aligned to 4 KiB, or address bits 63:40 not 0
ERR_SMALL       a used buffer smaller than the job needs, or ending beyond 2^40
ERR_OVERLAP     two used buffers overlap, or a used buffer overlaps the descriptor ring
                or the raw-record ring
=============== ========================================================================

The band window is given on the source grid of 2N bins, in which bin ``j``
is the baseband frequency ``j fs / (8 N)`` for the ADC rate ``fs``. Its width
is ``B = BAND_HI - BAND_LO + 1`` bins, a multiple of 32 from 32 to ``2 N``.
The buffers a job uses and the sizes it needs are listed in the following
table. ``COMPOUND_EN`` is the build option.

=========== =============================================== ===================
Buffer      Used when                                       Size needed
=========== =============================================== ===================
SCRATCH_A   always                                          512 N bytes
SCRATCH_B   always                                          512 B bytes
ACCUM       COMPOUND_EN and not (FIRST and LAST)            1024 N bytes
BMODE       COMPOUND_EN, BMODE_EN and LAST                  128 N bytes
CPLX        CPLX_EN and (LAST or not COMPOUND_EN)           512 N bytes
=========== =============================================== ===================

6. Jobs
=======

6.1 Pairing with a record
-------------------------

A job that passes its checks looks for its record at the oldest used slot of
the ring. The following rules are applied until one ends the search.

1. If no slot is used and the acquisition counter has passed the job's number
   (``ACQ_NEXT_NUM`` is newer than ``ACQ_NUM``), the record was dropped and the
   job ends with ERR_NO_RECORD. If no slot is used and the number has not been
   taken yet, the job waits until an acquisition takes it or the job is
   aborted. This wait has no bound, because it depends on the AFE and on
   ``CTRL.ACQ_EN``.
2. A slot with an older number belongs to no job. It is released and counted
   in ``CNT_SLOT_STALE``, and the search goes on.
3. A slot with the job's number that is FILLING makes the job wait. The wait is
   bounded because an acquisition always ends within ``4 L`` sampling instants
   plus the writer's drain.
4. A slot with the job's number that is DAMAGED is released and the job ends
   with ERR_DAMAGED. A FILLED slot whose record length differs from REC_LEN is
   released and the job ends with ERR_REC_LEN. A FILLED slot that channel
   health marked unusable (section 4.3), or whose flagged channels leave
   fewer than two channels of CH_MASK, is released and the job ends with
   ERR_UNUSABLE. Otherwise the job takes the slot.
5. A slot with a newer number means that the record was dropped. The job ends
   with ERR_NO_RECORD and takes nothing.

Every job uses up its number, including one that is rejected by its checks or
aborted. Since the search releases every older slot, one lost record never
shifts the pairing of later jobs. A taken slot is released when pass 1 has read
it or when the job ends.

6.2 Frames
----------

A frame is the run of jobs from one with FIRST to one with LAST. A job without
FIRST while no frame is open ends with ERR_FRAME. A job with FIRST while a frame
is open abandons the open frame. After a job of a frame ends with an error,
the later jobs of the same frame end with ERR_FRAME without migrating. The
frame rules are applied after the descriptor checks and after pairing, so a job
that fails a check reports the check's code, and a job that breaks a frame rule
still pairs with and releases its record. The frame state changes when the status write of a job
is answered. A fatal error (section 6.6) closes the open frame, so the first
job after ``CTRL.SEQ_RESTART`` must carry FIRST.

6.3 Passes
----------

A job runs four passes over its record. Pass ``P + 1`` reads nothing until
every write of pass ``P`` has its response, because AXI orders neither reads
after writes nor responses across IDs. The following table lists the passes
for a record of ``L`` samples, axial size ``N`` and a band window of ``B``
bins of the 2N grid.

==== ===================== ======= =========== =================== ============================== ======================
Pass Reads                 Lines   Transform   Writes              On input                       On output
==== ===================== ======= =========== =================== ============================== ======================
1    record, rows (64 x L) 128     N forward   M1 in A (64 x B)    zero padding L to N, half-bin  band window
                                                                   rotation of the odd half-grid
2    M1, columns           B       128 forward M2 in B (B x 128)   channel repair or mask,        none
                                                                   steering delay, time origin,
                                                                   aperture padding 64 to 128
3    M2, columns           128     N inverse   M3 in A (128 x N)   Stolt interpolation from B     (-1)^n sign
                                                                   source bins to N output bins
4    M3, columns           N       128 inverse accumulator, images halving                        alignment to OUT_EXP
==== ===================== ======= =========== =================== ============================== ======================

Pass 1 transforms every channel twice. Line ``l`` (0 to 127) is channel
``l mod 64`` of half-grid ``h = l div 64``. Half-grid 0 is the record as it
is and gives the even bins of the 2N grid. Half-grid 1 is the record with
sample ``n`` rotated by ``e^(-j pi n / N)`` and gives the odd bins. Strips 0
to 3 are half-grid 0 and strips 4 to 7 half-grid 1. Each line keeps only the
``B / 2`` bins of its half-grid that lie in the band window, in increasing
frequency. Position ``c`` of a half-grid-0 line is 2N-grid bin
``BAND_LO + 2 c``, and position ``c`` of a half-grid-1 line is bin
``BAND_LO + 2 c + 1``.

M1 and M2 store the band window as two half-grids. Column ``c`` of M1 and row
``c`` of M2 hold 2N-grid bin ``BAND_LO + 2 c`` for ``c < B / 2`` and bin
``BAND_LO + 2 (c - B / 2) + 1`` for ``c >= B / 2``. Line ``c`` of pass 2 is
column ``c`` of M1. Each half-grid is a whole number of tiles, so a pass-3
column is read as pairs of tiles, one from each half-grid, and the Stolt
column buffers take one even and one odd source bin per lane per cycle. The
kx axis of M2 and M3 stays in FFT order (0 to 63, then -64 to -1). The depth
axis of M3 and of the image is ``z = 0`` to ``N - 1``.

The line exponents of a pass are kept in a table of ``2 N_max`` entries, since
pass 2 has up to ``2 N`` lines. Without channel health, channels whose CH_MASK
bit is 0 are zeroed in pass 2. With it, every channel that is not in CH_MASK
or that is flagged in the record is repaired (section 4.3), and pass 2
takes 64 I + 19 cycles more for an interleave of I lines per lane.

6.4 Status word
---------------

Every job ends with a 64-bit status word. It is written into the STATUS field
of the job's own descriptor entry (a single-beat write to the last 32 bytes of
the entry, with the write strobes of bytes 16 to 23 of the beat only), then
copied to ``LAST_STATUS_LO`` and ``LAST_STATUS_HI``. The following table lists
its fields.

======= ================================================================
Bits    Field
======= ================================================================
7:0     CODE (section 6.5)
10:8    PASS, the last pass started (0 when none)
11      SAT, a saturation counter of the job's units was incremented
15:12   reserved, 0
31:16   ACQ_NUM of the descriptor
63:32   CYCLES, the cycles from the start of the job to the forming of
        this word, which is the cycle before the status write's AWVALID
        rises unless acquisition writes delay that write in the AXI
        manager. A descriptor starts its job 12 cycles after the
        handshake of the last R beat of its fetch, and one fetched while
        a job runs starts at the later of that and 6 cycles after the B
        handshake of that job's status write, when that response is OKAY
======= ================================================================

A count from cycle ``a`` to cycle ``b`` is ``b - a``. For example, a job
whose descriptor was fetched while no job ran, with the last R beat of the
fetch in cycle ``r`` and the first AWVALID of its status write in cycle
``w``, reports ``CYCLES = w - r - 13`` when no acquisition write delayed
that AWVALID.

6.5 Status codes
----------------

The codes are listed in the following table and in ``rdg_pkg``.

====== ================= ==================================================
Code   Name              Meaning
====== ================= ==================================================
0x00   DONE              The job completed
0x01   ERR_LEN           Record length out of range
0x02   ERR_ANGLE         Steering angle out of range
0x03   ERR_SPEED         Sound speed out of range
0x04   ERR_DEMOD         Demodulation frequency out of range
0x05   ERR_BAND          Band window out of range
0x06   ERR_MASK          Fewer than two channels
0x07   ERR_ALIGN         Buffer misaligned
0x08   ERR_SMALL         Buffer too small
0x09   ERR_OVERLAP       Buffers overlap
0x0A   ERR_GEOMETRY      Pitch, ADC rate and sound speed out of range
0x10   ERR_NO_RECORD     The record was dropped
0x11   ERR_REC_LEN       The record length differs from REC_LEN
0x12   ERR_DAMAGED       The record is damaged
0x13   ERR_UNUSABLE      Channel health marked the record unusable
0x18   ERR_FRAME         No open frame, or an earlier job of the frame failed
0x20   ERR_SLVERR        SLVERR on the job's traffic
0x21   ERR_DECERR        DECERR on the job's traffic
0x22   ERR_GUARD         A write burst outside its client's window
0x30   ERR_ABORT         Aborted by CTRL.ABORT
0x40   FATAL_FETCH       Error response on a descriptor fetch
0x41   FATAL_STATUS      Error response on a status write
====== ================= ==================================================

6.6 End bound and errors
------------------------

A job that runs its passes presents its status write on AXI within 512
cycles (``JOB_END_BOUND``) of the last response of its other memory traffic,
whether it ends DONE or with an error, at every record length and in every
build. After an abort it presents it within 512 cycles of the later of the
abort taking effect and the last response of the job's traffic. A job that
completes ends DONE once the last write response of its last pass has
arrived.

The job ends with the B handshake of its status write. When that handshake
is in cycle ``h``, ``LAST_STATUS`` and ``JOB_CYCLES`` take their new values at
the end of cycle ``h + 1``, so a read whose setup phase is in ``h + 2`` or
later sees them. The JOB_DONE or JOB_ERR event and the DESC_EMPTY event are
pulsed in cycle ``t = h + 2``, and the counters and the interrupt follow from
``t`` as section 3 gives. The next job is taken only after that handshake, so
the memory traffic of two jobs never overlaps, apart from the fetch of the
next descriptor.

Pass 4 is empty for a job that writes nothing in it, which is a job with LAST
set and both BMODE_EN and CPLX_EN clear, or, in a build without
``COMPOUND_EN``, any job with CPLX_EN clear. An empty pass 4 reads neither M3
nor the accumulator and no unit runs in it, so it adds nothing to the
saturation counters or to the SAT bit of the job. The status word still
reports PASS 4, and the job ends DONE after the last write response of pass 3.

On an error response to the job's traffic, a guard fault or an abort, the
sequencer stops issuing the job's requests, waits for every outstanding
response of the job, clears the engine's control state and writes the status
within the same bound. A job rejected by its checks or by pairing writes its
status within 512 cycles of the later of the last beat of its descriptor
fetch, the pairing decision and the end of the job before it (a descriptor
prefetched during pass 4 waits for the running job). An abort that arrives
while the per-job constants are computed takes effect when they are
complete, at most 303 cycles later, because the shared reciprocal must
not answer a flushed requester. The constants take exactly 303 cycles, 20
multiply steps of 12 cycles and two reciprocal steps of 30 cycles (the
request registers and the 27-cycle shared reciprocal of the idle Stolt unit)
with three cycles of start, setup and finish. The assertion ``a_const_cycles`` of ``rdg_job_const`` checks the
bound in simulation.

An error response on a descriptor fetch or on a status write is final. Its
code and descriptor index go into ``FATAL_STATUS``, the SEQ_STOP interrupt is
raised, it is never retried, and the sequencer stops until software writes
``CTRL.SEQ_RESTART``, which has no effect at any other time. After a fatal
fetch error ``DESC_HEAD`` still points at the failed descriptor. A fetch error
on the descriptor prefetched during pass 4 lets the running job finish and
write its status before the sequencer stops. A status write with an error
response still updates ``LAST_STATUS`` and ``JOB_CYCLES`` and raises the
JOB_DONE or JOB_ERR event of the job's own code, beside SEQ_STOP, although the
status word in memory may not have been written.

The exact order of the sequencer's steps, its pass configuration and its cycle
counts are given in *Job sequencer and engine routing*.

7. Memory formats
=================

7.1 Tiles
---------

Every matrix is stored as 16 x 16 tiles of 16+16-bit complex elements. The
real part is in bits 15:0 of each 32-bit element and the imaginary part in bits
31:16. A tile is 1 KiB, row-major inside, so element ``(r, q)`` of a tile is at
byte ``64 r + 4 q``. Tiles are row-major in the matrix, so tile ``(R, Q)`` of a
matrix with ``C`` columns is at ``base + (R C / 16 + Q) * 1 KiB``. Rows and
columns are multiples of 16. A tile is always read or written as two 16-beat
bursts.

The matrices are the raw record (64 x L, channels by samples, after the slot
header), M1 (64 x B in SCRATCH_A), M2 (B x 128 in SCRATCH_B) and M3 (128 x N in
SCRATCH_A).

7.2 Accumulator
---------------

The accumulator holds the coherent sum of the angles of a frame as 32+32-bit
complex pixels, the real part in the lower word. Four consecutive depth rows
are interleaved per pixel, so pixel ``(z, x)`` is at byte
``((z div 4) * 128 + x) * 32 + (z mod 4) * 8``, and one 32-byte beat holds
rows ``4g`` to ``4g + 3`` of column ``x``.

7.3 B-mode image
----------------

The B-mode image has ``N`` rows of 128 8-bit pixels, row-major, so pixel
``(z, x)`` is at byte ``128 z + x``. Four consecutive rows form one 16-beat
burst.

7.4 Complex image
-----------------

The complex image has ``N`` rows of 128 16+16-bit pixels, row-major, so pixel
``(z, x)`` is at byte ``512 z + 4 x``. Each row is one 16-beat burst.

8. Interrupts
=============

The interrupt sources are the bits of ``IRQ_STATUS`` in the following table.
A bit is set by its event and cleared by writing 1. An event that meets the
clear of its bit leaves the bit set, with the timing of section 3. JOB_DONE,
JOB_ERR and DESC_EMPTY are raised when the job's status write is answered.

=== ============= =========================================================
Bit Name          Event
=== ============= =========================================================
0   JOB_DONE      a job ended with DONE
1   JOB_ERR       a job ended with an error code
2   ACQ_DONE      a slot became FILLED
3   ACQ_DROP      an acquisition was dropped on a full ring
4   ACQ_DAMAGED   a slot became DAMAGED, or a discarded slot with a damaged
                  acquisition was freed
5   SEQ_STOP      the sequencer stopped on a fatal error
6   AFE_SYNC      a short frame or lost sync
7   SAT           a saturation counter was incremented
8   DESC_EMPTY    a job ended while the descriptor ring was empty and no
                  descriptor was fetched or waiting
=== ============= =========================================================

9. Arithmetic
=============

The arithmetic of every stage is specified to the bit in the unit documents,
which also give the meaning of the geometry, detection and schedule registers
of section 3. The following table lists them by title.

=============================================== ==========================================================
Document                                        Content
=============================================== ==========================================================
AFE ingest and DDC arithmetic                   AFE ingest, DC tracking, mixing, FIR, saturation
Channel health arithmetic                       impulse detection, energy, median, dead and hot marks,
                                                unusable records, channel repair
Acquisition writer, slot table and AXI manager  acquisition writer bursts, slot table, AXI manager
Tiled DMA                                       tile walks, padding, reorder and corner turns
FFT engine arithmetic                           FFT stages, twiddles, schedules, output normalization,
                                                line exponents, input alignment, pass-4 alignment
Steering, Stolt and per-job constants           NCO, sine and cosine, rotators, per-job constants,
                                                Stolt mapping, divider, reciprocal, interpolation
Job sequencer and engine routing                descriptor fetch, checks, pairing, pass configuration,
                                                error containment and status write
Compounder and detector arithmetic              accumulation, CORDIC magnitude, log table, pixels,
                                                complex image
=============================================== ==========================================================

10. Requests that meet
======================

Where two requests can meet on one address or resource, the outcome is fixed
as the following table lists. A cycle ``a`` is the access phase of the APB
write concerned, and the timing is that of section 3.

============================================== ==================================================
Case                                           Outcome
============================================== ==================================================
Register write in the cycle of a shadow load   The shadow takes the old value, and the write
                                               lands in the live register for the next load
APB read of a register that the hardware       The read returns the value of its setup cycle,
updates in the same cycle                      before the update
``CNT_CLEAR`` and a counted event              Events pulsed up to cycle ``a - 1`` are cleared,
                                               events from cycle ``a`` on are counted
W1C clear and the event of the same bit        The bit stays set for an event pulsed in cycle
                                               ``a - 1`` or later
``DESC_TAIL`` write during a descriptor fetch  Seen at the next fetch decision
``DESC_COUNT`` or ``DESC_BASE`` write during a Refused, because ``STATUS.SEQ_BUSY`` is 1
descriptor fetch
``RING_*`` write while a start is pending or   Refused, also with ``CTRL.ACQ_EN`` at 0
an acquisition runs
``RING_*`` write whose setup phase meets the   Written, and the fetched descriptor is checked
launch of a descriptor fetch                   against the written ring, which is in force
                                               before the descriptor arrives
``ABORT`` with no job running                  No effect, also on a descriptor that is fetched
                                               and waiting, which then runs
``ABORT`` while a job waits for its record     The job ends with ERR_ABORT, takes nothing and
                                               uses up its number
``ABORT`` while a rejected descriptor is       The check error is reported
decided
``ABORT`` while the per-job constants are      ERR_ABORT when they are complete (section 6.6)
computed
``ABORT`` in the cycle in which the last pass  The abort wins, and the job ends with ERR_ABORT
is seen complete                               after containment
``ABORT`` while the job writes its status      No effect, and the status reports the outcome
                                               already reached
Abort, error response and guard fault in one   The code is ERR_GUARD, then the engine's error,
cycle                                          then the compounder's error, then ERR_ABORT
A further error during containment             The first code is kept
Two jobs on one buffer                         Jobs run one after the other (section 6.6), so
                                               consecutive jobs may share buffers, and the
                                               angles of a frame share the accumulator
A job's buffer and a ring                      The job ends with ERR_OVERLAP (section 5.3)
A job's record slot and the writer             The writer writes only FREE slots, and the job
                                               holds its slot until pass 1 has read it
Status write into an entry that software       Not allowed, an entry is reused only after its
writes again                                   status has arrived (section 5.1)
Acquisition start while the writer drains      The new acquisition takes the next slot, and
                                               the bursts of the earlier one complete first
Acquisition start during an acquisition        The running one ends DAMAGED (restarted)
Acquisition start and the release of the slot  The start sees the slot state of the cycle
it needs in one cycle                          before, so the acquisition is dropped
Release of a FILLING slot by the sequencer     The discard flag is set, and the writer frees
                                               the slot after its last response
Release of a slot in the cycle of its outcome  The slot is freed at once
Start pulse in a lost-sync cycle               Ignored and counted as one lost-sync event
Write bursts of two clients in one cycle       Fixed priority (section 2.5), no interleaving
Read responses of two clients                  Routed by ID, order across IDs is free
Reset with bursts outstanding                  Abandoned, the memory is reset with the block
============================================== ==================================================

11. RAMs
========

Every RAM of the block is an instance of the one-port wrapper ``rdg_ram_1p``
or the two-port wrapper ``rdg_ram_2p``, except the banks of the DMA corner
turns, which place one 64x32 two-port macro each through the macro layer of
the wrapper (``rdg_ram_2p_macro``) and use 32 of its words. A wrapper builds an array of up to
4,096 bits from flip-flops and tiles a larger one from the SG13G2 SRAM macro
shape of smallest total area. A user may lower the flip-flop limit for one
instance. A one-port instance with ``SPLIT`` set may divide its row into a high
and a low part, each with its own macro shape, and builds the low part from
flip-flops where they are smaller. Register files that are read in parallel,
such as the slot table, and shift-register delay lines are not RAMs and are
not listed.

11.1 Default build
------------------

The following table lists the RAMs of the default build. It is read from the
RTL and the file list ``rtl/rdg.f`` at the parameters of section 1.1. Paths
are relative to ``rdg_top``, and ``[*]`` stands for every index of a lane or
bank.

================================================================== ============ ===== ======================== =====
Instance                                                           Words x bits Ports Mapping                  Count
================================================================== ============ ===== ======================== =====
``u_acq_writer.u_collect.g_bank[*].u_bank``                        256 x 32     2P    1 x 256x32               8
``u_engine.u_dma_rd.u_rob.u_ram``                                  128 x 256    2P    8 x 256x32               1
``u_engine.u_dma_rd.g_turn[*].u_turn.g_bank[*].u_bank``            32 x 32      2P    1 x 64x32                32
``u_engine.u_dma_wr.u_turn.g_bank[*].u_bank``                      32 x 32      2P    1 x 64x32                16
``u_engine.u_align.g_table[*].g_bank[*].u_bank``                   1024 x 8     1P    1 x 1024x8               4
``u_engine.u_ch_mask.g_repair.u_repair.u_buffer``                  256 x 128    2P    4 x 256x32               1
``u_engine.u_ch_mask.g_repair.u_repair.u_phase``                   256 x 48     2P    3 x 256x16               1
``u_engine.u_stolt.g_lane[*].u_lane.u_window.g_bank[*].u_bank``    1024 x 64    1P    1 x 1024x64              16
``u_engine.u_fft.g_delay[0].g_shared.u_delay``                     1024 x 288   1P    4 x 1024x64, 1 x 1024x32 1
``u_engine.u_fft.g_delay[1].g_shared.u_delay``                     512 x 288    1P    4 x 512x64, 1 x 512x32   1
``u_engine.u_fft.g_delay[2].g_shared.u_delay``                     256 x 288    1P    3 x 256x64, 2 x 256x48   1
``u_engine.u_fft.g_delay[3].g_shared.u_delay``                     128 x 288    1P    3 x 256x64, 2 x 256x48   1
``u_engine.u_fft.g_delay[4].g_shared.u_delay``                     64 x 288     1P    4 x 64x64, 1 x 256x32    1
``u_engine.u_fft.g_delay[5].g_shared.u_delay``                     32 x 288     1P    4 x 64x64, 1 x 256x32    1
``u_engine.u_fft.g_lane[*].u_lane.g_stage[6].u_bfly``              16 x 72      1P    1 x 64x64, registers     4
``u_engine.u_fft.g_lane[*].u_lane.g_stage[7].u_bfly``              16 x 36      2P    registers                4
``u_engine.u_fft.g_lane[*].u_lane.g_stage[8].u_bfly``              8 x 36       2P    registers                4
``u_engine.u_fft.g_lane[*].u_lane.g_stage[9].u_bfly``              4 x 36       2P    registers                4
``u_engine.u_fft.u_obuf.u_ram.g_bank[*].u_buffer``                 1024 x 288   1P    4 x 1024x64, 1 x 1024x32 2
``g_compound.u_compounder.u_rd.u_buffer.g_ram.u_ram``              128 x 256    2P    8 x 256x32               1
``g_compound.u_compounder.u_wr.u_buffer``                          256 x 256    2P    8 x 256x32               1
================================================================== ============ ===== ======================== =====

The FFT delay lines of 64 steps and more (stages 0 to 5) are shared by the
four lanes, with the rows of every lane side by side in one RAM per stage.
The shorter ones belong to the butterflies, ``g_paired.g_own.u_delay`` in
stage 6 and ``g_direct.u_delay`` in stages 7 to 9. A paired delay line holds
two words per row, so its depth is half the stage delay. Stage 6 keeps the low
8 bits of each row in registers.

The totals of each build are given in the following table. The macro area is
the sum of the macro areas in ``rdg_common_pkg`` and leaves out the wrapper
logic.

======= ========= ========= ================ =================
Build   1P macros 2P macros Macro area (mm2) RAM register bits
======= ========= ========= ================ =================
default 64        87        16.40            4,544
noopt   64        72        15.08            4,544
layout  38        83        11.32            1,984
======= ========= ========= ================ =================

11.2 Other builds
-----------------

The build without options has no channel repair and no compounder, so the
repair buffer and the two compounder buffers are absent. In their place the
image writer buffer ``g_image_out.u_img_out.u_wr.u_buffer`` holds 256 x 256
bits in 8 two-port 256x32 macros. The Stolt banks do not depend on SINC_EN
and are the same as in the default build.

The layout build has two FFT lanes and two Stolt lanes. It has half the Stolt
banks, and its shared FFT delay lines and output buffer banks are 144 bits
wide. Its FFT has nine stages, whose delay lines have the depths of stages 0
to 8 of the default build. The following table lists its FFT RAMs that differ
from the default build. Its repair buffer holds 512 x 64 bits in 2 x 512x32
macros and its phase buffer 512 x 24 bits in one 512x32 macro.

================================================== ============ ========================
Instance                                           Words x bits Mapping
================================================== ============ ========================
``u_engine.u_fft.g_delay[0].g_shared.u_delay``     1024 x 144   2 x 1024x64, 1 x 1024x16
``u_engine.u_fft.g_delay[1].g_shared.u_delay``     512 x 144    2 x 512x64, 1 x 512x16
``u_engine.u_fft.g_delay[2].g_shared.u_delay``     256 x 144    3 x 256x48
``u_engine.u_fft.g_delay[3].g_shared.u_delay``     128 x 144    3 x 256x48
``u_engine.u_fft.g_delay[4].g_shared.u_delay``     64 x 144     2 x 64x64, 1 x 256x16
``u_engine.u_fft.g_delay[5].g_shared.u_delay``     32 x 144     2 x 64x64, 1 x 256x16
``u_engine.u_fft.u_obuf.u_ram.g_bank[*].u_buffer`` 1024 x 144   2 x 1024x64, 1 x 1024x16
================================================== ============ ========================

11.3 FIFOs
----------

A FIFO ``rdg_fifo`` keeps its words in registers up to 4,096 bits and in a
two-port RAM above. In the default build only the compounder read buffer, which
is listed in section 11.1, is above the limit. The queue of four record
events ahead of the acquisition writer (``u_acq_pace``) is not an ``rdg_fifo``.
It shifts its entries toward the head, so that the head is always a register.
The register FIFOs of the default build are listed in the following table.

================================================================ ============ =====
Instance                                                         Words x bits Count
================================================================ ============ =====
``u_acq_writer.u_wq``                                            4 x 289      1
``u_acq_writer.u_wcmd_fifo``                                     4 x 5        1
``u_acq_writer.u_tag_fifo``                                      16 x 4       1
``u_axi_mgr.u_wr.u_awq``                                         4 x 51       1
``u_axi_mgr.u_wr.u_wq``                                          2 x 289      1
``u_axi_mgr.u_wr.g_pend[*].u_pend``                              4 x 49       4
``u_axi_mgr.u_rd.u_arq``                                         2 x 51       1
``u_engine.u_align.u_fifo``                                      5 x 278      1
``u_engine.u_ch_mask.g_repair.u_repair.u_out_fifo``              24 x 150     1
``u_engine.u_steer.u_out_fifo``                                  4 x 154      1
``u_engine.u_stolt.g_lane[*].u_lane.u_window.g_bank[*].u_queue`` 4 x 90       16
``u_engine.u_stolt.u_out_fifo``                                  4 x 149      1
``u_engine.u_fft.u_in_fifo``                                     2 x 150      1
``u_engine.u_fft.u_obuf.u_fifo``                                 8 x 150      1
``u_engine.u_sign.u_stage``                                      2 x 150      1
``g_compound.u_compounder.u_wr.u_skid``                          4 x 256      1
================================================================ ============ =====
