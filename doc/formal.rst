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
time on a shared machine. That run took 9 min 10 s and 13 min 39 s of
processor time.

======================== ======================= ======== =========== =======
Task                     Unit and build          Engine   Method      Time
======================== ======================= ======== =========== =======
rob:oracle               reorder buffer          Bitwuzla k-induction 246 s
rob:progress             reorder buffer          Bitwuzla k-induction 309 s
corner_turn:rd4          read turn, four lanes   Bitwuzla k-induction 10 s
corner_turn:wr4          write turn, four lanes  Bitwuzla k-induction 14 s
corner_turn:rd2          read turn, two lanes    Bitwuzla k-induction 8 s
corner_turn:wr2          write turn, two lanes   Bitwuzla k-induction 17 s
corner_turn:rd4_progress read turn, four lanes   Bitwuzla k-induction 14 s
corner_turn:wr4_progress write turn, four lanes  Bitwuzla k-induction 28 s
corner_turn:rd2_progress read turn, two lanes    Bitwuzla k-induction 7 s
corner_turn:wr2_progress write turn, two lanes   Bitwuzla k-induction 15 s
corner_turn:rd4_cover    read turn, four lanes   Bitwuzla cover       14 s
rob:cover                reorder buffer          Bitwuzla cover       213 s
slot_table:prove         slot table, ring 1 to 4 Bitwuzla k-induction 5 s
slot_table:cover         slot table, ring 1 to 4 Bitwuzla cover       8 s
======================== ======================= ======== =========== =======

The cover tasks show that the oracle leaves the unit (step 35 for the read
corner turn and step 20 for the reorder buffer) and that a slot is paired,
released and dropped, so the proofs are not vacuous.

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
whenever the buffer has a free slot. Beats return in order within an ID and in
any order and interleaving across IDs, at any time. The drain request is free.
The discard input is tied low. Every other beat differs from the oracle beat
in each 32-bit word, because each macro column compares its own word.

============== ===========================================================
Assertion      Rule
============== ===========================================================
a_oracle       While the oracle burst is in the buffer, each drained word
               equals the datum exactly when the beat is the oracle beat at
               its place in issue order
a_none         Before and after, no drained word equals the datum
a_no_error     No error is reported, since every response is OKAY
a_single       No macro column stores the datum in a second word
============== ===========================================================

The invariants state that each queued burst holds its reserved slot, that
bursts on one ID were issued six apart so an ID never queues more than two,
that the queues, beat counters and pointers of the harness and the unit
agree, and where the oracle beat is (read data stage, write holding register
of the RAM wrapper, macros, read data). The write holding register of the RAM
wrapper has no reset, so it is assumed empty at power-up. A write from it at
the first edge could only put arbitrary data into a word that is written
before it is read.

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
                         earlier burst have arrived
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
invariant counts the cycles still needed against the cycles left.

4. Assertions in simulation
===========================

Each property is also a concurrent assertion at the end of its unit, run by
the unit's tests (``make test UNIT=dma`` and ``make test UNIT=acq``). The
corner turn draws a random place for every tile, keeps the element written
there and checks that it leaves once at its place (``a_oracle_place``,
``a_oracle_once``) and that a complete tile leaves within ``OUT_BEATS + 4``
cycles in which the consumer is ready (``a_oracle_progress``). The reorder
buffer draws a random beat for every slot and checks its place and count
(``a_oracle_place``, ``a_oracle_arrived``, ``a_oracle_once``), and that a
burst completed at the head slot is offered for drain in the next cycle
(``a_hand_on``). The slot table checks the start, hold, release and pointer
rules of section 2.3 for every slot (``a_start_free``, ``a_filled_held``,
``a_release_filling``, ``a_discard_not_filled``, ``a_ring_used``,
``a_ring_outside``, ``a_pointers_agree``). The ``dma_oracle`` test also runs
the harnesses of the corner turns and the reorder buffer in the simulator with
random stalls and data.

5. Planted faults
=================

Each property is shown to fail on a copy of the tree with one deliberate test
bug, by the rows M053 to M060 of ``dv/mutants.tsv``. Their test is a proof
task, written ``formal:JOB:TASK``, which the mutant runner runs with
``formal/run_proofs.sh``. A counterexample kills the mutant. An undecided
proof, an error or the time limit is no kill. The tasks used are bounded model
checks of the same harness without the induction invariants, to 37 steps for
the read corner turn, 23 for the reorder buffer and 10 for the slot table.
A run of the mutant runner on these eight rows and M018 killed all eight, and
the M018 proof passed in that run. Rows M053 and M054 fault the read corner
turn (a write lane shifted by one, a read lane swapped), M055 and M056 the
reorder buffer (every burst of an ID on its first tag, beats drained in
swapped pairs), and M057 to M060 the slot table (a start into a taken slot, a
discarded slot made FILLED, a release that keeps the used count, marks written
into a FILLED slot). No row faults the progress bounds, ``a_no_early``,
``a_no_error`` or ``a_single`` on its own.

The rows proved equivalent (M018, M025, M035, M040 and M052) run their proof
scripts ``formal/mutant_m*.sh`` again in every ``make mutants``, and such a
row counts as equivalent only when its proof passes in that run. The
compounder and window scripts (M025, M040) leave the RAM wrapper a black box,
the same in both copies, since neither mutant touches it. M021 and M031 stay
waived as equivalent by reading, with the reasons given in their rows.

6. Limits
=========

The following limits apply to the proofs as run.

* The reorder buffer is proved with the discard input tied low.
* The slot table is proved at ring sizes 1 to 4 held after reset, and not
  across a change of ring size.
* Reset is applied in the first cycle only. Flush of the corner turn is free.
