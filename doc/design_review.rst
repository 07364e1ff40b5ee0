Design review
=============

The plan was read by reviewers who had no part in it, with only the
requirements and the plan in hand. They worked concrete cases through it and
reported faults they could show. A second reading of the plan added the cases
from R10 on. R17 to R21 come from one reviewer who had no part in the closure
changes (the registered zero test, the two-stage budget and the window flush)
and read them against the requirements, the plan and the specification. R22 to
R39 are rules that the specification had left open or that the design broke,
found by failing cases and by reading, and decided as a user of the block would
expect. Each row gives the failing case, its severity, the fix in the plan or
the specification, and the test or run that covers it. The last column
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
       interval, is checked and cleared at the retirement slot (13), then
       becomes the column accumulator.
     - ``decoder_noiseless_n32`` and ``decoder_noiseless_n128`` send
       back-to-back noiseless blocks, compare every drained row with the C
       model and require no flag after the first block;
       ``top_qpsk_noiseless_n32`` and ``top_qpsk_noiseless_n128`` compare every
       beat and flag at the top with the model and fail on any flagged beat
       after the first two frames at the sink (``+expect_unflagged_after=2``).
       The first frame read carries the start mark and is erased, because no
       lane has an accepted core ID when the read side synchronizes, and the
       first block of the second frame is flagged because its row pair holds
       that erased block. The decoder checker recomputes every store entry
       across every shift (each clock at N = 32, one entry per store per clock
       at N = 128), and the store invariant is proved at 8 by 8
       (``make formal``)
     - passes; ``top_qpsk_noiseless_n128`` has not been run with its new
       option
   * - R2
     - Stale decodes flip one bit twice. A late crossing update lets a
       neighbour bank correct the same single error again, and a row with
       three errors freed by single-error columns oscillates.
     - serious
     - A decode is dropped when its entry is updated between its read and its
       commit, and the same-slot rule drops the newer bank's decode where two
       banks meet.
     - ``decoder_review_n32`` and ``decoder_review_n128`` (a single error at
       row 5, column 40, scaled at N = 32, and a row with three errors whose
       columns hold no other error). The blocks on either side of each
       pattern must leave unflagged and bit for bit with the model, which
       drops a stale decode for each pattern. The
       decoder checker asserts that no position is flipped twice by decodes
       whose read-to-commit windows overlap. ``top_qpsk_review_n32`` sends
       both patterns at the top on a noiseless line, with ``flip_bit`` lines
       in its case file that flip coded bits after encoding: one error at row
       5, column 10 of block 2 of frame 10, and errors in columns 2, 13 and 27
       of row 3 of block 3 of frame 14. Reliability marks are off
       (``REL_THR`` = 0), because a noiseless line marks every bit and a
       marked error is never corrected. Every beat must match the model, the
       frame of each pattern and the frames on either side of it must leave
       whole, unflagged and equal to the transmitted payload, no beat may be
       flagged after the
       first two frames, and the model must drop a stale decode for each
       pattern (it drops 1 and 4).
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
     - ``deskew_n32`` and ``deskew_n128`` (in QPSK a lane at the limit that
       locks about two frames after the others, in 16QAM the latest lane at the
       limit slipping and rejoining); ``top_qpsk_skew_limit_n32``,
       ``top_qpsk_skew_limit_n128`` and ``top_qam16_skew_limit_n32`` at the
       top, where the lagging lane's first alignment words are spoiled, so it
       locks last after reset and the case requires a resynchronization
     - passes
   * - R5
     - Datapath reset cuts an output frame, and the sink appends the next frame
       to the open one.
     - serious
     - The output stage belongs to presetn. An offered beat is held until
       accepted, and a frame left open is closed with a tlast beat carrying the
       truncation flag.
     - ``output_n32`` and ``output_n128`` (``rst_n`` with ``tready`` low in
       mid-frame, and a frame closed by the reset, both required by the
       testbench). At the top, ``top_qpsk_rst_tready_n32`` pulses ``rst_n``
       while ``tready`` is low in the middle of a frame at the port, and it
       fails unless a beat offered before ``rst_n`` fell still waits in the
       first low clock and its frame then ends with its own last beat
       (``+expect_held_beat``). No frame is open in the FIFO at that reset,
       so the case shows no closing beat. ``top_qpsk_resets_n32`` fails
       unless the reset closes a frame with a closing beat
       (``+expect_reset_closure``). Every reset is followed by an access in
       its first clock.
     - passes
   * - R6
     - The reduced build's window alone is about 80,000 cells, past the point
       where layout must be split.
     - serious
     - The window is one module per slot plus a rotation crossbar, and the
       layout takes the reduced build module by module where needed.
     - ``make synth SYN_BUILD=reduced SYN_TOP=cfec_top`` with cells per
       module: the window is 153,065 cells, with 8 slots of 10,352
     - run; the window is about twice the estimate, and its slots and
       crossbar are not yet laid out (known issue)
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
     - ``interleaver_n32`` and ``interleaver_n128``;
       ``top_qpsk_three_core_n32`` and ``top_qam16_three_core_n32``, and
       ``top_qpsk_three_core_skew_limit_n128`` and
       ``top_qam16_three_core_skew_limit_n128`` at full size, bit for bit with
       the model
     - passes
   * - R9
     - With a budget of one flip per half, a decode needing two flips in one
       half never commits.
     - minor
     - COMMIT_BUDGET is at least 2, chosen by the sweep.
     - ``make sweep`` with the arguments of the budget run (Threshold sweep
       in the test plan): P = 8 is 0.042 dB above an unlimited budget with
       reliability marks and 0.043 dB without, each with a standard error of
       0.002 dB. The default run gave 0.289 and 0.142 dB for P = 2 and 4 with
       the marks.
     - run; the rule picks 8, the value in the RTL
   * - R10
     - The next read of an entry clears a touched flag before a stale decode
       of that entry commits, when the read-to-commit depth (10 slots then,
       11 now) exceeds the read period (8 slots), so the second decode flips the corrected bit
       back.
     - serious
     - Each decode in flight is stale once any update of its entry lands
       between its read and its commit. The touched flags answer for slots t
       to t+8, with one flag per half of the interval so that the next read
       does not clear it, and the arbiter checks the commits of slots t+9 and
       t+10 itself (Arbitration rules 1 and 3).
     - ``decoder_errors_n32``, ``decoder_long_n32`` and
       ``decoder_late_n32``, where the model drops 1, 3 and 5 decodes for an
       update in slot t+9 or t+10, bit for bit with the design;
       ``arbiter_n32``, which fails unless such a drop has fired, one after a
       shift included; the decoder checker's assertion that no position is
       flipped twice. ``decoder_review_n32`` has no such drop.
     - passes
   * - R11
     - An apply or a resynchronization in mid-frame leaves frames of five or
       four and a half blocks, and the output frames stay offset from the line
       frames on good payload.
     - serious
     - Apply and resynchronization take effect only at read-side frame
       boundaries, the read side never stops inside a frame, and the
       frame-start mark is carried through the window to the deframer.
     - ``top_qpsk_mode_change_n32`` and ``top_qpsk_mode_change_n128`` (an
       apply in mid-frame); ``top_qpsk_resync_n128`` (a software
       resynchronization requested in mid-frame)
     - passes; the boundary frame with skewed ports or idle clocks is R22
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
     - ``deskew_n32`` and ``deskew_n128`` (in 16QAM the latest lane relocks
       22 clocks earlier, and a lane slips and rejoins at an earlier skew,
       and the resynchronizations must match the reference), with four cores
       only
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
   * - R17
     - The last block before a flush leaves unflagged. Forced shifts carry the
       last block of a frame read before a resynchronization down to W0 with an
       empty slot above it, so its column pair is never decoded or checked, and
       no start mark follows it. A row miscorrected to a zero syndrome then
       leaves wrong and unflagged.
     - serious
     - A forced shift passes over the filling slot, which enters the window
       empty and start-marked, so the block before it is flagged by the
       successor rule. The model does the same.
     - ``decoder_flush_n32`` (the block before the gap leaves flagged); ``top_qpsk_slip_resync_noisy_n128`` (automatic resynchronization near the threshold, every unflagged block against the payload); the scheduler proof (a block before an empty or start-marked slot leaves flagged)
     - passes
   * - R18
     - The flush races the fill stream. With three cores a block takes about
       21 clocks, so a shift forced 16 clocks after the last one can cut the
       sixth block of a frame in two, and a cut interval skips its retirement
       check, clear and drain.
     - serious
     - The flush starts only after the completing write of the frame's last
       block (or the decision, when later). A forced shift needs the 16 slots
       of the interval issued and a clock with no write, and the first write
       of the next block ends the flush. Roles, stores, the hard-decision
       preload and the drain follow one shift event, and every interval has
       16 consecutive slots, which the scheduler checker asserts.
     - ``top_qpsk_three_core_resync_n128`` with three cores;
       ``top_qpsk_resync_n128`` and ``top_qpsk_slip_resync_noisy_n128`` with
       four; ``top_qpsk_resync_reset_after_n128`` and
       ``top_qpsk_resync_reset_before_n128`` (``rst_n`` 3 clocks after and
       before the decision); ``decoder_flush_n32``; the scheduler checker in
       every decoder and top-level case and its proof (16 consecutive slots
       per interval, the forced-shift rule, no forced shift inside a block)
     - passes
   * - R19
     - The two one-clock moves stack. With the budget stage the last late
       commit lands one slot later, and a registered zero flag shows it two
       slots later still. A retirement check moved by less discards a crossing
       update that makes the retiring pair nonzero, and its successor leaves
       wrong and unflagged while the store proof still holds.
     - serious
     - One retirement slot, RETIRE_SLOT = 13 (10 slots to the select stage, one
       budget stage, two slots of zero-flag latency), in the specification, the
       model and the RTL. The decoder checker asserts that no commit addresses
       a store at or after its retirement check.
     - ``decoder_late_n32``, whose testbench searches seeds until the model
       shows a late bank 1 commit that makes the retiring pair nonzero, and
       then requires both blocks to leave flagged; the checker assertion in
       every decoder and top-level case
     - passes
   * - R20
     - A registered zero flag sees a commit or not depending on idle clocks,
       because commits were applied in the clock after an advance, and gating
       follows it.
     - serious
     - Commits are applied only in issue slots, and the zero flags are loaded
       only in issue slots, so a flag at slot s shows the updates that landed
       up to slot s-3. Bank 4 is never gated at slot 0, because its store took
       fill writes up to the shift. The specification states the rules in
       slots.
     - ``decoder_idle_n32`` (idle clocks before writes 0, 1 and 15 of every
       block) and ``decoder_gaps_n32``, bit for bit against the model; at the
       top, ``top_qpsk_three_core_n32`` and ``top_qam16_three_core_n32``,
       whose gearbox leaves one clock in four without a write, and
       ``top_qpsk_mode_change_gaps_n32`` (one input clock in ten idle)
     - passes
   * - R21
     - A registered clock-gate enable lags the first read of a bank that was
       gated for the whole last interval, so its tile 0 decodes are lost.
     - serious
     - The enable is a flop that opens one clock early for every bank with a
       ready pair, before slot 0 and before slot 8, and then follows the
       reads. The read enable stays the functional gate.
     - the engine bank checker (every read is taken and every decode moves on
       through the gate) in every decoder and top-level case;
       ``decoder_noiseless_n32`` and ``decoder_idle_n32``, where a bank gated
       through the second iteration reads again at slot 0 of the next interval
       (``c_gated_bank_reopens``);
       the scheduler proof (the enable leads the read);
       ``top_qpsk_target3_n128`` with gating at 8.7 dB, 1 dB above the
       threshold
     - passes
   * - R22
     - A data clock whose symbols entered on both sides of an apply load, with
       ports skewed by part of a clock or with idle clocks, is demapped with an
       undefined set.
     - minor
     - Every sample word takes the active set of the clock in which it
       enters. The front end is 8 clocks deep with idle clocks counted, and a
       data clock that straddles the load is substituted.
     - ``top_qpsk_mode_change_offset_n32``, ``top_qpsk_mode_change_gaps_n32``, ``top_mix1_n32``, ``top_mix2_n32``, ``top_mix3_n32``, ``top_mix6_n32``
     - passes
   * - R23
     - ``presetn`` in the clocks after an apply loads leaves open which set
       governs the samples that entered between the load and the reset.
     - minor
     - ``presetn`` acts like a load of the reset values in its first low
       clock and drops a pending apply. Words that entered before it keep their
       set, and a change of modulation or core count made by it sends the
       aligners to hunt.
     - ``top_qpsk_presetn_at_load_n32``, ``top_qpsk_presetn_after_load_n32``, ``top_qpsk_presetn_in_apply_n32``
     - passes (``top_qpsk_presetn_at_load_n32`` after R28)
   * - R24
     - A core-count apply before synchronization. A boundary of the
       unsynchronized read-side timer within the 8 clocks before the aligners
       hunt bounds the core IDs by the new count while a lane still holds an ID
       at or above it, and ``ID_ALARM`` rises for a few clocks.
     - minor
     - The count that bounds an ID is the one that the samples at the read
       side entered with, at every boundary of the timer.
     - ``deskew_n32`` (core-count change just before synchronization); ``top_qpsk_gap_apply_n32``, ``top_qpsk_gap_apply_early_n32`` and ``top_qpsk_gap_apply_late_n32`` (no alarm)
     - passes
   * - R25
     - Core IDs are not found with the default settings at the 16QAM
       threshold, because every marker with a bit error restarts the run.
     - serious
     - The ID is read only from markers of frames whose alignment word
       matched and whose ID field and its check bits are right. Other markers
       neither extend nor restart the run. The marker format is unchanged.
     - ``top_qam16_noisy_n128`` with the default settings; ``model_core_id_qam16_n128`` (frames until every ID is accepted at 14.7 dB); ``top_qam16_core_id_n32``; ``aligner_n32`` and ``aligner_n128``
     - passes
   * - R26
     - With ``FAULT_EXIT`` at 1, a core that is bad for one group, followed by
       a group shorter than 8 valid clocks, is never erased.
     - minor
     - The fault states of groups that no set change took are ORed until a
       set takes them.
     - ``combiner_n32`` and ``combiner_n128`` (a fault followed by short groups); ``top_qpsk_fault_short_group_n32``
     - passes
   * - R27
     - The skew-overflow rule spoke of the spread of locked lanes while the
       design counted leads outside 1 to READ_MARGIN plus the limit.
     - minor
     - One rule. Frame R is decided at its own read time over the lanes that
       wrote R-1 since they locked, with the lead of each lane's newest start.
       Within the limit the read side resynchronizes, and beyond it the late
       lanes are in overflow.
     - ``top_qpsk_slip_repeat_n32``, ``top_qpsk_skew_overflow_n32``, ``deskew_n32``
     - passes
   * - R28
     - An apply that stops a core, followed within a few clocks by
       ``presetn``, which enables it again. The stop is shorter than the
       aligner's drain, so the aligner is never held in reset and stays
       locked across the samples it lost. Its lane writes data clocks spliced
       from both sides of the stop and is served as a good lane.
     - serious
     - A stopped core leaves lock once the samples taken before the stop have
       left, however short the stop, with no ``LOCK_LOST``, so a core that is
       enabled again always starts in hunt. The read side takes the reset
       values at its first boundary after the first low clock of ``presetn``.
     - ``top_qpsk_presetn_at_load_n32``
     - passes
   * - R29
     - The specification did not say whether a lane that unlocks on missed
       frame starts still writes the last data clock before the missed start.
       At full size the overhead takes one clock, so that data clock is
       written in the clock in which the missed overhead word enters, where the
       alignment word can already be seen to miss. A model that stops the
       lane's writes there substitutes it, and a slip gives a few different
       bits in flagged frames at full size only.
     - minor
     - A lane that unlocks on missed frame starts writes every data clock of
       the frames before the missed start, because the miss is judged with the
       word that holds data clock 0 of the missed frame. The specification
       states it and the model follows the design. The model also takes the
       specification's write clock at frame offset 0 (one valid clock after
       the data clock's word) at both sizes.
     - ``top_qpsk_swap_slip_n128`` and ``top_qpsk_three_core_resync_n128``,
       the two full-size slips whose frames differed while the model stopped
       the writes early; the six apply-boundary cases of R22, which need the
       write clock at frame offset 0
     - passes
   * - R30
     - The specification fixed only the entering edge of the read side's
       synchronized state. After a resynchronization the model left that
       state at the frame's read time and the design four clocks later, a
       ``CTRL.RESYNC`` taken in the decision clock was lost while
       ``DESKEW_SYNCED`` still read 1, and with idle clocks the design
       counted as synchronized before the read time of the first frame.
     - minor
     - Both edges are stated in clocks with a worked example (Synchronized
       state, under Deskew and lane reorder). A frame is decided in the clock
       that takes the third valid clock after its read time, a request taken
       up to that clock joins the decision, and the read side leaves the
       synchronized state in the next clock. The design and the model follow
       it.
     - the ``top_qpsk_sync_*`` cases, which take an apply or a
       ``CTRL.RESYNC`` in every clock from 4 before to 4 after each edge at
       N = 32 (entering after ``rst_n`` and after a resynchronization,
       leaving by software, by the late-lane rule and by the lost rule) and
       two edges at N = 128; the deskew checker's assertions on the edges
     - passes
   * - R31
     - The tracker took ``BER_EDGE``, ``FAULT_LEVEL``, ``EWMA_SHIFT``,
       ``FAULT_ENTER`` and ``FAULT_EXIT`` from the active set one to six clocks
       after a word entered. A word that entered in the first low clock of
       ``presetn``, or just before an apply's load, was counted in
       ``BER_MARGIN`` with the new edge, and a group that closed just before
       ``presetn`` was averaged with the reset ``EWMA_SHIFT``.
     - minor
     - The five settings are registered with the word as it enters and travel
       down the tracker's pipeline with it. A group closes with the settings
       of the word that closes it.
     - ``top_qpsk_apb_presetn_tracker_n32`` (APB traffic across a lone
       ``presetn`` after an apply of ``BER_EDGE`` and ``EWMA_SHIFT``, with the
       tracker registers against the traffic module's reference);
       ``combiner_n32`` and ``combiner_n128``
     - passes
   * - R32
     - The specification did not say in which clock a lane's lock, frame
       starts and accepted core ID are taken for a frame's decision, and it
       named the lost rule's lanes both usable and served. With
       ``LOST_FRAMES`` at 1 the model and the design also differed on
       ``RESYNCS``, which turned out to be the model's count after the input
       that finishes its last frames.
     - minor
     - The clocks are stated, and a lane is usable when it is enabled, locked
       and in time and maps a logical lane by its accepted ID without an
       alarm. A frame with no usable lane is lost. The design already counted
       this way, and the model follows it. The testbench compares the counters
       with the model as it stood when they were read.
     - ``top_qpsk_sync_leave_lost_apply_n32`` and
       ``top_qpsk_sync_leave_lost_resync_n32``, and the check of ``RESYNCS``
       after every resynchronization of the model in every case without a
       reset or other APB traffic
     - passes
   * - R33
     - Every core collapses to zero samples in mid-frame. Zero samples demap
       to hard zeros with no erasure mark (in 16QAM their outer bits are even
       marked reliable), the aligners stay locked for ``UNLOCK_CNT`` - 1
       frames and the tracker faults the cores about a frame later. An
       all-zero braid is a codeword, so every store retired zero and the rest
       of that frame left unflagged with about half of its bits wrong.
     - serious
     - A clock word whose symbol-lane values all lie below SILENT_EDGE = 8 in
       magnitude is erased with the erasure mark, whatever the quantizer set
       holds.
     - ``top_qpsk_cores_collapse_n32``, ``top_qam16_cores_collapse_n32``,
       ``top_qpsk_three_core_collapse_n32`` and
       ``top_qpsk_cores_collapse_n128``, with the blocks and flagged blocks at
       the sink compared with ``BLOCKS_DECODED`` and
       ``BLOCKS_UNCORRECTABLE``; ``combiner_n32`` and ``combiner_n128`` at the
       edges of the rule
     - passes
   * - R34
     - A core that software stopped still raised ``STATUS.CORE_FAULT`` and
       the CORE_FAULT interrupt, because the tracker runs on every core.
     - minor
     - Both are masked by the active ``CORE_EN`` of the clock in which the
       fault is reported. Enabling a core that is already faulted raises
       nothing, and ``STATUS`` shows it.
     - ``top_qpsk_core_fault_stopped_n32``
     - passes
   * - R35
     - With ``READ_MARGIN`` at 1 every lane writes data clock 0 of the
       deciding frame in the boundary clock, and the search after a
       resynchronization started in the next clock, so one more frame than
       specified was lost at every resynchronization.
     - minor
     - The search takes frame starts from the boundary clock on, also at the
       boundary that ends the delay after synchronization. The model had the
       same fault and follows the specification now.
     - ``top_qpsk_resync_boundary_n32``, ``top_qpsk_late_unlock_n32``,
       ``deskew_n32``
     - passes
   * - R36
     - After a lane's marker frame count jumps ahead for a few frames, a lane
       that never wrote the start of R-1 still took part in the spread and the
       overflow, because the read side judged that from a count of starts
       since lock. One overflow was counted where the rule gives two.
     - minor
     - The read side keeps the lane's three newest start counts and looks for
       R-1 among them, which the specification now states.
     - ``top_qpsk_count_jump_overflow_n32``,
       ``top_qpsk_count_jump_overflow_n128``, ``deskew_n32``
     - passes
   * - R37
     - A read whose ``pwdata`` changed between setup and access stopped the
       simulation in the register checker, although APB4 leaves ``pwdata``
       free in reads.
     - minor
     - The checker holds ``pwdata`` and ``pstrb`` stable in writes only. The
       testbenches' APB driver moves ``pwdata`` in every read.
     - ``regs_read_pwdata`` and every case that reads a register
     - passes
   * - R38
     - Every core freezes at one value away from zero in mid-frame (QPSK at
       +64 or -64, an offset such as +24, or 16QAM at +32). The samples are
       not silent and the tracker sees little or no error variance, so they
       demap to constant hard bits, often marked reliable. The all-zero and
       all-ones braids are codewords, so every store retired zero, and the
       frames up to the unlock after ``UNLOCK_CNT`` missed alignment words
       left unflagged with about half of their bits wrong.
     - serious
     - A frame whose alignment word every serving lane missed is erased, and
       the frame before it is flagged (R39). A freeze that ends before the
       next alignment word can still leave the blocks filled only from frozen
       samples unflagged, because nothing tells them from a legitimate
       stream. The specification states this as the second limit on unflagged
       blocks.
     - ``top_qpsk_cores_freeze_n32``, ``top_qpsk_cores_freeze_ones_n32``,
       ``top_qpsk_cores_freeze_offset_n32``, ``top_qam16_cores_freeze_n32``,
       ``top_qam16_cores_freeze_offset_n32``,
       ``top_qpsk_three_core_freeze_n32`` and ``top_qpsk_cores_freeze_n128``,
       which fail on the design before the first fix;
       ``top_qpsk_zero_payload_n32`` and ``top_qpsk_ones_payload_n32`` for
       legitimate constant payloads
     - passes
   * - R39
     - The fix of R38 erased each lane's frame on its own when that lane
       missed the alignment word in lock. One word with more than ``AW_TOL``
       wrong bits then lost a frame that the code corrects, about every 30 s
       per fiber in QPSK at 8.7 dB Es/N0. The freeze's own frame also
       still left wrong blocks unflagged when the freeze lasted over the next
       alignment word, because that word's verdict never reached the blocks
       still in the window.
     - serious
     - The aligner marks a missed frame instead of erasing it. The deskew
       erases a frame only when every serving lane missed its word, and
       passes the missed mark to the interleaver. The scheduler flags the six
       blocks below the filling slot at the first write of a missed frame,
       which are the frame before it, because a block leaves only after the
       shift that the next frame's first block completes.
     - ``top_qpsk_aw_one_lane_n32``, ``top_qam16_aw_one_lane_n32``,
       ``top_qpsk_aw_one_lane_n128``, ``top_qam16_aw_one_lane_n128``,
       ``top_qpsk_aw_some_lanes_n32``, ``top_qpsk_three_core_aw_lanes_n32``
       and the six ``*_aw_miss_*`` and ``*_aw_tolerance_*`` cases for words
       missed on some lanes; ``top_qpsk_aw_all_lanes_n32``,
       ``top_qpsk_cores_freeze_frame_n128``,
       ``top_qpsk_cores_freeze_point_n128``,
       ``top_qpsk_cores_freeze_block0_n32``,
       ``top_qam16_cores_freeze_block1_n32``,
       ``top_qam16_cores_freeze_block2_n32``,
       ``top_qpsk_cores_freeze_block3_n32`` and the R38 cases with
       ``+expect_frame_flagged`` for the frame before a missed frame, all of
       which fail on the design before this fix;
       ``top_qpsk_cores_freeze_short_n32`` for the limit; ``aligner_n32``,
       ``deskew_n32``, ``interleaver_n32`` and ``decoder_marks_n32`` at unit
       level
     - passes

Transmit encoder and framer
---------------------------

The transmitter for loopback is later work, not yet built. Its plan was read
the same way, by a reviewer who had no part in it, with the requirements, the
plan and this specification in hand. The encoder's column accumulators, the
payload rate of 888 bits on 96 data clocks in 97 (84 beats a frame) and the
three-core write count were checked and hold. The rows below are fixed in the
plan, and each names the test or run that must cover it once the transmitter
is built.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 28 20 10

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - T1
     - The transmitter can never be enabled. After ``presetn`` it is disabled
       and gated, and an apply that waits for a frame boundary of a stopped
       timebase never loads. A disable can also freeze a gated
       ``s_axis_tready`` high, so the source completes transfers that no FIFO
       write sees.
     - serious
     - While the transmitter is disabled its apply loads in the next clock.
       The apply logic, the registers and ``s_axis_tready`` stay outside its
       clock gate, and ``tready`` is low while it is disabled.
     - top-level cases that enable it from ``presetn``, disable it under
       traffic with the source still offering, and enable it again
     - not built
   * - T2
     - A source that only matches the line rate underruns for good. One beat,
       a pause of 13 clocks, then 83 beats every 97 clocks starts each line
       frame on one beat, so it runs dry at data clock 1 and every frame
       carries zeros.
     - serious
     - A line frame takes an input frame only after a stated prefill, the FIFO
       holds the prefill and the source's bursts, and the specification
       states the source contract.
     - a source at exactly the line rate with the longest pause the contract
       allows (no underrun), and one beyond it (underrun counted, framing
       kept)
     - not built
   * - T3
     - A core-count apply lands inside the pipeline. The input gearbox and the
       encoder run ahead of the framer, so rows made for four cores would be
       sent with the three-core map, or a write is lost, and payload frames
       drift from line frames without a flag.
     - serious
     - Every setting that shapes a frame travels down the pipeline with that
       frame, and each stage switches at its own boundary.
     - changes from four to three cores and back, and a modulation change,
       under traffic, bit for bit against the C channel
     - not built
   * - T4
     - A byte-wide rotate in the input gearbox misplaces payload at N = 32,
       where a row write of 38 bits starts at bits 0, 38, 12 and 50 of a
       64-bit beat.
     - serious
     - The rotate works on gcd(N/16·(N-2m-1), N²/16) bits, which is 8 bits at
       full size and 2 at N = 32.
     - the transmit input unit tests and loopback at N = 32 and N = 128
     - not built
   * - T5
     - Injected errors cannot be corrected through an amplitude. On
       noise-free samples the tracker's thresholds reach zero within about 30
       groups, so every bit has magnitude 3 and is marked reliable, and an
       amplitude of 0 decides 0, so half of such errors are no errors.
     - moderate
     - Flips are sent at full amplitude, and loopback with injected errors runs
       with ``REL_THR`` = 0.
     - loopback with injection below the threshold, with every block decoded
       and the correction counters equal to the injected counts
     - not built
   * - T6
     - The cell budget was low. The listed parts came to about 74,000 cells
       before the FIFO, the registered sample ports, the three-core gearbox
       and the injector.
     - moderate
     - About 110,000 to 125,000 cells at full size.
     - ``make synth SYN_BUILD=full SYN_TOP=cfec_top`` with the transmitter,
       and the reduced build's layout blocks
     - not built
