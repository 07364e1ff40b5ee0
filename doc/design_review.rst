Design review
=============

The plan was read by reviewers who had no part in it, with only the
requirements and the plan in hand. They worked concrete cases through it and
reported faults they could show. A second reading of the plan added the cases
from R10 on. Each row gives the failing case, its severity, the fix in the
plan or the specification, and the test or run that covers it. The last column
gives the result of the latest run of ``make lint elab test`` on the design,
and of ``make formal``, ``make sweep`` and ``make synth`` where named.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 20 10

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - R1
     - Seven syndrome stores at a shift. The retiring pair-0 store still takes
       late commits when it would have to become the next column accumulator,
       so either its zero check sees fill data or column syndromes are lost.
     - serious
     - Eight stores. The retiring store stays out of the rotation for one
       interval, is checked at slot 10 and cleared, then becomes the column
       accumulator.
     - ``decoder_noiseless_n32`` and ``decoder_noiseless_n128`` compare every drained row with the C model and require no flag after the start; the decoder checker recomputes every store entry (every clock at N = 32); the store invariant is proved at 8 by 8 (``make formal``)
     - passes
   * - R2
     - Stale decodes flip one bit twice. A late crossing update lets a
       neighbour bank correct the same single error again, and a row with
       three errors freed by single-error columns oscillates.
     - serious
     - A decode is dropped when its entry is updated between its read and its
       commit, and the same-slot rule drops the newer bank's decode where two
       banks meet.
     - ``decoder_review_n32`` and ``decoder_review_n128`` (late crossing update, three-error row); the decoder checker asserts that no position is flipped twice by decodes whose read-to-commit windows overlap
     - passes
   * - R3
     - Flips into W0 in its last interval go unchecked. A pair-0 decode
       completes four errors of W1's row by flipping two bits of W0, whose
       other pair has retired, and W0 leaves unflagged and wrong.
     - serious
     - The crossing update of a bank 0 column-part flip is discarded and the
       flip flags W0.
     - ``decoder_review_n32`` and ``decoder_review_n128`` (four errors completed through W0 must leave flagged by the W0 rule); ``decoder_long_n32`` and ``decoder_long_n128`` check every unflagged block against the payload
     - passes
   * - R4
     - A lane that locks late within the skew limit is excluded for good,
       because the read side was timed to the other lanes.
     - serious
     - A locked lane that cannot be served while the spread is within the
       limit makes the deskew resynchronize behind it. Only a spread beyond
       the limit is an overflow.
     - ``deskew_n32`` and ``deskew_n128`` (late lane at the limit in QPSK and 16QAM); ``top_qpsk_skew_limit_n128`` and ``top_qam16_skew_limit_n32`` at the top
     - passes
   * - R5
     - Datapath reset cuts an output frame, and the sink appends the next frame
       to the open one.
     - serious
     - The output stage belongs to presetn. An offered beat is held until
       accepted, and a frame left open is closed with a tlast beat carrying the
       truncation flag.
     - ``output_n32`` and ``output_n128``; ``top_qpsk_rst_tready_n32`` and ``top_qpsk_resets_n32`` at the top
     - passes
   * - R6
     - The reduced build's window alone is about 80,000 cells, past the point
       where layout must be split.
     - serious
     - The window is one module per slot plus a rotation crossbar, and the
       layout takes the reduced build module by module where needed.
     - ``make synth SYN_BUILD=reduced SYN_TOP=cfec_window``: 169,634 cells, 8 slots of 12,251 cells
     - run, window above the estimate (known issue)
   * - R7
     - The proof build does not elaborate at N = 8, because a row needs 9
       parity bits in 8 columns.
     - minor
     - The proof build is the window memory and syndrome store alone, fed one
       whole row per write, and proves the store invariant only.
     - ``make formal`` (k-induction, one task per store) and ``proof_n8`` in simulation
     - passes
   * - R8
     - With three cores a block is 21.33 clocks, so blocks cannot all start on
       data clocks.
     - minor
     - Blocks start on row-write boundaries after the gearbox.
     - ``interleaver_n32`` and ``interleaver_n128``; ``top_qpsk_three_core_n32`` and ``top_qam16_three_core_n32``
     - passes
   * - R9
     - With a budget of one flip per half, a decode needing two flips in one
       half never commits.
     - minor
     - COMMIT_BUDGET is at least 2, chosen by the sweep.
     - ``make sweep``: P = 2, 4 and 8 are 0.249, 0.104 and 0.014 dB above an unlimited budget, so the RTL uses 8
     - run
   * - R10
     - The next read of an entry clears a touched flag before a stale decode
       of that entry commits, when the read-to-commit depth (10 slots) exceeds
       the read period (8 slots), so the second decode flips the corrected bit
       back.
     - serious
     - No touched flag. Each decode in flight is stale once any update of its
       entry lands between its read and its commit, and nothing clears that.
     - ``decoder_review_n32`` and ``decoder_review_n128`` (an entry read again before its first decode commits)
     - passes
   * - R11
     - An apply or a resynchronization in mid-frame leaves frames of five or
       four and a half blocks, and the output frames stay offset from the line
       frames on good payload.
     - serious
     - Apply and resynchronization take effect only at read-side frame
       boundaries, the read side never stops inside a frame, and the
       frame-start mark is carried through the window to the deframer.
     - ``top_qpsk_mode_change_n32``, ``top_qpsk_mode_change_n128``
     - passes; a boundary frame with ports skewed by part of a clock or with
       idle clocks still differs from the model (known issue)
   * - R12
     - The three-core map with the row counted within the block asks 1,032
       segments of one tributary per frame and 1,020 of another.
     - serious
     - The row r' counts through the frame, 0 to 6N-1, so every tributary
       gives exactly 1,024 segments per frame and every three writes balance.
     - ``interleaver_n32`` and ``interleaver_n128``; ``top_qpsk_three_core_n32``
     - passes
   * - R13
     - After presetn alone, the stream restarts in the middle of a frame and
       the freshly reset sink takes it as a whole frame.
     - serious
     - After presetn the output stage discards beats until the first beat of a
       frame, and counts them.
     - ``output_n32`` and ``output_n128``; ``top_qpsk_presetn_n32``
     - passes
   * - R14
     - A lane that was latest relocks at a smaller skew, the read side still
       trails it by the old skew, and latency stays about 34 clocks above the
       limit with three cores in 16QAM.
     - serious
     - The read side also resynchronizes at a frame boundary when every usable
       lane is more than READ_MARGIN + 8 clocks ahead of it.
     - ``deskew_n32`` and ``deskew_n128`` (slip and rejoin at an earlier skew triggers the lag resynchronization)
     - passes
   * - R15
     - The thresholds of a group are formed from the enhancement factor
       strobed with that same group, which arrives with the group's first
       sample. Every combiner then holds its samples for 7 register stages
       until the thresholds are ready, about 57,000 flops over four cores at
       full size, clocked every cycle in each of eight instances per line card.
     - minor
     - The factor strobed with group g sets the thresholds from group g+1 on,
       with E after group g-1, and the tracker loads the new set in the clock
       of the next strobe. A group of fewer than 8 valid clocks passes on no
       set, and the group after it keeps the set in force. The combiner keeps
       its own two stages, so soft bits leave 2 clocks after the sample port
       instead of 9. One reviewer who had no part in the change read it
       against the requirements and found the cases of R16.
     - ``combiner_n32`` and ``combiner_n128`` (groups of 1 to 22 valid clocks, with 7 and 8 drawn often, against the group-level reference); the tracker checker asserts that every set load used the state after the group before the latest one
     - passes
   * - R16
     - Review of R15. A step in the enhancement factor (64 to 128 in QPSK at
       σ² = 1,024) is quantized with the factor of the group before, so that
       group marks wrong bits reliable at about Q(4) = 3e-5 against the
       intended Q(5.66) = 8e-9, and two groups late after a group shorter than
       8 valid clocks. Groups of 7 valid clocks never leave the reset set, and
       groups of 12 bias E about 25% low. An apply inside a group left open
       which modulation's thresholds the set holds.
     - minor
     - The set now holds the thresholds of both modulations, and every sample
       takes those of its own (Quantizer set). The lag of one group on a factor
       step and the short-group bias are kept in this release and listed as
       known issues. The fix we expect is an equalizer that presents, with the
       strobe of group g, the factor of group g+1.
     - ``top_qpsk_factor_swing_n32`` (short groups and factor steps at the top level against the C model); ``combiner_n32`` and ``combiner_n128``; ``top_qpsk_mode_change_n32`` and ``top_qpsk_mode_round_trip_n32`` (applies inside a group)
     - passes; the lag on a factor step and the short-group bias stay as known issues
