Formal proof of the syndrome store
==================================

We prove, at N = 8, that every entry of the eight syndrome stores equals the
syndrome recomputed from the window, hard decision XOR flip state, over the
positions that the store covers. The proof is unbounded. It is a k-induction
run by SymbiYosys with the smtbmc engine and the bitwuzla solver, and
``make formal`` runs it.

At N = 8 no braid codeword exists, so the proof build holds only the window
memory and the syndrome store. A harness (``cfec_proof_top``) stands in for the
interleaver, the scheduler, the engines and the commit arbiter, and the
properties sit in a checker bound into it (``formal/cfec_proof_checker.sv``).
At this size a row write carries one row, a block takes eight writes and each
bank has one decode lane.

Harness
-------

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
- A decode of bank b commits DECODE_DEPTH = 10 slots after its read, into the
  slots and stores that its pair had at the read. Commits in slots 0 to 9 were
  therefore read in the previous interval. A bank commits only when both blocks
  of its pair were held at the read.
- A decode flips at most two distinct positions of its entry, the entry of
  the tile it read. It adds the sum of their contributions to its own entry and
  sends the crossing updates of Arbitration rule 4. A bank 0 column-part
  crossing update is discarded, and bank 4 row-part updates go to the leading
  store.
- No bit is flipped twice in one clock. Bank b and bank b+1 can only meet on
  the diagonal bit of W(b+1), and there the bank b+1 flip is dropped.
- The retiring store is cleared once, at slot 10 or later, and before the next
  shift.
- The drain of the leaving block starts at slot 10 or later, and a row of a
  slot is written only after the drain has read it.
- ``rst_n`` can fall in any clock.

The position of a flip, the hard decisions and marks of a row, and the timing
of writes, decodes, the clear and the drain are all left to the solver.

What the stores cover
---------------------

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
have not been filled since reset are covered by no store.

Bank 0 column-part flips read in the current interval change W0 bits that the
retiring store covers, but their crossing updates are discarded. The checker
keeps those discarded contributions per entry, and the retiring store must
equal its recomputed syndrome XOR them. Late bank 0 column-part flips (slots 0
to 9) would have gone to the column accumulator, whose newer half is not
covered, so they need no such record.

Properties
----------

All properties are clocked ``assert property`` statements of one expression,
so the same text runs in the proof and in Verilator.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``a_store_matches_window`` (64)
     - store s, entry e equals the recomputed syndrome, for every s and e
   * - ``a_clear_after_late_commits``
     - the harness has cleared the retiring store only at slot 10 or later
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
---------------

No store reads another, so each store's invariant is inductive on its own. The
proof runs one task per store, each as its own SymbiYosys run with its own
time limit of 900 s and as many at a time as there are cores, because eight
small inductions finish in a few minutes where one induction over all 64 entries gave no
answer in eight. The clocked assertions sample one clock late, so depth 2 is a
one-step induction of the sampled values.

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
     - 110 to 131 s a task after the store was split into modules, four at a time on a loaded 8-core machine
   * - ``proof_n8`` in ``make test``, seed 1
     - Verilator
     - 40,000 clocks
     - pass
     - a few seconds

The simulation drives the same harness with random inputs and with datapath
resets in mid-traffic, each followed by a write in the first clock after it.
Seed 1 gave 2,039 shifts, about 15,000 commits per bank, 16,620 late commits,
2,988 discarded bank 0 crossing updates and 265 diagonal meetings, and the
test fails if any of these cases does not occur.

The solver matters here. yices gave no answer on a single entry in five
minutes, and abc pdr kept adding clauses, because the invariant is a parity
relation. bitwuzla proves one entry in about 20 seconds.

Not covered
-----------

- The reliability marks, the hard-decision SRAM, the hold buffer and the drain
  are outside the properties and are removed before the proof.
- The touched flags, the read registers and the zero flags of the store are
  not checked.
- The harness replaces the scheduler and the arbiter, so their own mapping,
  the stale-drop rule and the budget are not part of this proof. Only their
  guarantee that no bit is flipped twice in one slot is assumed.
- Only N = 8 is proved. The reduced and full builds use the same RTL with more
  lanes and rows per write, which the proof does not exercise.
