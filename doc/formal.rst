Formal proofs
=============

We prove four properties with SymbiYosys at small sizes, where simulation
misses faults most easily: the syndrome store invariant, the order of flips
from the commit arbiter, the fixed drain latency of the scheduler, and the
order of beats and frames through the output stage. ``make formal`` runs
every proof. Each property is also a clocked assertion in a bound checker,
and the same checker runs in simulation.

Syndrome store invariant
------------------------

We prove, at N = 8, that every entry of the eight syndrome stores equals the
syndrome recomputed from the window, hard decision XOR flip state, over the
positions that the store covers. The proof is unbounded. It is a k-induction
run by SymbiYosys with the smtbmc engine and the bitwuzla solver.

At N = 8 no braid codeword exists, so the proof build holds only the window
memory and the syndrome store. A harness (``cfec_proof_top``) stands in for the
interleaver, the scheduler, the engines and the commit arbiter, and the
properties sit in a checker bound into it (``formal/cfec_proof_checker.sv``).
At this size a row write carries one row, a block takes eight writes and each
bank has one decode lane.

Harness
~~~~~~~

Every input of the harness is free, and the harness turns those inputs into
traffic that the interface specification allows. The proof therefore has no
assumptions. The harness keeps the block counter n, whose low bits give the
filling slot, and derives every role from it as the specification gives them
(Braid code and window, Schedule). It guarantees the following, and nothing
more:

- Rows are written in order, one per write, and the write that completes a
  block comes no earlier than the last of the 16 issue slots of the interval.
  The shift follows in the next clock, and the issue slots are the first 16
  clocks after it.
- Between blocks, in a clock without a write, a forced shift can come instead
  under the same conditions. It leaves the filling slot empty, and no pair
  that holds an empty slot is read.
- A decode of bank b commits DECODE_DEPTH = 11 slots after its read, and the
  store and window apply it in the next issue slot, 12 slots after the read,
  into the slots and stores that its pair had at the read. Commits applied in
  slots 0 to 11 were therefore read in the previous interval. A bank commits
  only when both slots of its pair held a block at the read.
- A decode flips at most two distinct positions of its entry, the entry of
  the tile it read. It adds the sum of their contributions to its own entry and
  sends the crossing updates of Arbitration rule 4. A bank 0 column-part
  crossing update is discarded, and bank 4 row-part updates go to the leading
  store.
- No bit is flipped twice in one clock. Bank b and bank b+1 can only meet on
  the diagonal bit of W(b+1), and there the bank b+1 flip is dropped.
- The retiring store is cleared once, at RETIRE_SLOT = 13 or later, and
  before the next shift.
- The drain of the leaving block starts at slot 13 or later, and a row of a
  slot is written only after the drain has read it.
- ``rst_n`` can fall in any clock.

The position of a flip, the hard decisions and marks of a row, and the timing
of writes, decodes, the clear and the drain are all left to the solver.

What the stores cover
~~~~~~~~~~~~~~~~~~~~~

While block n fills slot n, store s covers column positions from slot s-1
(positions 0 to N-1 of each entry) and row positions from slot s (positions N
to 2N-1), wherever those slots hold filled blocks. The roles add these
exceptions:

.. list-table::
   :header-rows: 1

   * - Store
     - Role
     - Older half (slot s-1)
     - Newer half (slot s)
   * - n-5 to n-1
     - pairs 0 to 4
     - the whole block, if filled since reset
     - the whole block, if filled since reset
   * - n
     - leading store
     - block n-1, if filled
     - rows of block n written so far
   * - n+1
     - column accumulator
     - rows of block n written so far
     - nothing
   * - n+2
     - retiring store
     - block n-7, until the clear
     - block n-6, until the clear

A cleared store covers nothing, so it must read zero. Positions of slots that
have not been filled since reset, or that a forced shift passed over, are
covered by no store.

Bank 0 column-part flips read in the current interval change W0 bits that the
retiring store covers, but their crossing updates are discarded. The checker
keeps those discarded contributions per entry, and the retiring store must
equal its recomputed syndrome XOR them. Late bank 0 column-part flips (slots 0
to 11) would have gone to the column accumulator, whose newer half is not
covered, so they need no such record.

Properties
~~~~~~~~~~

All properties are clocked ``assert property`` statements of one expression,
so the same text runs in the proof and in Verilator.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_store_matches_window`` (64)
     - store s, entry e equals the recomputed syndrome, for every s and e
   * - ``a_clear_after_late_commits``
     - the harness has cleared the retiring store only at slot 13 or later
   * - ``a_stage_follows_fill``
     - the window's write stage holds the row the harness wrote last

The last two hold by construction. They are proved with the invariant so that
the induction never starts from a state the harness cannot reach.

The hard decisions are taken from the write stream, because the window keeps
them in SRAM that only the drain reads. The flip states are read from the
window's flip planes. A row write reaches the window one clock after the
store, and the window clears the row's flip states then, so the old flips of
the row in the window's write stage are left out for that clock. The
contributions are computed in the checker from the component code, not taken
from the package table that the store uses.

Run and results
~~~~~~~~~~~~~~~

No store reads another, so each store's invariant is inductive on its own. The
proof runs one task per store, each as its own SymbiYosys run with its own
time limit of 600 s and no more at a time than there are cores, because eight
small inductions finish in a few minutes where one induction over all 64
entries gave no answer in eight minutes. The clocked assertions sample one
clock late, so depth 2 is a one-step induction of the sampled values.

.. list-table::
   :header-rows: 1

   * - Run
     - Engine
     - Depth
     - Result
     - Time
   * - ``make formal``, stores 0 to 7
     - smtbmc bitwuzla
     - 2, induction
     - pass, unbounded
     - 96 to 204 s a task (Runs)
   * - ``proof_n8`` in ``make test``, seed 1
     - Verilator
     - 40,000 clocks
     - pass
     - a few seconds

The simulation drives the same harness with random inputs and with datapath
resets in mid-traffic, each followed by a write in the first clock after it.
Seed 1 gave 1,911 shifts, about 14,300 commits per bank, 18,676 late commits,
1,924 discarded bank 0 crossing updates and 231 diagonal meetings, and the
test fails if any of these cases does not occur. The testbench makes no forced
shifts, which only the proof covers.

The solver matters here. yices gave no answer on a single entry in five
minutes, and abc pdr kept adding clauses, because the invariant is a parity
relation. bitwuzla proves one entry in about 20 seconds.

Not covered
~~~~~~~~~~~

- The reliability marks, the hard-decision SRAM, the hold buffer and the drain
  are outside the properties and are removed before the proof.
- The touched flags, the read registers and the zero flags of the store are
  not checked. The read registers are checked in simulation
  (``a_read_matches_entry``), with the same-clock commits that the bypass
  adds after the selects.
- The harness replaces the scheduler and the arbiter, so their own mapping,
  the stale-drop rule and the budget are not part of this proof. Only their
  guarantee that no bit is flipped twice in one slot is assumed here, and
  the proof in No bit flipped twice checks it on the real arbiter.
- Only N = 8 is proved. The reduced and full builds use the same RTL with more
  lanes and rows per write, which the proof does not exercise.

No bit flipped twice
--------------------

We prove, at N = 16, that the commit arbiter never flips one window position
twice through decodes whose read-to-commit windows overlap, and never flips
one position from two ports in one clock. The proof is unbounded. The real
arbiter and the real syndrome store are in the proof, because the early stale
drop reads the store's touched flags. The window is left out. It applies the
flip ports one for one, so the property is stated on the ports.

At N = 8 the arbiter has one lane per bank and does not elaborate, so N = 16
(two lanes per bank, GF(2^5) with no braid code) is the smallest size. The
field and the syndromes play no part, because the engine results are free.

The harness (``formal/cfec_arbiter_harness.sv``) gives every bank free
candidates in every slot: valid, syndrome, and two flips with free positions.
Two assumptions stand for the engines: a position lies in the codeword
(below 2N), and the two flips of one decode differ. Bank reads are free in
every slot, which covers gating, early end, flushes and pairs that are not
held. Intervals follow each other without idle clocks, and ``rst_n`` starts
the roles and the slot index anywhere and can fall in any clock. Idle clocks
move neither the pipeline, nor a touched flag, nor a commit, so they add no
behaviour. Fills and clears change syndromes only, so they are tied off.

The checker (``cfec_flip_order_checker``) is bound into the arbiter. It
watches one position, spelled by free bits or taken from a flipped port that
free bits pick. A flip of the watched position opens a window of
DECODE_DEPTH + 1 = 12 slots, and another flip of it inside the window means
that the second decode was read before the first one committed. The free
bits are the syndrome of bank 0 lane 0, which is free in the proof and varies
with the data in simulation.

Invariants
~~~~~~~~~~

The two port properties are not inductive on their own, because the state
that keeps a stale decode from committing is spread over the store and four
arbiter stages. Three harness assertions strengthen them.

Only a decode of one of the two codewords of a bit can flip it: entry r of
store s (its row codeword) or entry c of store s+1 (its column codeword) for
bit W[r][c] of slot s. Every commit that flips the bit also updates both
codewords, except the discarded bank 0 crossing update into W0's row
codeword. That store is the retiring store, and no decode of it is still in
flight. So while the window of a watched flip is open, every decode of either
codeword that was read in or before the slot in which the flip landed must
carry the mark that drops it.
``a_stale_marks`` states this stage by stage for a read k slots old, where
the flip is a slots old:

.. list-table::
   :header-rows: 1

   * - Stage
     - k
     - Decodes with k > a must have
   * - issued, in the engines
     - 1 to 8
     - the touched flag of the read's parity set in the store
   * - check
     - 9
     - the same touched flag, which the lookup reads
   * - budget
     - 10
     - the early stale flag, if valid
   * - select
     - 11
     - the late stale flag of slot t+9, if admitted
   * - commit
     - 12
     - no grant

A flip that lands at slot t+10 is applied while the decode is in the select
stage, and a flip at slot t+9 while it is in the budget stage. The arbiter
works both out from its commit register in that clock, so they are not
marks. A touched flag is cleared only by a read of its own parity and tile,
which comes 16 slots after the read it serves. The read 8 slots later by the
next iteration clears the other flag, so it needs no special case here.

``a_contexts_follow_slots`` ties the store and slot that each stage carries
to the issue slots. ``a_stage_decodes_agree`` requires every decode in the
stages to have two distinct flips, the needs registered for the budget stage
to count its own flips, and the port offsets registered for the select stage
to count the admitted flips of the lanes below. Without them the induction
starts from states that no run reaches, where a port takes two flips or a
stage names a store that no bank reads at that slot.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_no_overlapping_flips``
     - the watched position is not flipped again within 12 slots of its last
       flip
   * - ``a_one_flip_per_bit``
     - at most one port flips the watched position in a clock
   * - ``a_stale_marks`` (harness)
     - the marks of the table above
   * - ``a_contexts_follow_slots`` (harness)
     - the store and slot that the arbiter carries with each read follow the
       issue slots
   * - ``a_stage_decodes_agree`` (harness)
     - the decodes in the stages keep the engine assumption, and the budget
       needs and port offsets match them

The proof is a k-induction of depth 3 with smtbmc and bitwuzla. Every
arbiter register that the harness assertions leave free is computed from
constrained registers within the two slots before, so depth 3 closes. With
yices the same induction gave no answer in 17 minutes on a loaded machine.
A bounded proof was also tried, from ``rst_n`` with two slots of older reads
before the first of the two decodes, which needs depth 28 to cover reads up
to 11 slots apart. Its steps doubled in time from depth 14 on, so it was
dropped.

The two port properties are clocked assertions in the bound checker and run
in every decoder and top-level test. The harness assertions read registers of
the store and the arbiter together, so they stay in the harness. The
testbench ``flip_order_n16`` runs the harness in Verilator with random
inputs that keep the engine assumptions, flip offsets drawn mostly from the
tiles of the next two reads, and resets in mid-traffic, so every property of
the proof also runs in simulation. Seed 1 gives 40,000 clocks, 8 resets,
148,443 flips, 88,634 early stale drops, 17,436 late stale drops and 9,318
same-slot drops, and the test fails if a drop rule or a reset does not
occur.

Fixed latency
-------------

We prove that the scheduler starts the drain of the leaving block exactly
RETIRE_SLOT + 2 = 15 clocks after each shift decision, whatever the zero
flags, bank gating, early end and block flags do. A shift decision is the
write that completes a block or, while the window flushes, a forced shift.
The leaving block is the one in the slot two ahead of the filling slot, and
its drain starts only if that slot holds a block, so a slot that a forced
shift passed over never drains. The drain never starts at any other time.

The harness (``formal/cfec_sched_harness.sv``) builds the scheduler at
N = 32 on its own. Fill writes come at any rate, with their write index
counting in order from ``rst_n``, so a block always takes 16 writes. The
flush strobe is free in every clock between blocks without a write, which is
when the interleaver may send it. The zero flags of the eight stores,
``GATE_EN``, the bank 0 W0 flips, the erasure, frame-start and discontinuity
marks, the drain's first row group and ``rst_n`` are free in every clock. The
harness has no assumptions.

The checker (``cfec_sched_checker``) is bound into the scheduler. It keeps its
own model of the flush and of the clocks since the last shift decision, keeps
which slots hold a block and counts down from each shift decision.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_drain_latency_fixed``
     - ``drain_start`` is high exactly when the count ends for a leaving slot
       that holds a block, with the drain slot of that block
   * - ``a_forced_shift_rule``
     - the scheduler makes a forced shift exactly in the clocks that the
       Flush section gives
   * - ``a_forced_shift_without_write``
     - a forced shift never comes with a write or inside a block
   * - ``a_interval_slots``, ``a_slots_consecutive``
     - every interval has its 16 issue slots in the 16 clocks from its shift
       clock, and no block completes before its slot 15
   * - ``a_flag_before_gap``
     - a block whose successor slot is start-marked or empty leaves flagged
   * - ``a_enable_leads_read``
     - every bank that reads has its registered clock enable open in that
       clock
   * - ``a_flush_between_blocks``
     - the flush strobe comes in a clock without a write and between blocks,
       which the harness gives by construction

The proof is unbounded, by abc pdr. The checker also runs in every decoder
and top-level test. The engine bank checker adds, in simulation, that every
read and every decode in flight moves on in each issue slot, so a clock gate
closed too early shows up as a lost decode.

Output order and frames
-----------------------

We prove, at N = 8, that the output stage passes every beat it writes to the
port once and in order, that it writes and drops beats exactly as the
interface specification gives (Output, Resets), and that every frame it
writes ends in exactly one ``tlast``. Backpressure, truncation at 127 and 128
beats, both resets alone or together, and beats after ``presetn`` are all in
the proof, because every input is free.

The harness (``formal/cfec_output_harness.sv``) drives the output stage at
N = 8 with free beats, ``tready``, ``presetn`` and ``rst_n``. The FIFO keeps
its full depth of 128 beats. Two input rules are assumed in the proof and
asserted in simulation:

- the deframer sends a frame's beats from its first to its last, and
  ``rst_n`` ends the frame it had open;
- a beat with ``tuser[1]`` from the deframer has ``tlast``.

The checker (``cfec_output_order_checker``) models the write rules from the
specification: the beat count in the stage, whether the last written beat
closed its frame, whether a closing beat is owed after ``rst_n``, the wait
for a first beat after ``presetn`` and whether the arriving frame has lost a
beat. The watched beat is picked at its write by its data bit 0, which is
free in the proof and payload in simulation, so the proof covers every beat.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_beat_kept``
     - an arriving beat is written exactly when the rules keep it, with its
       own data, and with ``tlast`` and both ``tuser`` bits when it arrives at
       127 beats and is not the last of its frame
   * - ``a_frame_one_last``
     - a first beat is written only after a closed frame, any other beat only
       into the open frame it belongs to, and a closing beat only for a frame
       cut by ``rst_n``, before any later beat
   * - ``a_fifo_order``
     - the watched beat leaves after exactly the beats written before it,
       with its data, ``tlast`` and ``tuser``
   * - ``a_watched_inside``
     - the watched beat stays in the stage until it leaves
   * - ``a_stage_state``, ``a_frame_state``, ``a_watched_stored``
     - the model agrees with the stage registers and the watched beat sits
       unchanged in the register or RAM word its place gives

The last row holds by construction and makes the induction close. The proof
is a k-induction of depth 5 with smtbmc and bitwuzla. The checker runs in
``output_n32``, ``output_n128`` and every top-level test.

Runs
----

``make formal`` starts every proof as its own SymbiYosys run, no more at a
time than there are cores (``nproc``, or fewer with ``FORMAL_JOBS``). Each run
is held to one process at a time (``sby -j 1``), so the base case and the
induction step of a prove task take turns. Each run has a time limit of 600 s
from its own start, which is shorter than the limits in the sby files. A run
that fails, errors, runs out of time or leaves a property undecided fails the
target.

The times below are from ``make formal`` on this release with
``FORMAL_JOBS=3``, three runs at a time on 8 cores beside test builds and two
syntheses at a load average of about 12. Every run passed and the target took
about 8 minutes. The store and scheduler proofs were also run on their own
while the zero flag was registered and the flush was added, four at a time at
a load of about 30, and took 357 to 549 s a task. That is the closest any run
has come to the 600 s limit, so a two-core machine that is busy with other
work can still reach it.

.. list-table::
   :header-rows: 1

   * - Run
     - Size
     - Engine
     - Depth
     - Result
     - Time
   * - ``store0`` to ``store7``
     - N = 8
     - smtbmc bitwuzla
     - 2, induction
     - pass, unbounded
     - 96 to 204 s a task
   * - ``sched_latency``
     - N = 32
     - abc pdr
     - unbounded
     - pass, unbounded
     - 56 s
   * - ``output_order``
     - N = 8, 128 beats
     - smtbmc bitwuzla
     - 5, induction
     - pass, unbounded
     - 12 s
   * - ``flip_order``
     - N = 16
     - smtbmc bitwuzla
     - 3, induction
     - pass, unbounded
     - 194 s

Faults planted in copies
~~~~~~~~~~~~~~~~~~~~~~~~

We checked that every proof other than the store invariant can fail by
planting one fault at a time in a copy of the RTL under ``build/`` and running
the same proof on it.

.. list-table::
   :header-rows: 1

   * - Proof
     - Fault
     - Result
   * - ``sched_latency``
     - the drain start also requires a zero retiring store
     - fails, ``a_drain_latency_fixed`` at clock 128
   * - ``sched_latency``
     - a forced shift is also taken at slot 14
     - fails, ``a_forced_shift_rule`` at clock 18
   * - ``sched_latency``
     - the clock enable opens before slot 10 instead of slot 8
     - fails, ``a_enable_leads_read`` at clock 59
   * - ``sched_latency``
     - the slot that a forced shift passes over is not start-marked
     - fails, ``a_flag_before_gap`` at clock 145
   * - ``sched_latency``
     - retirement waits for the end of early end
     - passes, because early end cannot begin before the retirement slot, so
       the fault changes nothing
   * - ``output_order``
     - ``rst_n`` owes a closing beat even with no frame open
     - fails, ``a_frame_one_last`` at clock 3
   * - ``output_order``
     - the skid register keeps a beat it has passed on
     - induction fails on ``a_stage_state``. A bounded run of depth 14 fails
       ``a_stage_state`` and ``a_watched_stored`` at clock 5, and
       ``a_fifo_order`` at clock 6 with those two removed.
   * - ``output_order``
     - a frame's last beat at 127 beats is also closed as truncated
     - induction fails on ``a_beat_kept``. A counterexample needs 127 writes
       and was not run to that depth.
   * - ``flip_order``
     - the late stale drop by the commit landing at t+10 is removed
     - induction fails on ``a_stale_marks`` and ``a_no_overlapping_flips``,
       and ``flip_order_n16`` fails ``a_stale_marks`` at 3.6 µs
   * - ``flip_order``
     - a touched flag keeps only the update of the last clock
     - induction fails on ``a_stale_marks``, and ``flip_order_n16`` fails
       ``a_stale_marks`` at 94 ns

Not covered by the other proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The flip order proof leaves out the window, the engines and the scheduler.
  Free bank reads and free candidates stand for them. The flips that the
  window takes merged by slot are checked against the flat ports in
  simulation only, by ``a_slot_view_matches_ports`` and by the arbiter
  testbench, which also compares them with its reference.
- The output stage proof does not check ``tkeep`` or the drop counts, and it
  does not show that an owed closing beat is ever sent while ``tready`` stays
  low, which no bound can.
- The scheduler proof checks the drain start and slot and the flag of a block
  before a start-marked or empty slot, not the other flag rules or the
  descriptor.
- Each proof is at one small size. The larger builds use the same RTL and run
  the same checkers in simulation.

