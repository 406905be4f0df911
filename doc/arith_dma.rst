==============================
Tiled DMA
==============================

1. Design
=========

The tiled DMA moves one matrix per pass between memory and the element stream
of the engine. It has two independent sides. The read side (``rdg_dma_rd``)
walks the tiles of its source matrix, issues two 16-beat read bursts per tile,
puts the returning beats in order in a reorder buffer (``rdg_dma_rob``) and
passes each tile through a double-buffered corner turn (``rdg_corner_turn``)
that delivers the element stream, with zeros after the matrix extent. A second
corner turn takes the odd tile of each pair when the pass reads paired tiles.
The write side (``rdg_dma_wr``) takes the element stream of the pass, collects
16 lines by 16 positions in a third corner turn and writes each of these
tiles as two 16-beat bursts.

.. code-block:: text

   AR <-- walk --> tag queues      corner turn 0 (even)  stream out
   R  ------------> reorder buffer ---> corner turn 1 (odd) ---> + zeros
                    8 x 16 beats

   stream in ---> corner turn (lanes in, rows out) ---> W
                  strip walk ---> AW                  B ---> done

The matrices use the tile format of the interface datasheet (section 7.1).
Element ``(r, q)`` of tile ``(R, Q)`` of a matrix with ``C`` columns is at
``base + (R C / 16 + Q) * 1024 + 64 r + 4 q``. A beat holds eight elements of
one tile row, so beat ``k`` of a tile (``0 <= k < 32``) holds row ``k div 2``
and columns ``8 (k mod 2)`` to ``8 (k mod 2) + 7``. Burst 0 of a tile holds
rows 0 to 7 and burst 1 rows 8 to 15.

Both sides follow the per-pass control convention of the engine units. The
configuration inputs must be stable from the start pulse until the done pulse.
A start pulse is taken only while the side is idle.

2. Read walk
============

2.1 Lines and tiles
-------------------

The read side derives the walk from its configuration as the following table
lists. ``i_rd_by_col`` selects whether a line is a row or a column of the
matrix. ``M`` is the number of matrix lines and ``E`` the extent of a line.

=================== ==================== ======================
Quantity            Lines are rows       Lines are columns
=================== ==================== ======================
Matrix lines ``M``  ``i_rd_rows``        ``i_rd_cols``
Extent ``E``        ``i_rd_cols``        ``i_rd_rows``
Matrix strip ``m``  rows 16m to 16m+15   columns 16m to 16m+15
Tile ``t`` of strip tile ``(m, t)``      tile ``(t, m)``
Tile step           1 KiB                ``64 i_rd_cols`` bytes
Strip step          ``64 i_rd_cols``     1 KiB
=================== ==================== ======================

A pass has ``S = i_rd_lines / 16`` strips, and ``i_rd_lines`` is ``M`` or
``2 M``. Strip ``s`` of the pass reads matrix strip ``m = s mod (M / 16)``,
so a pass of ``2 M`` lines reads the matrix twice (pass 1 reads the record
once per half-grid). Each strip has ``T = E / 16`` real tiles and
``P = i_rd_line_len / 16`` tiles in all. Tiles ``T`` to ``P - 1`` are
padding. They are never read and deliver zeros.

2.2 Paired tiles
----------------

With ``i_rd_pair`` set (lines are columns, ``i_rd_by_col`` 1), every
position of a line carries two elements, one from each half of the matrix.
Position ``p`` of line ``q`` carries element 0 ``(p, q)`` and element 1
``(i_rd_rows / 2 + p, q)``. The extent of a line is then ``E = i_rd_rows / 2``
positions, which must be a multiple of 16. Each strip has ``T = E / 16``
pairs of tiles, read in the order tile ``(0, m)``, tile ``(T, m)``, tile
``(1, m)``, tile ``(T + 1, m)`` and so on. The odd tile of a pair is at the
even tile's address plus ``i_rd_pair_ofs``, which must be
``(i_rd_rows / 2) * i_rd_cols * 4`` bytes. Pass 3 reads M2 this way, so that
element 0 holds the even bin and element 1 the odd bin of the 2N grid at the
same position.

2.3 Bursts
----------

Bursts are issued strip by strip in increasing order, and within a strip tile
by tile in the order of sections 2.1 and 2.2, burst 0 before burst 1. The
bursts of tile ``t`` of pass strip ``s`` are at the following addresses, with
``m = s mod (M / 16)``, and ``b`` the burst of the tile.

=================== =======================================================
Walk                Address of burst ``b``
=================== =======================================================
Rows                ``base + 64 C m + 1024 t + 512 b``
Columns             ``base + 1024 m + 64 C t + 512 b``
Columns, paired     ``base + 1024 m + 64 C (t div 2) + (t mod 2) i_rd_pair_ofs
                    + 512 b``
=================== =======================================================

Here ``C`` is ``i_rd_cols``. Every burst has ``len`` 15, and burst ``k`` of
the pass (counted from 0) uses ID ``RD_ID_DMA_BASE + (k mod 6)``. Addresses
are computed by adding the steps, and the paired offset by one adder before the
AR register, with no multiplier. Because the base is 1 KiB aligned, no burst
crosses a 4 KiB boundary. A pass issues exactly ``2 S T`` read bursts, or
``4 S T`` when paired.

A burst is loaded into the AR register only when a slot of the reorder buffer
is free, and the slot is reserved in that cycle. The first AR is presented two
cycles after the start pulse. One burst can be loaded every cycle, so the
eight slots (128 beats, four tiles) cover a 32-cycle read latency with
bursts still in flight.

3. Reorder buffer
=================

The reorder buffer holds eight slots of 16 beats of 256 bits in one
``rdg_ram_2p`` (128 words). Slots are reserved and drained in issue order
through two 4-bit pointers. Each of the six read IDs has a queue of the slots
that its bursts own, in issue order. Eight consecutive bursts put at most two
bursts on one ID, so each queue has two entries.

Read data is registered once on arrival. A beat with ID ``i`` is written at
word ``16 slot + beat``, where ``slot`` is the head of queue ``i`` and
``beat`` counts the beats of that ID's current burst. Beats of different IDs
may be interleaved at any beat. On the sixteenth beat the slot is marked
filled and the queue pops. The drain reads the oldest slot, one beat per
cycle, once it is filled, and frees it after its last beat. Read data is
therefore never refused, and the memory may return bursts of different IDs in
any order.

The drain reads a beat one cycle before it is written into the corner turn.
It does not read behind the last beat of a tile, because the other corner-turn
buffer may still be owned by the reader. The drain therefore moves 32 beats
in 33 cycles, which is faster than the stream consumes a tile. With paired
tiles the drain alternates between the two corner turns tile by tile, the
even tile to corner turn 0 and the odd tile to corner turn 1. The next tile
then never goes to the corner turn that the last beat is entering, so the
drain moves one beat per cycle without the gap, which is the rate at which
the paired stream consumes data. The reorder buffer drains in issue order,
so the even tile is always drained before its pair.

4. Corner turns
===============

4.1 Banks
---------

Each corner turn has two tile buffers in 16 banks. A bank is one 64 x 32
two-port SRAM macro (``rdg_ram_2p_macro``), of which words 0 to 31 are used,
and word ``16 u + r`` of bank ``(r + q) mod 16`` holds element ``(r, q)`` of
the tile in buffer ``u``. The macro is smaller than the 1 kbit of a bank in
flip-flops. It is used without the write holding of the RAM wrapper, because
the writer and the reader never own the same buffer, so no word is read and
written in one cycle. The
eight elements of a beat, and ``NUM_LANES`` elements along a row or a column,
then always lie in distinct banks, so one port per bank serves either side in
one cycle.

A corner turn has a row port (one beat per cycle) and a lane port
(``NUM_LANES`` elements per cycle). The read side writes rows and reads lanes,
and the write side writes lanes and reads rows. On the lane port, beat ``k``
of a tile carries slot ``j = k mod I`` and tile position ``p = k div I``,
where ``I = 16 / NUM_LANES``, and lane ``l`` carries line ``j NUM_LANES + l``.
Its element is chosen as the following table lists.

=========================== ======================= =====================
Use                         Element of lane ``l``   Tile coordinates
=========================== ======================= =====================
Read, lines are rows        line ``L``, position p  ``(L, p)``
Read, lines are columns     line ``L``, position p  ``(p, L)``
Write                       line ``L``, position p  ``(L, p)``
=========================== ======================= =====================

4.2 Ownership
-------------

The writer fills buffer ``u`` from its first beat to its last and then marks
it full. The reader drains a full buffer from its first beat to its last and
then marks it empty. Each side then moves to the other buffer. The writer
never writes a full buffer, and the reader never reads one that is not full,
so both can run in the same cycle on different buffers. The reader keeps a
two-entry output register and issues a bank read only when the register has
room, which gives one beat per cycle with a one-cycle RAM read.

5. Element stream
=================

The read side delivers ``S P 16 I`` beats per pass. Strip ``s`` comes before
strip ``s + 1``. Within a strip, beat ``k`` carries position ``k div I`` and
slot ``k mod I``. The stream fields are the following.

============== ===========================================================
Field          Value
============== ===========================================================
``o_strip``    ``s``
``o_line``     ``j NUM_LANES`` for slot ``j``
``o_pos``      position along the line, ``0`` to ``i_rd_line_len - 1``
``o_last``     1 on the beat of position ``i_rd_line_len - 1``, slot ``I - 1``
``o_data``     lane ``l``, element 0: element of line ``16 s + j NUM_LANES + l``
               at position ``o_pos``, element 1 its paired element, or 0
               when the pass is not paired
============== ===========================================================

Positions at or beyond the extent carry zero in every lane and element.
``o_rd_done`` pulses one cycle after the last beat of the pass is accepted.
The stream moves one beat per cycle while the memory keeps up. A paired beat
carries ``2 NUM_LANES`` elements, which is one memory beat of data per cycle.

6. Write side
=============

The write side expects the stream order of section 5 for a pass of
``i_wr_rows`` lines of ``i_wr_cols`` positions. Assertions check ``i_strip``,
``i_line``, ``i_pos`` and ``i_last`` against that order. Where line ``L``
position ``p`` goes is chosen by ``i_wr_split`` as the following table lists.

============== ============================ ===========================================
``i_wr_split`` Output matrix                Element of line ``L``, position ``p``
============== ============================ ===========================================
0              ``i_wr_rows x i_wr_cols``    ``(L, p)``
1              ``(i_wr_rows / 2) x          ``(L mod H, (L div H) i_wr_cols + p)`` with
               (2 i_wr_cols)``              ``H = i_wr_rows / 2``
============== ============================ ===========================================

Pass 1 writes M1 with the split set, so that half-grid ``h`` of channel ``x``
fills columns ``h B / 2`` to ``h B / 2 + B / 2 - 1`` of row ``x``. ``H`` must
be a multiple of 16. Strip ``s`` of the pass fills the ``i_wr_cols / 16``
tiles of output row strip ``s mod (H / 16)`` from tile column
``(s div (H / 16)) i_wr_cols / 16``, in increasing order. Tile ``t`` of pass
strip ``s`` is therefore written by the two bursts at the following address,
with ``b`` the burst of the tile and ``C`` the output matrix columns.

============== ================================================================
Split          Address of burst ``b``
============== ================================================================
0              ``i_wr_base + 64 C s + 1024 t + 512 b``
1              ``i_wr_base + 64 C (s mod (H / 16)) + 64 i_wr_cols (s div (H / 16))
               + 1024 t + 512 b``
============== ================================================================

Without the split the tiles of a pass are written in address order. The pass
writes exactly ``i_wr_rows i_wr_cols / 128`` bursts.

Both AWs of a tile are loaded only once the whole tile is in the corner turn,
so write data is never awaited by the AXI manager. W beats of a burst move
only after its AW has been accepted. At most 16 write bursts of the side are
outstanding, counted from the AW load to the B response. ``o_wr_done`` pulses
once every B response of the pass has been received, one cycle after the
last one. It is the barrier after which the next pass may read.

7. Errors, flush and reset
==========================

A read burst with any beat whose response is not OKAY is reported once, when
its last beat arrives, by a one-cycle ``o_err`` pulse with the first non-OKAY
response in ``o_err_resp``. A write response that is not OKAY is reported in
the same way one cycle after it arrives. From the cycle of its own error, or
of ``i_stop``, a side loads no new burst. An AR or AW already presented is
held until it is accepted, write data for accepted AWs is sent, and every
outstanding response is still taken. The read side keeps delivering the data
of the reserved bursts ahead of the failed one in issue order. A failed burst
is never drained, so it and every burst after it stay in the reorder buffer
until the flush discards them, and no beat of it reaches a corner turn. The top level connects each side's ``o_err`` to the
other side's ``i_stop``, so an error on either side stops both.

``i_flush`` stops both the walk and the stream at once. The read side drops
the contents of the corner turn and keeps taking read data until no reserved
burst is still arriving, and then frees every slot of the reorder buffer in
one cycle. The write side takes no more stream beats, sends the
write data of every accepted AW, and clears its corner turn once that is done.
``o_idle`` rises no later than four cycles after the last read beat or write
response of that side, or two cycles after ``i_flush`` when nothing is
outstanding. A new start must wait for ``o_idle``.

During reset every valid and ready output of both sides is low, including the
first cycle of reset, and all control state returns to idle. A start in the
first cycle after reset is accepted.

8. Ports
========

The read side has the ports in the following table. ``NUM_LANES`` is a
parameter (4 or 2).

================= ===== ============= ===========================================
Port              Dir   Width         Meaning
================= ===== ============= ===========================================
``i_clk``         in    1             clock
``i_rst_n``       in    1             synchronous reset, active low
``i_rd_base``     in    40            matrix base, 1 KiB aligned
``i_rd_rows``     in    12            matrix rows, multiple of 16
``i_rd_cols``     in    12            matrix columns, multiple of 16
``i_rd_by_col``   in    1             lines are columns
``i_rd_lines``    in    12            lines of the pass, ``M`` or ``2 M``
``i_rd_line_len`` in    12            padded line length, at least the extent
``i_rd_pair``     in    1             paired tiles (section 2.2)
``i_rd_pair_ofs`` in    40            byte offset of the odd tile of a pair
``i_rd_start``    in    1             start pulse
``o_rd_done``     out   1             last beat delivered (pulse)
``i_flush``       in    1             abandon the pass
``i_stop``        in    1             load no new burst
``o_idle``        out   1             idle, nothing outstanding
``o_err``         out   1             error response (pulse)
``o_err_resp``    out   2             response of the error
``o_ar_valid``    out   1             read request
``o_ar``          out   axi_ax_t      ID, address, length
``i_ar_ready``    in    1             read request accepted
``i_r_valid``     in    1             read data, never refused
``i_r``           in    axi_r_t       ID, data, response, last
``o_valid``       out   1             element beat valid
``i_ready``       in    1             element beat accepted
``o_data``        out   NUM_LANES x 2 two ``cplx16_t`` per lane
``o_strip``       out   7             strip number
``o_line``        out   4             line of lane 0 within the strip
``o_pos``         out   10            position along the line
``o_last``        out   1             last beat of the strip
================= ===== ============= ===========================================

The write side has the ports in the following table.

================= ===== ============ ===========================================
Port              Dir   Width        Meaning
================= ===== ============ ===========================================
``i_wr_base``     in    40           output base, 1 KiB aligned
``i_wr_rows``     in    12           lines of the pass
``i_wr_cols``     in    12           positions of a line
``i_wr_split``    in    1            two half-matrices side by side (section 6)
``i_wr_start``    in    1            start pulse
``o_wr_done``     out   1            every B response received (pulse)
``i_flush``       in    1            abandon the pass
``i_stop``        in    1            load no new burst
``o_idle``        out   1            idle, nothing outstanding
``o_err``         out   1            error response (pulse)
``o_err_resp``    out   2            response of the error
``i_valid`` ...   in    ...          element stream as on the read side, element 0
                                       of each lane only
``o_ready``       out   1            element beat accepted
``o_aw_valid``    out   1            write request, ID ``WR_ID_DMA``
``o_aw``          out   axi_ax_t     ID, address, length
``i_aw_ready``    in    1            write request accepted
``o_w_valid``     out   1            write data
``o_w``           out   axi_w_t      data, all strobes, last
``i_w_ready``     in    1            write data accepted
``i_b_valid``     in    1            write response, never refused
``i_b``           in    axi_b_t      ID and response
================= ===== ============ ===========================================

9. Verification
===============

9.1 Testbench
-------------

The testbench (``dv/units/dma``) connects the read side to the write side
through a gate with random stalls and serves both from a memory model with
random ready and latency that returns bursts of different IDs in random
order, optionally interleaving their beats. It checks every stream beat's
fields and every lane's value against the source matrix, the whole output
matrix after the pass, the exact number of bursts, the read ID of every
burst, that every burst lies in its matrix, that nothing moves in reset, that
no burst is loaded in or after the cycle that reports an error, and that each
side is idle within four cycles of its last response after a flush. Each
error, flush and reset test then runs a clean pass to show that the unit
recovers. The memory model returns the complement of the memory on the beats
of a failed burst, so a failed beat that reached the stream would fail the
data check. The error tests wait 300 cycles before the flush, and
``dma_err_rd_held`` fails the second burst of the first tile, which the drain
reaches at once.

The throughput tests use a fixed 32-cycle read latency and 80% ready on
every channel. They require the read pass to take at most one cycle per
stream beat plus 256 cycles of start-up, which covers a first tile that waits
behind eight bursts returned out of order. A paired beat needs a whole memory
beat, so at 80% ready the paired pass is bound by memory. Its limit is the
pass-3 budget of the architecture plan instead, 2,048 cycles per strip at
N = 512 (16,384 cycles for eight strips) plus the start-up. The new walks
are checked by the tests of the following table besides the error and
two-lane tests that use them.

======================== ========================================================
Test                     Walk
======================== ========================================================
dma_row_repeat_split     64 x 112 record read twice into lines of 128, split write
dma_col_pair_192x128     paired tiles of a 192-row matrix, interleaved returns
dma_col_pair_pad         paired tiles with padding, 50% ready
dma_err_pair_flush       read error in a paired pass, flush, clean pass
dma_l2_col_pair          paired tiles in the two-lane build
dma_l2_row_repeat_split  double read and split write in the two-lane build
======================== ========================================================

The figures below were measured by the ``dma_perf_*`` tests under
``make test``.

======================== ===== ============ ============================
Test                     Lanes Stream beats Read cycles (two passes)
======================== ===== ============ ============================
dma_perf_row_64x512      4     8,192        8,330 and 8,412
dma_perf_col_64x128      4     4,096        4,263 and 4,255
dma_perf_col_512x128     4     16,384       16,539 (one pass)
dma_perf_repeat_64x512   4     16,384       16,565 (one pass, read twice)
dma_perf_pair_768x128    4     12,288       16,089 (one pass, paired)
dma_l2_perf_col_128x64   2     4,096        4,191 and 4,194
======================== ===== ============ ============================

9.2 Oracle properties
---------------------

The corner turns and the reorder buffer are checked by the oracle-address,
oracle-data abstraction of memory. A harness (``formal/*_fv.sv``) picks one
element (tile, row and column) or one read beat (burst and beat) and its
data, and every other input differs from that data. The element must then
leave at its own output position with its own data, and no other output may
carry that data, so it is neither lost, duplicated nor misplaced. Each
property is written twice in the harness, as a clocked assertion of one
expression for the proofs and as a concurrent assertion for simulation.

The ``dma_oracle`` test runs the harnesses in the simulator with the RAM
wrappers, random stalls on every port and random data, 30 runs of 1,500
cycles with a new oracle each, on both corner turns in the four-lane and
two-lane builds and on the reorder buffer. Every run must deliver the oracle
exactly once in each harness. A second reorder-buffer harness in the same
test takes random discards (held until the buffer was empty, as the read side
holds them) and SLVERR or DECERR on one beat in 200. It may deliver its oracle
once or not at all, because a discard or an error on its burst or an earlier
one stops it, and its assertions check every drained beat and error report.

The corner turns and the reorder buffer are proved by k-induction with a free
oracle place and datum, held after reset (``make formal``, described with its
limits in *Formal proofs of the corner turns, reorder buffer and slot table*).
The same rules are concurrent assertions at the end of each unit.

9.3 Synthesis
-------------

Each side was synthesized alone by ``make synth`` with ``SYNTH_TOP`` set to
the side and a file list of ``rtl/common/common.f``, ``rtl/macros/macros.f``
and ``rtl/dma/dma.f``, under the block's constraints (60% of the period left
at every port). The results are in the following table. The read side has
two corner turns and the reorder buffer (32 and 8 macros), the write side one
corner turn (16 macros). The clock column gives the layout estimate of the
run, and the last column the worst path between registers as synthesis
reports it before any layout repair.

========== ====== ========= ========== ====== ========== ====================== ==================
Side       Lanes  Cells     Registers  Macros Area (mm2) Clock at 12.5 ns       Between registers
========== ====== ========= ========== ====== ========== ====================== ==================
read       4      15,680    1,836      40     2.67       met, 2.00 ns to spare  +1.15 ns
write      4      7,195     788        16     0.94       met, 1.23 ns to spare  +1.53 ns
========== ====== ========= ========== ====== ========== ====================== ==================

The latest path of each estimate starts or ends at a port (``i_r_valid`` into
the reorder buffer, and the corner turn into ``o_w``), where the port delay
stands for logic outside the block. Between registers the latest paths are
the read walk's early sum of the next tile address and the write side's sum
of the second-half base.

The walks count their addresses in whole tiles (read side) and whole bursts
(write side), because every base, row length and pair offset is a multiple
of a tile. The read walk sums its next tile address and its next strip
address a cycle ahead, which is safe because their operands change only at
the start and on the second burst of a tile. The step back from an odd tile
and the write side's second-half base are formed in the cycle after the
start from registered values, so no adder follows a pass input.

The last whole-design run (``make synth BUILD=default``) was made before
these changes. There the read walk's tile and strip address adders were late
by 1.92 ns and 0.69 ns and the write side's second-half base by 0.84 ns,
because the design's timing takes longer wires than a side alone. The whole
design has not been synthesized since.

9.4 Known weaknesses
--------------------

The known weaknesses of the unit and its checks are the following.

* The write side missed the clock by 1.51 ns when synthesized alone, on a
  path from the ``i_flush`` port through the AW load decision into the
  address register. The address registers now advance without the
  flush, stop and error terms, which end the pass's bursts for good, so the
  path is gone (section 9.3).

* A one-cycle late stop after a read error (a burst loaded in the cycle of
  ``o_err``) is caught only when a reorder slot is free in that cycle, which
  the error tests with 25% ready reach on some seeds only.
* The testbench builds and runs under Verilator 5.052 (four tests tried by
  hand), but no coverage has been measured.
