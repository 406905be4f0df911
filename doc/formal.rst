================================================================
Formal proofs of the corner turns, reorder buffer and slot table
================================================================

1. Design of the proofs
=======================

The corner turns (``rdg_corner_turn``), the read reorder buffer
(``rdg_dma_rob``) and the slot table (``rdg_slot_table``) are proved with
SymbiYosys on the RTL files themselves. Each unit sits in a harness in
``formal/`` that drives its inputs freely, within the rules of its neighbours,
and checks its outputs with immediate assertions. ``make formal`` runs every
proof task with a time limit of 900 s each, two at a time, and fails on a
counterexample, an undecided proof, an error or the time limit.

The corner turns and the reorder buffer are checked with an oracle address
and an oracle datum. The harness chooses a place (tile row and column, or
beat of a burst) and a datum in reset, both free, and holds them. The element
offered at that place carries the datum, and every other element carries its
complement, which stands for any other value because neither unit looks at
data. The element must then leave exactly once, at its transposed place or
its place in issue order, with the datum, and no other output may carry the
datum. The oracle element is the one at the chosen place in the first tile or
burst offered while a free pick input is high, so the proof covers every tile
and burst of an unbounded run, not only the first.

The memories are abstracted in the same way. ``formal/rdg_sram_2p_oracle.sv``
models a two-port SRAM macro that tracks only whether one word holds the
datum and where. A read of that word returns the datum, and every other read
returns the complement. A second write of the datum to another word, or a
read and write of the tracked word in one cycle, is flagged. The harness ties
the datum of every macro model to its own, one 32-bit word of the beat for
each column of the reorder buffer. The RAM wrapper and the macro wrapper are
the RTL files. The proof reader takes no concurrent assertions, so the RAM
wrapper is read from a copy of ``rtl/common/rdg_ram_2p.sv`` without its
assertion section, made in ``build/formal`` at each run.

2. Proof tasks
==============

Every proof is unbounded, by k-induction at depth 3 (depth 4 for the slot
table). The harness carries the invariants that the induction needs as further
assertions, so they are proved as well. The following table lists the tasks of
``make formal`` with their run times in one run of the target, two tasks at a
time on a shared machine. That run took 9 min 10 s and 13 min 15 s of
processor time. In an earlier run, while other jobs held the machine at a load
of 50 to 65, the same tasks took 23 min 42 s and ``rob:progress`` reached the
limit of 900 s with a third of a core. The reorder-buffer tasks need 190 s to
261 s of processor time each.

======================== ======================= ======== =========== =======
Task                     Unit and build          Engine   Method      Time
======================== ======================= ======== =========== =======
rob:oracle               reorder buffer          Bitwuzla k-induction 209 s
rob:progress             reorder buffer          Bitwuzla k-induction 286 s
corner_turn:rd4          read turn, four lanes   Bitwuzla k-induction 6 s
corner_turn:wr4          write turn, four lanes  Bitwuzla k-induction 10 s
corner_turn:rd2          read turn, two lanes    Bitwuzla k-induction 5 s
corner_turn:wr2          write turn, two lanes   Bitwuzla k-induction 10 s
corner_turn:rd4_progress read turn, four lanes   Bitwuzla k-induction 11 s
corner_turn:wr4_progress write turn, four lanes  Bitwuzla k-induction 19 s
corner_turn:rd2_progress read turn, two lanes    Bitwuzla k-induction 8 s
corner_turn:wr2_progress write turn, two lanes   Bitwuzla k-induction 13 s
corner_turn:rd4_cover    read turn, four lanes   Bitwuzla cover       12 s
rob:cover                reorder buffer          Bitwuzla cover       259 s
slot_table:prove         slot table, ring 1 to 4 Bitwuzla k-induction 4 s
slot_table:cover         slot table, ring 1 to 4 Bitwuzla cover       6 s
======================== ======================= ======== =========== =======

The three reorder-buffer tasks cover the discard and the error responses as
well, so the list has no separate task for them.

The cover tasks show that the proofs are not vacuous. The oracle leaves the
read corner turn at step 35 and the reorder buffer at step 20. In the reorder
buffer an error is reported for the oracle burst at step 19, and the oracle
beat of a burst dropped by a discard arrives and the buffer is empty again at
step 20. A slot of the slot table is paired, released and dropped. The cover
task of the reorder buffer keeps its traces as Yosys witness files and writes
no VCD, which took minutes for each trace. The bounded check ``rob:bmc`` (23
steps) is run only for the planted faults of section 5, and is not part of
``make formal``.

2.1 Corner turns
----------------

The read turn takes rows and gives lanes, and the write turn takes lanes and
gives rows, each with transposition chosen freely in reset and held. Input
valid, output ready and flush are free in every cycle. A beat taken in the
cycle of a flush is dropped with the rest, and the oracle is then no longer
expected. The harness counts tiles modulo four on each side, which names the
tiles in flight apart, because two full buffers and the last beats of a third
tile in the skid make three.

The assertions are the following.

============== ===========================================================
Assertion      Rule
============== ===========================================================
a_oracle       At every output beat, an element equals the datum exactly when
               it is the oracle element at its transposed place
a_none         Before the oracle enters and after it has left or was
               flushed, no output element equals the datum
a_no_early     No beat leaves from a tile that has not fully entered
a_single       No macro stores the datum in a second word
============== ===========================================================

The induction holds with these invariants: the harness and unit beat counters
agree, the number of full buffers follows from the tile counters, the read
base of the pending read matches its beat, the skid and the pending read hold
the datum only at the oracle beat, the bank ``(row + column) mod 16`` holds
the datum at ``{buffer, row}`` from its write until it is read, and a stale
copy after the oracle left is rewritten before the reader returns to it.

2.2 Reorder buffer
------------------

Bursts are issued on the six read IDs in turn, as the read walk issues them,
whenever the buffer has a free slot and the discard is low. Beats return in
order within an ID and in any order and interleaving across IDs, at any time,
and each beat carries a free response of OKAY, SLVERR or DECERR. EXOKAY is
left out, because the block issues no exclusive access. The drain request is
free. Every other beat differs from the oracle beat in each 32-bit word,
because each macro column compares its own word.

The discard is free in every cycle, including while bursts are outstanding,
while a slot is partly drained and in the cycle in which a burst completes.
The harness keeps only the two rules of the read side (*Tiled DMA*, section
7, and ``rdg_dma_rd``): no burst is issued while the discard is high, and the
discard falls only after a cycle in which the buffer was empty. A discard
drops every burst issued before it. While it is high the harness restarts
its count of bursts and beats in issue order, and an oracle burst whose last
beat has not been drained is marked dropped. Its beat must then never be
drained, whether it arrives before, during or after the discard. A burst
with an error response on any beat is never drained, and it holds the drain
until the discard.

============== ===========================================================
Assertion      Rule
============== ===========================================================
a_oracle       While the oracle burst is in the buffer, each drained word
               equals the datum exactly when the beat is the oracle beat at
               its place in issue order since the last discard and the
               oracle burst had no error response
a_none         Before the oracle burst is issued, after it has left and
               once it has been dropped, no drained word equals the datum
a_report       ``o_err`` is high exactly in the second cycle after the last
               beat of a burst with an error response arrives, and
               ``o_err_resp`` then holds the first error response of that
               burst
a_empty        While the discard is high and every issued burst has
               delivered its last beat, the buffer is empty within two
               cycles
a_single       No macro column stores the datum in a second word
============== ===========================================================

Because the oracle burst and beat are free, these assertions give the four
rules of a discard or an error for every burst and beat. No beat of a burst
issued before a discard is drained after it (``a_none`` once the oracle is
dropped). After the discard has taken effect, the oracle beat of a later
burst leaves exactly once at its place (``a_oracle``). Every burst with an
error response is reported once, against its own burst, and never drained as
data (``a_report``, and ``a_oracle`` with a failed oracle burst). The buffer
is empty no later than two cycles after the first cycle in which the discard
is high and the last beat of every issued burst has arrived (``a_empty``),
which is one cycle for the last beat to pass the read data stage and one for
the drop of every slot.

The invariants state that each queued burst holds its reserved slot, that
bursts on one ID were issued six apart so an ID never queues more than two,
that the queues, beat counters, response registers and pointers of the
harness and the unit agree, that the pending count of the unit equals the
reserved slots not yet filled, and where the oracle beat is (read data stage,
write holding register of the RAM wrapper, macros, read data). A dropped
oracle burst keeps its slot, and the discard stays high, until the unit
frees every slot. After that the stale word is treated as after a normal
drain, and it is rewritten before its slot is drained again. The failed bit
of the oracle slot equals the error state of the oracle burst once the burst
has completed. The write holding register of the RAM wrapper has no reset,
so it is assumed empty at power-up. A write from it at the first edge could
only put arbitrary data into a word that is written before it is read.

2.3 Slot table
--------------

The ring size is chosen in reset from 1 to 4 and held, with the 16-entry table
of the package. Starts, outcomes, marks and releases are free, within the
rules of the writer and the sequencer: an outcome only reaches a FILLING slot
and a release only comes with a used slot. A job pairs with the oldest slot
once it is FILLED and holds it until the next release.

================== =======================================================
Assertion          Rule
================== =======================================================
a_start_free       A kept start goes only into a FREE slot
a_paired           The paired slot stays FILLED, unchanged and oldest until
                   its release
a_dropped          A slot released while FILLING never becomes FILLED
a_pointers         The newest pointer is the oldest pointer plus the used
                   count, modulo the ring size
a_used_bound       The used count never exceeds the ring size
a_in_range         Slots in the used range are taken and without a discard
                   bit, and the others are FREE or FILLING with one
================== =======================================================

3. Progress
===========

The progress proofs are the same harnesses compiled with ``PROGRESS``, with
their own tasks. The consumer is assumed ready at least once in every
``READY_GAP`` = 4 cycles (corner turn) and the drain requested at least once
in every ``DRAIN_GAP`` = 2 cycles (reorder buffer). The following table gives
the bounds that are proved, by k-induction.

======================== ========================================= ==============
Task                     Rule                                      Bound (cycles)
======================== ========================================= ==============
corner_turn:rd4_progress An element leaves within the bound of     528
                         the cycle its tile is complete
corner_turn:wr4_progress Same, write turn with four lanes          272
corner_turn:rd2_progress Same, read turn with two lanes            1,040
corner_turn:wr2_progress Same, write turn with two lanes           272
rob:progress             The oracle burst is handed on within the  260
                         bound of the cycle when it and every
                         burst issued before it since the last
                         discard have arrived without an error
                         response
======================== ========================================= ==============

The progress tasks leave out the data checks (the stored words, the read data
and ``a_single``), which the bounds do not depend on, and keep every control
invariant of the oracle proofs. The corner-turn bound is ``READY_GAP x (2 x OUT_BEATS + 4)``. Once a tile is
complete, at most ``2 x OUT_BEATS + 2`` beats leave up to its last one (the
last two beats of an older tile in the skid, a full tile, and the tile
itself), each needs one ready cycle, and the skid refills in at most two
cycles, which can waste two more. An element cannot leave before its tile is
complete, since the tile is transposed. The reorder-buffer bound is
``DRAIN_GAP x (8 x 16 + 1) + 2``, which allows every beat of the eight slots
and one request that finds the head slot filled a cycle late. The induction
invariant counts the cycles still needed against the cycles left. Discards
and error responses are free in the progress proof of the reorder buffer as
in its oracle proof. A failed burst holds the drain by design, so the bound
is claimed only when no burst up to the oracle one has an error response,
and a discard ends the claim. A failed burst issued after the oracle one does
not delay it. The empty bound of a discard (``a_empty``, two cycles) is
proved in both tasks.

4. Assertions in simulation
===========================

Each property is also a concurrent assertion at the end of its unit, run by
the unit's tests (``make test UNIT=dma`` and ``make test UNIT=acq``) and by
the top-level tests. The corner turn draws a random place for every tile,
keeps the element written there and checks that it leaves once at its place
(``a_oracle_place``, ``a_oracle_once``) and that a complete tile leaves
within ``OUT_BEATS + 4`` cycles in which the consumer is ready
(``a_oracle_progress``). The reorder buffer draws a random beat for every
slot and checks its place and count (``a_oracle_place``,
``a_oracle_arrived``, ``a_oracle_once``), and that a burst completed at the
head slot without an error is offered for drain in the next cycle
(``a_hand_on``).

The discard and error rules of the reorder buffer are checked against a
model of the bursts kept from the read channel, not from the unit's own
queues. Each burst is tagged with the discard epoch in which it was issued,
and its first error response is gathered from the beats on ``i_r``. The
following table lists these assertions.

===================== ======================================================
Assertion             Rule
===================== ======================================================
a_discard_no_alloc    No burst is issued while the discard is high
a_discard_held        The discard falls only after a cycle with the buffer
                      empty
a_beat_epoch          Each beat is written into a slot reserved in the
                      epoch of its own burst
a_drain_epoch         Only a slot reserved since the last discard is drained
a_err_report          ``o_err`` pulses exactly for each burst with an error
                      response, in the cycle after its last beat is
                      registered, with its first error response
a_err_held            No slot of a burst with an error response is drained
a_discard_empty       With the discard high and every burst returned, the
                      buffer is empty within two cycles
===================== ======================================================

The first two are the rules of the read side that the proof assumes. The
DMA flush and error tests drive discards with bursts outstanding and error
responses, and ``dma_err_rd_held`` fails a burst that the drain reaches at
once. The top-level error and abort tests do the same through the sequencer,
and ``job_abort_reorder`` aborts a job in pass 3 while the buffer holds
bursts on several IDs under a 32-cycle read latency and random ready, then
runs a clean job bit-exact against the model.

The slot table checks the start, hold, release and pointer rules of section
2.3 for every slot (``a_start_free``, ``a_filled_held``,
``a_release_filling``, ``a_discard_not_filled``, ``a_ring_used``,
``a_ring_outside``, ``a_pointers_agree``). The ``dma_oracle`` test also runs
the harnesses of the corner turns and the reorder buffer in the simulator
with random stalls and data. One copy of the reorder-buffer harness keeps the
discard low and every response OKAY and must deliver its oracle in every run.
A second copy takes random discards and error responses. In the run of seed
28 it delivered its oracle in 15 of 30 runs, through 122 discards and 95
error reports, and no assertion failed.

5. Planted faults
=================

Each property is shown to fail on a copy of the tree with one deliberate test
bug, by the rows M053 to M066 of ``dv/mutants.tsv``. Their test is a proof
task, written ``formal:JOB:TASK``, which the mutant runner runs with
``formal/run_proofs.sh``. A counterexample kills the mutant. An undecided
proof, an error or the time limit is no kill. The tasks used are bounded model
checks of the same harness without the induction invariants, to 37 steps for
the read corner turn, 23 for the reorder buffer and 10 for the slot table.
Rows M053 and M054 fault the read corner turn (a write lane shifted by one, a
read lane swapped), M055 and M056 the reorder buffer (every burst of an ID on
its first tag, beats drained in swapped pairs), and M057 to M060 the slot
table (a start into a taken slot, a discarded slot made FILLED, a release
that keeps the used count, marks written into a FILLED slot).

Rows M061 to M066 fault the discard and error rules of the reorder buffer,
with at least one row for each rule, as the following table lists. The
assertion of each row is the one that the bounded check reported failing.

====== ================================================ ==================
Row    Fault                                            Killed by
====== ================================================ ==================
M061   The head slot is drained while the discard is    a_none
       high
M062   A burst with an error response is drained        a_oracle
M063   Only the last beat's response is kept, so an     a_report
       error on an earlier beat is lost
M064   The error is reported at every beat after it     a_report
M065   A discard frees the slots but leaves the drain   a_empty
       pointer, so the buffer never empties
M066   A discard restarts the drain at beat 1, so the   a_oracle
       first burst after it is misplaced
====== ================================================ ==================

A run of the mutant runner on a table of rows M061 to M066 (unit ``dma``)
killed all six, at steps 4 to 21, after the unmutated check had passed all 23
steps in the same run. A second run on rows M055 and M056 killed both with
the present harness. An earlier run on rows M053 to M060 and M018 killed all
eight, and the M018 proof passed in that run.

A discard that frees the slots while bursts are still arriving is ruled out
by ``rob:oracle``, but no row plants it. Its late beats land in their old
slot, which the drain reaches only after the other seven slots have been
reserved and filled, far beyond 23 steps. No row faults the progress bounds or
``a_single`` on its own.

The rows proved equivalent (M018, M025, M035, M040 and M052) run their
proof scripts ``formal/mutant_m*.sh`` again in every ``make mutants``, and
such a row counts as equivalent only when its proof passes in that run. The
compounder and window scripts (M025, M040) leave the RAM wrapper a black box,
the same in both copies, since neither mutant touches it. M031 stays waived
as equivalent by reading, with the reason given in its row. M021 carries no
waiver, and a run of the mutant runner on that row alone killed it with
``stolt_steered_refill``.

6. Limits
=========

The following limits apply to the proofs as run.

* The reorder buffer is proved under the two discard rules of the read side
  (no burst issued while the discard is high, and the discard lowered only
  after the buffer was empty) and without EXOKAY responses.
* The progress bound of the reorder buffer is claimed only when no burst up
  to the oracle one has an error response, because a failed burst holds the
  drain until the discard.
* The planted faults of the reorder buffer are found by bounded checks of 23
  steps, so a fault that shows only after two full bursts or a wrap of the
  eight slots has no row (section 5).
* The slot table is proved at ring sizes 1 to 4 held after reset, and not
  across a change of ring size.
* Reset is applied in the first cycle only. Flush of the corner turn is free.
