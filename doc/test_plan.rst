Cuamba-FEC test plan
====================

Cuamba-FEC is checked at two levels. The top-level testbench drives the
equalized samples of four cores from the C channel and compares every output
beat, flag and counter with the C reference model over DPI. The units that are
hardest to reach from the ports have testbenches of their own, each against a
reference written from the interface specification. Expected values never come
from the design. Bound checker modules carry the assertions, and they are on
in every run.

Every test is a line of ``dv/tests.list`` and runs with ``make test``, except
``decoder_smoke_errors_n128``, which needs a full-size decoder model of its own
and runs with ``make test-full`` outside CI. A test that fails stays in the
list with its reason in the third column until it is fixed. Seeds are fixed,
so every run of a test sees the same stimulus.

Testbenches
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Testbench
     - Design under test
     - Reference
   * - ``cfec_top_tb``
     - ``cfec_top``
     - C reference model and C channel, whole chain bit-exact
   * - ``cfec_combiner_tb``
     - tracker and four combiners
     - group-level reference of the tracker and quantizer rules, with NumPy
       holding the combiner to floating point (``combiner_numpy``)
   * - ``cfec_aligner_tb``
     - one aligner
     - word-level reference of the hunt, check and lock rules
   * - ``cfec_deskew_tb``
     - deskew and lane reorder
     - valid-clock model of the read-side rules
   * - ``cfec_interleaver_tb``
     - interleaver
     - stream model of the row map and the gearbox
   * - ``cfec_window_tb``
     - window memory
     - behavioural model of the eight slots
   * - ``cfec_bdd_engine_tb``, ``cfec_engine_bank_tb``
     - one engine, one bank
     - C decoder of the decision table (``dv/unit/engine``)
   * - ``cfec_decoder_tb``
     - decoder (scheduler, store, window, banks, arbiter)
     - C decoder model with the schedule, depth and drop rules
   * - ``cfec_commit_arbiter_tb``
     - commit arbiter
     - slot-level reference of the four arbitration rules
   * - ``cfec_decoder_smoke_tb``
     - decoder
     - independent C braid encoder
   * - ``cfec_output_tb``
     - deframer and output stage
     - payload and FIFO reference of the output rules
   * - ``cfec_regs_tb``
     - register block
     - register map as specified
   * - ``cfec_ram_tb``
     - RAM and clock-gate wrappers, both views
     - exerciser models

galois checks the component encoder and the t=2 decoder (``code_galois``), and
the C model runs on its own for the noisy chain (``model_chain_noisy_n32``,
``model_chain_noisy_n128``).

Coverage
--------

Every N = 32 and unit test build of ``make test`` carries line and
cover-point coverage, and every run writes its database. The full-size models
are built without it, because their instrumented build takes over an hour.
Note that the flip budget cannot be exceeded at N = 32, where a bank has
four lanes of at most two flips each against a budget of 8, so
``c_budget_drop`` is reached only by the full-size runs. Two cover points of
the bound modules are not planned for the same reason: c_late_drop_after_budget_drop
needs a budget drop, and c_report_with_last_clock needs a resynchronization
decided in the clock of the frame's last data clock, which at N = 32 the 16
overhead clocks of a frame never allow.
``make coverage`` runs no simulation. It merges the databases of the last
``make test`` and fails when a database is missing, older than the RTL or
written by a test that failed. It writes an annotated copy of the sources to
``build/coverage/annotated`` and checks these targets:

- 90% of the line points and 90% of the branch points of ``rtl/``, summed over
  all files, with testbenches, checkers and cover modules left out;
- every cover point named in this plan is hit at least once;
- every test passes and writes its database.

A line point is one of the statement blocks that Verilator counts. A branch
point is one arm of an ``if``, a ``case`` item or one side of a conditional
operator. A point counts once, however many instances and builds contain it,
and it is hit when any of them hit it. The full and reduced builds therefore
add up on the same source lines.

Exclusions are listed in ``dv/coverage_waivers.txt``, one folder or line
range per line, each with the code it excludes and its reason. Only points that
no simulation can hit are excluded: functions that set constants at
elaboration, arms that the design cannot reach, and the simulation models of
the platform macros. A line range names the text of its first line and, for
more than one line, of its last line after `` ... ``. A folder names a text
that every file in it holds. ``make coverage`` fails, naming the waiver, when
that text is no longer on those lines, because an edit that moves the RTL
would otherwise exclude whatever lands there. An exclusion that matches no
point is reported as a warning.

Cover points are ``cover property`` statements in one bound module per unit
(``rtl/checkers/cfec_cover_*.sv``, listed in ``rtl/cfec_covers.f``). They are
compiled into every build that carries coverage. Testbenches and checkers are built
without line coverage (``dv/coverage.vlt``), because instrumenting them makes
the full-size builds several times slower.

Front end
---------

Combiner and tracker
^^^^^^^^^^^^^^^^^^^^

We check the demapping and quantizer thresholds of both modulations against
the reference on random samples and noise-enhancement factors, and the
combiner's soft bits against floating point in NumPy. The tracker phases change
the fault level, so cores enter and leave the fault state.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature or case
     - Test
     - Cover points
   * - QPSK and 16QAM demapping, thresholds per group
     - ``combiner_n32``, ``combiner_n128``, ``combiner_numpy``
     - ``c_qam_word``
   * - EWMA, group timing and a strobe that cuts a group short
     - ``combiner_n32``, ``combiner_n128``
     - ``c_group_cut_by_strobe``
   * - core fault after ``FAULT_ENTER`` bad groups, recovery after
       ``FAULT_EXIT`` good ones, and a bad run that is broken before it counts
     - ``combiner_n32``, ``combiner_n128``
     - ``c_fault_enter``, ``c_fault_exit``, ``c_fault_run_broken``
   * - erasures from a faulted core
     - ``combiner_n32``, ``combiner_n128``
     - ``c_erased_word``
   * - silent words erased whatever the quantizer set holds
       (``a_silent_word_erased``), in both modulations: values at -7, +8 and
       -8, loud ignored 16QAM lanes, one polarization silent, a faulted core
       and a stopped one
     - ``combiner_n32``, ``combiner_n128``, ``top_qpsk_core_dies_n32``
     - ``c_silent_word``
   * - a core faulted in a group that a held set skipped is still erased
     - ``combiner_n32``, ``combiner_n128``, ``top_qpsk_fault_short_group_n32``
     - ``c_skipped_fault_erased``
   * - stopped clock of a disabled core, and every edge of the gated clock
       against the rule of a stopped core (``a_gated_edges``)
     - ``combiner_n32``, ``combiner_n128``
     - ``c_core_clock_stopped``

Frame aligner
^^^^^^^^^^^^^

Framed random traffic goes through one aligner with alignment words below, at
and above ``AW_TOL`` errors, corrupted lane markers and slips of a few
symbols. Alternate runs restart through ``rst_n`` and through the core enable.
The reference gives every data clock its soft bits, its erasure mark and its
missed mark, so a word beyond ``AW_TOL`` in lock is checked in every run.

With ``+apply`` the testbench changes the modulation, the core count or both
in mid-frame, with up to three idle clocks on each side of the boundary. The
first frame of the new stream starts in the last word entered under the old
settings, and its alignment word has one symbol there, as many as fit short of
the whole word, or all of them. The reference hunts only from the first word
under the new settings. Each run also checks the count of the first frame the
lane emits after the apply, which must be the ``LOCK_CNT``-th frame after the
straddling one (the first for a count of 0 or 1). At N = 128 the search window
holds two words, so the word before the boundary is a candidate only in the
clock of the change, and only ``aligner_apply_n32`` can show an early take.

Both modes end with four missed-word runs, in QPSK and 16QAM, with the frames
on a clock boundary and off it. After the lock each run misses 1, 2 and
``UNLOCK_CNT`` - 1 alignment words, with a match after every group, and then
``UNLOCK_CNT`` words in a row, before it locks again. The combiner erases
nothing in these runs. The testbench knows each frame at the lane by its
marker count and checks that every data clock of a missed frame leaves with
the missed mark, unerased and with its soft bits as sent, that the matched
frames around it leave unmarked, and that the frame whose miss unlocks the
lane does not leave at all.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature or case
     - Test
     - Cover points
   * - hunt, check and lock, with a miss in check
     - ``aligner_n32``, ``aligner_n128``
     - ``c_lock``, ``c_check_miss``
   * - a single miss in lock, and unlock after ``UNLOCK_CNT`` misses
     - ``aligner_n32``, ``aligner_n128``
     - ``c_lock_miss_tolerated``, ``c_unlock_on_misses``
   * - every data clock of a frame whose alignment word missed in lock leaves
       with the missed mark and every other data clock without it
       (``a_missed_frame_marked``), and the erasure mark comes only from the
       combiner (``a_erasure_from_combiner``), after runs of 1, 2 and
       ``UNLOCK_CNT`` - 1 misses and at the unlocking miss, in both
       modulations, on and off a clock boundary
     - ``aligner_n32``, ``aligner_n128``, ``aligner_apply_n32``,
       ``aligner_apply_n128``
     - ``c_missed_frame_marked``
   * - lane marker with a wrong check, core ID after ``ID_PERSIST`` frames
     - ``aligner_n32``, ``aligner_n128``
     - ``c_bad_marker_in_lock``, ``c_core_id_accepted``
   * - core ID read from a marker whose ID columns check while the whole check
       fails, and a skipped marker inside a run, at the 16QAM threshold
     - ``aligner_n32``, ``aligner_n128``, ``top_qam16_core_id_n32``,
       ``model_core_id_qam16_n128``
     - ``c_id_from_wrong_marker``, ``c_id_marker_skipped_in_run``
   * - lock in 16QAM and in three-core frames
     - ``aligner_n32``, ``aligner_n128``
     - ``c_lock_qam``, ``c_lock_three_core``
   * - modulation or core count change sends a locked lane to hunt
     - top modulation-change case, ``aligner_apply_n32``,
       ``aligner_apply_n128``
     - ``c_settings_change_in_lock``
   * - the hunt after an apply skips an alignment word that starts in the last
       word under the old settings, in both directions and at a core-count
       change, and takes the next one
     - ``aligner_apply_n32``, ``aligner_apply_n128``, ``top_mix13_n32``
     -
   * - a frame whose alignment word misses in lock on one lane, or on some
       lanes but not on all, leaves unflagged and right while the lanes stay
       locked, in both modulations, with three cores and at both sizes, with
       ``AW_TOL`` + 1 or 16 wrong bits in the word
     - ``top_qpsk_aw_miss_n32``, ``top_qam16_aw_miss_n32``,
       ``top_qpsk_three_core_aw_miss_n32``, ``top_qpsk_aw_miss_n128``,
       ``top_qpsk_aw_one_lane_n32``, ``top_qam16_aw_one_lane_n32``,
       ``top_qpsk_aw_one_lane_n128``, ``top_qam16_aw_one_lane_n128``,
       ``top_qpsk_three_core_aw_lanes_n32``, ``top_qpsk_aw_some_lanes_n32``
     -
   * - a frame whose alignment word misses on every enabled lane leaves
       erased, and the frame before it leaves flagged with its payload right,
       with four and three cores
     - ``top_qpsk_aw_all_lanes_n32``, ``top_qpsk_three_core_aw_lanes_n32``
     -
   * - ``UNLOCK_CNT`` - 1 misses in a row, a match and one more miss, with no
       unlock
     - ``top_qpsk_aw_miss_run_n32``
     -
   * - an alignment word in lock with exactly ``AW_TOL`` wrong bits, which
       matches, and one with ``AW_TOL`` + 1, which misses
     - ``top_qpsk_aw_tolerance_n32``
     -

Deskew and lane reorder
^^^^^^^^^^^^^^^^^^^^^^^

The deskew testbench runs named scenarios: zero skew, random skews within the
limit in both modulations, one lane beyond the limit, a lane locking a frame
late at the limit, a slip of the latest lane at the limit with rejoins at the
old and at an earlier skew, swapped and duplicate IDs, all lanes lost,
software requests, the latency-bound rule, three cores, gaps in the line, a
reset in traffic, and a core stopped by an apply at a frame boundary with 0,
1, 2 or 9 idle clocks before the read time. Two directed scenarios check
counts worked out by hand. With ``READ_MARGIN`` at 1 and zero skew every
frame start falls in the boundary clock, and software requests at the first
frame after synchronizing and in mid-traffic must each lose only the frame
that decided them. One lane whose markers announce one count ahead for three
frames must count two skew overflows. Every output clock must carry
the frame's ``REL_THR``, which cycles through its four values by scenario.
With ``+random_threshold`` (``deskew_threshold_n128``) it is drawn instead,
which moves the random stream of every later scenario. The latency of a
frame is counted in valid clocks up to its first read and in clocks after it,
because the output registers run on every clock and a frame read just before
the line stops leaves in the idle clocks.

Each lane marks the frames whose alignment word its aligner missed. In the
named scenarios above a fixed pattern over the frame number gives frames that
every lane missed, frames in which some lanes missed and clean frames. The
model judges a frame on the lanes that serve it at data clock 0. When all of
them missed, it expects on every data clock each serving lane erased with zero
soft bits and the others substituted, and otherwise the frame as written.
``frame_missed`` must be set on data clock 0 of exactly those frames. Outside
a data clock the lanes drive junk on the mark. Six directed scenarios follow,
and each must read a given number of missed frames and of frames with a missed
lane kept:

- every serving lane misses in four frames of a four-core run, two of them in
  a row;
- three cores in 16QAM, with the disabled lane carrying the opposite mark;
- some serving lanes miss and the others match, with swapped cores;
- the only lane that matched has no accepted ID;
- the only lane that matched is beyond the skew limit and substituted;
- a lane unlocks at data clock 40 of a missed frame, which must stay erased
  to its end, and the only matched lane of a later frame unlocks inside it,
  which must leave that frame as written.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature or case
     - Test
     - Cover points
   * - resynchronization behind a late lane within the limit
     - ``deskew_n32``, ``deskew_n128``
     - ``c_resync_late_lane``
   * - latency-bound, lost-lanes and software resynchronization, and a
       request that meets an automatic one
     - ``deskew_n32``, ``deskew_n128``
     - ``c_resync_lag``, ``c_resync_lost``, ``c_resync_request``,
       ``c_resync_request_with_rule``
   * - spread exactly at the skew limit, and a lane that slips there
     - ``deskew_n32``, ``deskew_n128``
     - ``c_skew_at_limit``, ``c_slip_at_skew_limit``
   * - spread beyond the limit
     - ``deskew_n32``, ``deskew_n128``
     - ``c_skew_overflow``
   * - search after a resynchronization from the boundary clock of its
       decision, the boundary that ends the delay included
     - ``deskew_n32``, ``deskew_n128``
     - ``c_search_boundary_start``
   * - a lane whose counts jumped takes no part in the late-lane rule or the
       overflow until it has written the start of the frame just read
     - ``deskew_n32``, ``deskew_n128``
     - ``c_lane_missed_last_start``
   * - swapped cores, duplicate ID alarm, substituted lane
     - ``deskew_n32``, ``deskew_n128``
     - ``c_lane_remapped``, ``c_id_alarm``, ``c_lane_substituted``
   * - a frame whose every serving lane missed its word leaves erased with the
       missed mark on data clock 0 (``a_missed_frame_erased``,
       ``a_missed_mark_on_start``), with four and three cores, when the only
       matched lane is unmapped or beyond the skew limit, and to its end when
       a lane unlocks inside it. A frame whose serving lanes did not all miss
       leaves as written, also when its only matched lane unlocks inside it.
       A lost frame carries no missed mark.
     - ``deskew_n32``, ``deskew_n128``
     - ``c_missed_frame``, ``c_missed_lane_kept``
   * - core-ID bound from the core count of the samples, also at boundaries of
       the unsynchronized timer
     - ``deskew_n32``, ``top_qpsk_gap_apply_n32``
     - ``c_bound_moves_unsynchronized``
   * - resynchronization reported to the interleaver after the frame's last
       clock, and the flush strobe after the last write or after the decision
     - ``deskew_n32``, ``interleaver_n32``, ``interleaver_n128``
     - ``c_report_after_frame``, ``c_flush_after_write``,
       ``c_flush_after_decision``
   * - synchronized state entered only after a frame boundary and left only
       in the clock after a decision to resynchronize, and no request kept
       while not synchronized (assertions of ``cfec_deskew_checker``)
     - ``deskew_n32``, ``deskew_n128``, every top-level test
     -

Interleaver
^^^^^^^^^^^

The interleaver testbench rebuilds each frame's map from the per-tributary bit
streams. It runs four cores, three cores, both mixed with gaps, and a reset in
mid-frame followed by a frame tail that must be ignored.

About one frame in four is driven as a missed frame, with the mark on data
clock 0 and junk on the other clocks. Around each resynchronization the frame
before the report and the discontinuity-marked frame after it are missed in
turn, alone and together. ``frame_missed`` must be set on the first write of
exactly those frames, with four and three cores.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature or case
     - Test
     - Cover points
   * - row map, three-core gearbox
     - ``interleaver_n32``, ``interleaver_n128``
     - ``c_three_core_write``
   * - erasure and discontinuity marks on row writes
     - ``interleaver_n32``, ``interleaver_n128``
     - ``c_erased_write``, ``c_discontinuity_write``
   * - missed mark on the first write of a missed frame only
       (``a_missed_mark_on_first_write``), with four and three cores and around
       a resynchronization
     - ``interleaver_n32``, ``interleaver_n128``
     - ``c_missed_three_core_write``

Decoder
-------

The decoder testbench fills braid blocks from the C model and compares every
drained row and block flag with it. Its cases are these:

- ``noiseless`` sends back-to-back blocks and expects no flag after the first;
- ``errors`` steps the error rate from 0 to 2%, ``gaps`` adds random gaps
  between writes, and ``nogate`` runs with ``GATE_EN`` clear;
- ``marks`` adds erased writes, a discontinuity, reliable errors and three
  missed frames;
- ``erasure`` sends clean blocks with one erased write each, at the first,
  last and inner writes;
- ``idle`` puts idle clocks before writes 0, 1 and 15 of every block;
- ``late`` searches seeds for a stream in which a late crossing commit makes
  the retiring pair nonzero;
- ``flush`` resynchronizes twice after whole frames, with gaps of more than
  seven intervals;
- ``review`` replays the sequences of the design review (a late crossing
  update, a row with three errors freed by single-error columns, four errors
  in W1's row that bank 0 would complete through W0, and the diagonal tile);
- ``stall`` sends stall patterns of three and four errors that cannot be
  broken;
- ``reset`` pulses ``rst_n`` in mid-block three times and once before the
  first write of a frame;
- ``long`` runs long random blocks near the threshold.

A missed frame is driven with the missed mark on its first write. Most are
erased as the deskew sends them (every write with the erasure mark and zero
soft bits), and one in ``marks`` and one in ``reset`` keep clean data. The
frame before each missed frame is sent without errors, so the missed-frame
rule is the only reason to flag most of its blocks. The placements are these:

- in ``marks``, a clean missed frame, and two erased ones in a row, so the
  second also flags the first;
- in ``flush``, a missed frame before the first gap, one after the frame that
  follows it, and one that starts right after the second gap, where the slots
  below hold only the forced shifts;
- in ``reset``, a missed frame two blocks before a reset, one that is the
  first write after a reset, and one that starts five blocks after a reset,
  where the sixth slot below is still cleared.

The testbench works out from its own stream which blocks sit in the six slots
below each missed frame. Every such block that leaves must be flagged with
the model's missed-frame reason, and no other block may carry that reason.
The run fails unless at least one block leaves flagged for this reason alone.

The smoke test feeds blocks from an independent C braid encoder. The engine
tests take every syndrome of the reduced code, and random ones of the full
code, through the decision table.

The arbiter testbench drives random candidates straight into the commit
arbiter, with flip offsets drawn mostly from the tile of the read and of the
next read, and random touched flags. Its reference applies the rules of
Arbitration in the interface specification slot by slot and checks the
granted decodes, their own and crossing updates, the flip ports, the flips
merged by window slot that the window takes, the W0 flag and the activity
count. The crossing syndromes are left to the decoder tests.
Phases go from sparse to dense candidates, with idle clocks between slots in
one of them. The run fails unless every drop rule has fired, a late stale drop
after a shift included, and at N = 128 a budget drop too.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature or case
     - Test
     - Cover points
   * - decision table, reject of a two-error locator with odd parity or no
       roots
     - ``engine_n32``, ``engine_n128``, ``engine_bank_n32``,
       ``engine_bank_n128``
     - ``c_decision_reject``
   * - reliability rule
     - ``decoder_marks_n32``, ``decoder_long_n32``
     - ``c_reliable_reject``
   * - rules 1 and 3, early stale drop by a touched entry, late stale drop by
       the commits one and two slots earlier, and across a shift
     - ``decoder_errors_n32``, ``decoder_long_n32``, ``decoder_errors_n128``,
       ``arbiter_n32``
     - ``c_stale_drop_touched``, ``c_late_drop_two_slots``,
       ``c_late_drop_two_slots_across_shift``, ``c_late_drop_one_slot``,
       ``c_late_drop_one_slot_across_shift``
   * - rule 2, flip budget
     - ``decoder_long_n128``
     - ``c_budget_drop``
   * - rule 4, same-slot rule on the diagonal tile
     - ``decoder_long_n128``, ``arbiter_n32``
     - ``c_same_slot_drop``
   * - W0 flag after a bank 0 column-part flip
     - ``decoder_review_n32``
     - ``c_w0_flip_flag``
   * - stall pattern retires nonzero and leaves flagged, schedule unchanged
     - ``decoder_stall_n32``
     - ``c_retire_nonzero``
   * - erased and discontinuity-marked blocks are flagged
     - ``decoder_marks_n32``
     - ``c_erased_block_flag``, ``c_discontinuity_block``
   * - the six blocks below the first write of a missed frame are flagged
       with a zero store and no erasure, also next to a flush and a reset
     - ``decoder_marks_n32``, ``decoder_flush_n32``, ``decoder_reset_n32``,
       ``decoder_reset_n128``
     - ``c_before_missed_flag``
   * - bank gating, the bank clock gate and early end
     - ``decoder_noiseless_n32``, ``decoder_errors_n32``
     - ``c_bank_gated``, ``c_bank_clock_stopped``, ``c_early_end``
   * - a gated bank's clock opens again ahead of its read
     - ``decoder_noiseless_n32``, ``decoder_idle_n32``
     - ``c_gated_bank_reopens``
   * - forced shifts while the window flushes, back to back, and the end of the
       flush at the first write of the next block
     - ``decoder_flush_n32``, ``top_qpsk_resync_rule_n32``
     - ``c_forced_shift``, ``c_forced_shift_back_to_back``,
       ``c_flush_ends_at_write``
   * - store invariant and no bit flipped twice (assertions, also proved by
       ``make formal``)
     - every decoder test
     -
   * - drain start a fixed 15 clocks after the completing write or forced shift
       (``a_drain_latency_fixed``, also proved by ``make formal``)
     - every decoder and top-level test
     -

Output and registers
--------------------

The output testbench drives drained blocks into the deframer and checks the
port against a payload and FIFO reference. Its sequences are random
backpressure, overflow with ``tready`` low, ``rst_n`` with ``tready`` low in
mid-frame, ``rst_n`` with a full FIFO, ``presetn`` alone in mid-frame, a frame
cut short by a frame start, blocks outside any frame, both resets together,
and a frame whose last beat arrives with one FIFO entry free. For the last
one the FIFO is filled with whole frames while ``tready`` is low, the sink
then takes exactly enough beats to leave 128 minus one frame, and one more
frame is sent.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature or case
     - Test
     - Cover points
   * - FIFO at 127 beats: a closing beat, or a frame's last beat written whole
     - ``output_n32``, ``output_n128``
     - ``c_fifo_close_at_one_free``, ``c_fifo_last_at_one_free``
   * - beat dropped at 128, rest of the frame dropped
     - ``output_n32``, ``output_n128``
     - ``c_fifo_drop_when_full``, ``c_frame_rest_dropped``
   * - ``rst_n`` closes an open frame, the offered beat is held
     - ``output_n32``, ``output_n128``
     - ``c_reset_closing_beat``, ``c_beat_held_in_datapath_reset``
   * - beats discarded after ``presetn`` until a first beat
     - ``output_n32``, ``output_n128``
     - ``c_discard_after_interface_reset``
   * - blocks outside any frame, a frame cut by a frame start
     - ``output_n32``, ``output_n128``
     - ``c_block_outside_frame``, ``c_frame_cut_by_start``
   * - beats written and dropped by the rules, passed once and in order,
       one ``tlast`` per frame (``cfec_output_order_checker``, also proved by
       ``make formal``)
     - ``output_n32``, ``output_n128``, every top-level test
     -

The register testbench checks reset values, access types, byte strobes,
unmapped addresses, the apply rules, interrupts, counters and ``presetn``.
A counter is forced close to its largest value and then incremented past it.

The APB driver that the register and top testbenches share drives ``pstrb``
low in every read and a new ``pwdata`` in its setup and access phases, taken
from a fixed sequence of its own, because APB4 leaves ``pwdata`` free in reads.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature or case
     - Test
     - Cover points
   * - a second apply while one is pending, a shadow write in the load clock
     - ``regs``
     - ``c_apply_while_pending``, ``c_shadow_write_at_load``
   * - write-one-to-clear against a new event, snapshot-and-clear against an
       increment
     - ``regs``
     - ``c_irq_clear_with_event``, ``c_snapshot_clear_with_event``
   * - unmapped access, partial byte strobes, ``CTRL.RESYNC``
     - ``regs``
     - ``c_unmapped_access``, ``c_partial_strobe_write``, ``c_resync_write``
   * - a block's corrections and its count in one clock, that clock meeting a
       snapshot, a snapshot-and-clear or a saturated ``CORR`` counter
     - ``regs``
     - ``c_snapshot_with_block``
   * - a read of ``ID`` with ``pwdata`` 0x1234_5678 in setup and 0x9ABC_DEF0
       in access
     - ``regs_read_pwdata``, ``regs``
     -

Top level
---------

Each top-level case is a file in ``dv/tests/cases`` that sets the channel, the
configuration and the events. The testbench checks every beat against the
model, the latency of every block against the 200-clock bound, and the
counters at the end.

.. list-table::
   :header-rows: 1
   :widths: 40 25 35

   * - Feature or case
     - Test
     - Cover points
   * - QPSK end to end, noiseless and noisy, both sizes
     - ``top_qpsk_noiseless_n32``, ``top_qpsk_noisy_n32``,
       ``top_qpsk_noiseless_n128``, ``top_qpsk_noisy_n128``
     -
   * - 16QAM end to end
     - ``top_qam16_noisy_n32``
     - ``c_qam_traffic``
   * - backpressure, and an output overflow that truncates and drops frames
     - ``top_qpsk_backpressure_n32``, ``top_qpsk_overflow_n32``
     - ``c_truncated_beat``
   * - each reset alone in mid-traffic, ``rst_n`` while ``tready`` is low, and
       an APB access in the first clock after each reset
     - ``top_qpsk_resets_n32``, ``top_qpsk_presetn_n32``,
       ``top_qpsk_rst_tready_n32``
     - ``c_datapath_reset_in_traffic``, ``c_interface_reset_in_traffic``,
       ``c_apb_after_datapath_reset``, ``c_apb_after_interface_reset``
   * - a core dies mid-frame
     - ``top_qpsk_core_dies_n32``, ``top_qpsk_core_dies_n128``
     - ``c_core_dies_mid_frame``, ``c_lock_lost_in_traffic``
   * - every core sends zeros from mid-frame for four frames and comes back,
       in both modulations and with three cores, with the block counters
       also checked against the flags seen at the sink
     - ``top_qpsk_cores_collapse_n32``, ``top_qam16_cores_collapse_n32``,
       ``top_qpsk_three_core_collapse_n32``, ``top_qpsk_cores_collapse_n128``
     -
   * - every core freezes for six frames at samples whose bits form a
       codeword braid, in both modulations, with three cores and at both
       sizes, from a frame's first overhead clock, from its lane marker and
       from a data clock in each of blocks 0 to 3. The freeze lasts over the
       next alignment word, so the frame of the freeze, or the frame before
       it when the freeze starts with a frame, must leave with every block
       flagged (``+expect_frame_flagged``), and no wrong block may leave
       unflagged
     - ``top_qpsk_cores_freeze_n32``, ``top_qpsk_cores_freeze_ones_n32``,
       ``top_qpsk_cores_freeze_offset_n32``, ``top_qam16_cores_freeze_n32``,
       ``top_qam16_cores_freeze_offset_n32``,
       ``top_qpsk_three_core_freeze_n32``,
       ``top_qpsk_cores_freeze_block0_n32``,
       ``top_qam16_cores_freeze_block1_n32``,
       ``top_qam16_cores_freeze_block2_n32``,
       ``top_qpsk_cores_freeze_block3_n32``, ``top_qpsk_cores_freeze_n128``,
       ``top_qpsk_cores_freeze_frame_n128``,
       ``top_qpsk_cores_freeze_point_n128``
     -
   * - every core freezes inside a frame and thaws before the next alignment
       word. Only the blocks of that frame that are filled only from frozen
       samples may leave unflagged and wrong (``+limit_frame`` and
       ``+limit_blocks``), and one of them must
     - ``top_qpsk_cores_freeze_short_n32``
     -
   * - legitimate traffic with an all-zero or all-one payload at low noise,
       every frame after the start unflagged
     - ``top_qpsk_zero_payload_n32``, ``top_qpsk_ones_payload_n32``
     -
   * - cores swapped in the fan-out
     - ``top_qpsk_swap_n32``, ``top_qpsk_three_core_n32``
     - ``c_cores_swapped``
   * - a lane that locks late at the skew limit, and the latency at maximum
       skew
     - ``top_qpsk_skew_limit_n32``, ``top_qam16_skew_limit_n32``,
       ``top_qpsk_skew_limit_n128``
     - the deskew cover points, bound in the top as well
   * - skew at the limit while one core slips a frame
     - ``top_qpsk_skew_slip_n32``
     - ``c_slip_at_skew_limit`` (bound in the top as well)
   * - stall pattern flows out flagged without a hang
     - ``top_qpsk_stall_n32``
     - ``c_flagged_beat``, ``c_retire_nonzero`` (bound in the top as well)
   * - a single error and a row of three errors that make a decode stale,
       corrected and unflagged
     - ``top_qpsk_review_n32``
     -
   * - modulation change through the shadow registers under traffic
     - ``top_qpsk_mode_change_n32``
     - ``c_modulation_change_in_traffic``
   * - three cores, both modulations
     - ``top_qpsk_three_core_n32``, ``top_qam16_three_core_n32``
     - ``c_three_core_traffic``
   * - a core count change under traffic
     - ``top_qpsk_core_count_change_n32``
     - ``c_core_count_change_in_traffic``
   * - activity counts at 1 dB above the threshold (target 3)
     - ``top_qpsk_target3_n128``
     -
   * - a change to three cores that keeps the port with ID 3 enabled, the
       fan-out moving logical core 2 onto it
     - ``top_qpsk_core_count_alarm_n32``
     -
   * - a change of modulation and core count in one apply, and core-count and
       modulation changes with skewed ports, with a skew of a fraction of a
       clock and with idle clocks
     - ``top_qpsk_mode_and_cores_n32``, ``top_qpsk_core_count_skew_n32``,
       ``top_qpsk_mode_change_skew_n32``,
       ``top_qpsk_mode_change_offset_n32``, ``top_qpsk_mode_change_gaps_n32``
     -
   * - applies one frame apart, an apply that changes neither ``MOD`` nor
       ``CORE_EN``, and ``tready`` held low across an apply
     - ``top_qpsk_apply_back_to_back_n32``, ``top_qpsk_apply_unchanged_n32``,
       ``top_qpsk_apply_tready_low_n32``, ``top_qpsk_apply_tready_gap_n32``
     -
   * - ``presetn`` while an apply is pending, in the clocks after it loads,
       and a frame after it loads, and ``rst_n`` while an apply is pending
       and in the clocks after it loads
     - ``top_qpsk_presetn_in_apply_n32``, ``top_qpsk_presetn_at_load_n32``,
       ``top_qpsk_presetn_after_load_n32``, ``top_qpsk_rst_in_apply_n32``,
       ``top_qpsk_rst_at_load_n32``
     -
   * - ``presetn`` 0, 1, 7 and 8 clocks after the last valid word of a frame
       with a read margin of 20, so that the reset margin resynchronizes at
       the next boundary (at 8 one boundary later), and 4 clocks after a
       three-core frame.
       In the last case the frames around the reset are erased, so the sink
       cannot tell a three-core timing of the next frame from a four-core one.
     - ``top_qpsk_presetn_at_frame_end_n32``,
       ``top_qpsk_presetn_after_frame_n32``,
       ``top_qpsk_presetn_after_frame_late_n32``,
       ``top_qpsk_presetn_at_boundary_n32``,
       ``top_qpsk_presetn_three_core_frame_n32``
     -
   * - a port at the skew limit that repeats 8 DP symbols (spread of 34
       clocks, all lanes in time), and a port 8 clocks past the limit
     - ``top_qpsk_slip_repeat_n32``, ``top_qpsk_skew_overflow_n32``
     -
   * - a lane one clock late that misses a frame start with ``UNLOCK_CNT``
       at 1, and is still locked and late at the read time of that frame
     - ``top_qpsk_late_unlock_n32``
     -
   * - ``CTRL.RESYNC`` with a read margin of 1 and no skew, so that every lane
       writes data clock 0 of the frame decided in its boundary clock, and the
       next frame must be the first after the gap
     - ``top_qpsk_resync_boundary_n32``
     -
   * - the markers of one core announcing the frame count plus one, with their
       check fields right, for three frames (six at N = 128), so that the core
       sits out one decision between two skew overflows
     - ``top_qpsk_count_jump_overflow_n32``, ``top_qpsk_count_jump_overflow_n128``
     -
   * - a change to three cores and back to four under traffic, with every
       frame between the disturbances decoded, in QPSK and in 16QAM with
       swapped and skewed ports
     - ``top_qpsk_core_count_return_n32``, ``top_qam16_core_count_return_n32``
     -
   * - a core stopped and started again in three-core mode while its port
       carries only the unused core or a copy of another core, and a started
       core at a skew of its own that makes the read side resynchronize
     - ``top_qpsk_core_swap_noise_n32``, ``top_qpsk_core_swap_id_n32``,
       ``top_qam16_core_swap_skew_n32``
     -
   * - seeded scenarios mixing modulation, core count, swaps, skew, noise,
       factor swings, idle clocks, backpressure and stall patterns
     - ``top_mix1_n32``, ``top_mix2_n32``, ``top_mix3_n32``, ``top_mix6_n32``,
       ``top_mix7_n32``, ``top_mix8_n32``, ``top_mix9_n32``, ``top_mix13_n32``,
       ``top_mix17_n32``, ``top_mix18_n32``, ``top_mix35_n32`` to
       ``top_mix46_apb_n32``
     -
   * - ``rst_n`` 2 clocks before the design decides the resynchronization that
       ``CTRL.RESYNC`` asks for, after the model has decided it, with a frame
       open at the output
     - ``top_qpsk_rst_before_decision_n32``
     -
   * - the same scenarios with one ``rst_n`` and one ``presetn`` each, in
       mid-frame, near an apply's load, near a resynchronization decision,
       in the flush and with ``tready`` low
     - ``top_mix47_resets_n32`` to ``top_mix60_resets_n32``,
       ``top_mix61_resets_n128``, ``top_mix62_resets_n128``
     -
   * - ``presetn`` with every CFG field away from its reset value, and
       ``presetn`` and ``rst_n`` a few clocks apart in either order
     - ``top_qpsk_presetn_config_n32``, ``top_qpsk_presetn_then_rst_n32``,
       ``top_qpsk_rst_then_presetn_n32``
     -
   * - each reset while the output FIFO is full and frames are dropped, and
       ``presetn`` in the gap that ``CTRL.RESYNC`` opens
     - ``top_qpsk_rst_overflow_n32``, ``top_qpsk_presetn_overflow_n32``,
       ``top_qpsk_presetn_in_resync_n32``
     -
   * - heavy backpressure across ``CTRL.RESYNC`` and across changes of
       modulation and core count, and ``CTRL.RESYNC`` at an apply's boundary
     - ``top_qpsk_resync_backpressure_n32``, ``top_qam16_mode_backpressure_n32``,
       ``top_qpsk_overload_change_n32``, ``top_qpsk_resync_at_apply_n32``
     -
   * - an apply and ``CTRL.RESYNC`` after the decision that fixes the first
       read time of a synchronization and before that read, after ``rst_n``
       and after a resynchronization
     - ``top_qpsk_apply_first_read_n32``, ``top_qpsk_resync_first_read_n32``,
       ``top_qpsk_resync_first_read_skew_n32``
     -
   * - counts of zero, ``READ_MARGIN`` of 0 and above 48
     - ``top_qpsk_zero_counts_n32``, ``top_qpsk_margin_clamp_n32``
     -
   * - APB traffic while the stream runs, an apply of every CFG register, and
       both resets in one clock
     - ``top_qpsk_apb_traffic_n32``, ``top_qpsk_apb_rel_thr_n32``,
       ``top_qam16_apb_core_dies_n32``, ``top_mix10_apb_n32``,
       ``top_qpsk_apb_both_resets_n32``, ``top_qpsk_apb_snapshot_clear_n32``
     -
   * - a core that faults while ``CORE_EN`` stops it, with the ``CORE_FAULT``
       interrupt enabled, and an apply that enables it while still faulted
     - ``top_qpsk_core_fault_stopped_n32``
     -
   * - a port stopped by an apply, with 16 idle clocks between the boundary
       where the apply loads and the read time of that frame, at both sizes
     - ``top_qpsk_stop_idle_n32``, ``top_qpsk_stop_idle_n128``
     -
   * - every counter across a lone ``rst_n`` in mid-traffic, and the tracker
       counters and ``NOISE_VAR`` across a lone ``presetn`` after an apply of
       ``BER_EDGE`` and ``EWMA_SHIFT``
     - ``top_qpsk_apb_rst_counters_n32``, ``top_qpsk_apb_presetn_tracker_n32``
     -

A case file can rewire the fan-out for the switched frames
(``switch_port_core``), and ``mix`` draws a whole scenario from the case's
seed and a number within the specification's limits: a permuted fan-out,
skews of 0 to 128 DP symbols, one change of modulation, core count or both
that is applied and later applied back, and the line settings. The run prints
what was drawn. ``+trace_frames`` prints every frame the sink takes with the
transmitted frame its first beat is nearest to.

The frozen-core cases hold every sample of a dead port at ``dead_value`` in
every lane, with Gaussian noise of standard deviation ``dead_sigma`` drawn from
the dead-port random stream, and ``payload`` sends random, all-zero or all-one
payload bits. Without these keys the stimulus of a case is unchanged bit for
bit. A case with a limit gives its blocks in its comment, worked out from
the freeze clock and the interleaver's row writes. With
``+expect_frame_flagged=F`` every block of transmitter frame F must leave
flagged. The scoreboard also notes, for every frame, which blocks left with
a payload bit wrong, flagged or not.

With ``mix_resets`` a mix also draws one ``rst_n`` and one ``presetn``, from a
random stream of its own, so the draws of a mix without the key stay as they
were. The first reset falls near the first apply and the second near the apply
back, about 16 frames later, so the two are never close. Each is placed in one
of these situations, drawn with its offset:

- mid-frame, 10 to 90 clocks before the last valid word of a read-side frame;
- within 24 clocks of an apply's load;
- near a resynchronization decision, from 8 clocks before it (3 for
  ``presetn``) to 8 clocks after;
- in the flush, 16 to 96 clocks after a resynchronization decision;
- inside a window of ``tready`` held low.

Only the first reset is timed from a resynchronization, because the first
reset can take away the one that the apply back would cause. The two resets
never share a situation. ``datapath_reset_anchor`` and
``interface_reset_anchor`` name the event (``frame``, ``apply`` or ``resync``)
that the testbench takes at or after the reset clock, and
``datapath_reset_offset`` and ``interface_reset_offset`` give the clocks from
that event to the first low clock. An apply is timed from the design's load,
8 clocks after the last valid word of the boundary enters, and a
resynchronization from the design's decision. Both are known to the testbench
before the design reaches them, because the model runs ahead. Frame ends and
loads are predicted as if no idle clock came, so idle clocks can move a reset a
few clocks from its offset. The run prints the draws and every reset timed from
an event with that event, and fails if an event never comes. A reset
can move the read of the frame that an apply is written for, so with
``late_applies`` the apply goes out before the first frame read from that frame
on. Such a mix expects no resynchronization, because a reset can also take them
away. An N = 128 mix runs for 8 frames after the apply back, and an N = 32 mix
for 24. On the builds that the other top-level cases use, an N = 32 mix runs in
2 to 4 s and an N = 128 mix in about 13 s.

After ``rst_n`` the scoreboard takes the first frame whose first beat matches
a model frame up to the first frame read after the reset. Once the output stage
has closed the frame that ``rst_n`` cut, every later frame is compared with the
model's frames from the first one read after the reset. Erased frames from
before the reset can share the first beat of that frame, as they do in
``top_mix56_resets_n32`` and ``top_mix60_resets_n32``.

Two options make a run check more than the model. With ``+expect_decoded``
every frame must leave unflagged when it and the frames read on either side of
it in the same synchronization had no lane substituted and were not read at
the boundary where an apply loads, and the stretch before, between and after
the applies must each hold at least four such frames. With
``+expect_no_id_alarm`` the ``ID_ALARM`` interrupt source must still be clear
at the end. Both are used by the cases that stop and start cores, because the
model checks core IDs only when a synchronized read side decides a frame.

Two case keys hold the read side to fixed numbers besides the model. With
``expect_skew_overflows`` the testbench reads ``IRQ_RAW`` every 16 clocks and
counts and clears every ``SKEW_OVERFLOW`` it sees, and that count,
``SKEW_OVERFLOWS`` and the model's count must all equal the key. With
``expect_after_gap`` the first frame that the sink takes from
``resync_frame`` on, found from its first beat and the transmitted payload,
must be the frame the key names, with its first beat flagged by the start
mark, and the frame before it must be ``resync_frame`` - 1. The model must put
the discontinuity mark on the same frame. ``count_core``, ``count_first``, ``count_last`` and
``count_offset`` add an offset to the frame count in the markers of one
logical core over a span of transmitter frames, with the check field right.

The case keys ``spoil_core``, ``spoil_first`` and ``spoil_last`` spoil the
alignment words of one logical core over a span of transmitter frames in their
first 16 bits. ``spoil_cores`` gives a mask of logical cores in place of
``spoil_core``. With ``spoil_bits`` those words have exactly that many bits
wrong instead, spread evenly over the word. Each ``spoil_frame`` line spoils
the words of one more frame with a count of its own, on the cores of the case
or on those of a mask given as its third number, and for that frame it
replaces the span.

With ``+expect_missed=K`` the frames after the first K at the sink must follow
one another and leave unflagged, apart from the frames that these rules name.
A frame whose word has more than ``AW_TOL`` wrong bits on every enabled lane is
a missed frame, and it must leave with all six blocks flagged. So must the
frame before it, and that frame's payload must still be right. The first
block of the frame after a missed frame pairs with erased bits, so that frame
may hold a run of flagged blocks from block 0. A frame whose word misses on
some lanes and not on others gets no exception. At least four frames must
decode after the last frame with a missed word. At the end
``STATUS.LANE_LOCKED`` must show every enabled lane, and ``LOCK_LOST`` must
never have been pending.
``top_qpsk_aw_miss_n32`` also runs the APB traffic below, which compares
``STATUS`` with the model while the stream flows.

Other options make a case fail unless the event it was written for is seen.
With ``+expect_unflagged_after=2`` the noiseless cases allow flagged beats only
in the first two frames at the sink, because the first frame read is erased
while no core ID is accepted and the first block of the second frame pairs
with it. ``flip_bit`` lines in a case file flip chosen coded bits after
encoding, and ``top_qpsk_review_n32`` uses them for the design review's
stale-decode patterns, where ``+expect_stale_drops`` requires a stale drop in
the model for each pattern and the frames around it whole and unflagged.
``+expect_held_beat`` requires a beat that waits with ``tready`` low across
the fall of ``rst_n`` and whose frame then ends with its own last beat, and
``+expect_reset_closure`` requires a frame closed by ``rst_n``.

With ``+core_fault_check`` ``IRQ_EN`` holds ``CORE_FAULT`` alone from the
start, and ``irq`` must stay low while the model has raised no
``CORE_FAULT``. The testbench compares ``STATUS.CORE_FAULT`` and the
``CORE_FAULT`` bit of ``IRQ_RAW`` with the model a frame before the case's
apply and two frames after its load, and fails when the model then has no
enabled core faulted or has raised ``CORE_FAULT``. The reads stay away from
the load, because the specification gives no clock for the mask when
``CORE_EN`` changes. In ``top_qpsk_core_fault_stopped_n32`` port 1 is stopped
and sends zeros from the start, and the apply at frame 14 enables it with
four-core frames while its samples are still zero.

The cases added for the release reach these behaviours, which no earlier case
reaches:

- ``top_qpsk_presetn_config_n32`` puts the reset set in force over non-default
  values of every field, so the read side resynchronizes once ``READ_MARGIN``
  falls from 20 to 4, and the rewrite applies them again.
- ``top_qpsk_presetn_then_rst_n32`` lowers ``rst_n`` while the apply that
  follows ``presetn`` is pending, so it loads once the read side is not
  synchronized.
- ``top_qpsk_rst_then_presetn_n32`` lowers ``presetn`` while the lanes hunt
  after ``rst_n`` with a ``LOCK_CNT`` of 5, which the reset set cuts to 3.
- ``top_qpsk_rst_overflow_n32`` and ``top_qpsk_presetn_overflow_n32`` reset
  while the output FIFO is full and a frame is being dropped.
- ``top_qpsk_presetn_in_resync_n32`` lowers ``presetn`` in the synchronization
  gap.
- ``top_qpsk_resync_backpressure_n32`` truncates frames on both sides of a
  software resynchronization.
- ``top_qam16_mode_backpressure_n32`` holds ``tready`` low across the boundary
  of a change from 16QAM, with skew overflows after it.
- ``top_qpsk_overload_change_n32`` truncates frames all along, with the sink
  taking 38% of clocks, across a change to three cores in 16QAM and back.
- ``top_qpsk_resync_at_apply_n32`` sends ``CTRL.RESYNC`` and an apply to the
  same boundary, which makes one resynchronization.
- ``top_qpsk_zero_counts_n32`` runs every count at zero, so the aligner locks
  on its first match, with a core that dies for two frames.
- ``top_qpsk_margin_clamp_n32`` clamps a ``READ_MARGIN`` of 200 to 48.
- ``top_mix7_n32`` to ``top_mix9_n32`` draw from seeds of their own.
- ``top_mix13_n32`` applies back to 16QAM while an alignment word starts in
  the last word that port 3 entered under QPSK.
- ``top_mix17_n32`` and ``top_mix18_n32`` stop a port with an apply whose
  boundary is followed by an idle clock before the read time, so the frame
  read there must still take the stopped port's data clocks.
- ``top_qpsk_apb_traffic_n32`` applies new values of every CFG field but
  ``MOD``, ``CORE_EN`` and ``REL_THR`` under traffic, after clearing
  ``APPLY_DONE``.
- ``top_qam16_apb_core_dies_n32`` reads ``STATUS`` and the interrupts while a
  16QAM core dies.
- ``top_mix10_apb_n32`` keeps the APB traffic going through the testbench's
  applies to 16QAM with a stopped core.
- ``top_qpsk_apb_both_resets_n32`` lowers both resets in the same clock while
  the sink stalls.
- ``top_qpsk_apb_snapshot_clear_n32`` clears the counters under traffic.
- ``top_mix35_n32`` to ``top_mix46_apb_n32`` are twelve more draws, and
  mixes 37, 40, 43 and 46 run with the APB traffic below.
- ``top_qpsk_apply_first_read_n32`` writes an apply, and
  ``top_qpsk_resync_first_read_n32`` and
  ``top_qpsk_resync_first_read_skew_n32`` write ``CTRL.RESYNC``, after the
  read side has fixed the read time of its first frame and well before the
  frame boundary that precedes it. The read side is not synchronized until
  the clock after that boundary, so the apply loads in the next clock and the
  resynchronization request is dropped. The
  first resync case does this after ``rst_n`` and the second after the
  late-lane rule has resynchronized, and both fail if the model counts more
  resynchronizations than the case allows (``expect_resyncs_max``).

The top testbench binds ``cfec_top_apb_traffic`` in every build, and it stays
idle unless a case gives ``+apb_from``, apart from checking that ``irq`` stays
low while ``IRQ_EN`` is zero. Between the clocks ``+apb_from`` and ``+apb_to`` it
runs rounds of APB transfers while the stream flows, and it leaves the bus to
the testbench after each reset and in the frames of its own applies. It checks:

- one snapshot of the counters, with every decoder counter equal to the
  model's sum over exactly the blocks that ``BLOCKS_DECODED`` counts since
  the last clear, and ``FRAMES_OUT`` equal to the frames the sink took before
  the clock of the snapshot or before one of the two clocks ahead of it,
  because the specification gives no clock for its increment;
- ``BER_MARGIN``, ``BER_SAMPLES`` and ``NOISE_VAR`` against a reference that
  it computes from the sample ports by the rules of the channel-quality
  tracker, equal to its value at some clock up to 64 clocks before the read;
- ``STATUS`` and ``IRQ_RAW`` against the model once the model's view has been
  steady for 40 clocks;
- ``IRQ_STATUS`` and the ``irq`` pin under random ``IRQ_EN`` masks, a low pin
  whenever ``IRQ_EN`` is zero, and with ``+apb_clear`` a cleared
  ``APPLY_DONE`` that the next apply raises again;
- shadow writes with random byte strobes that read back and leave the active
  set and the stream alone, ignored writes to read-only registers, and
  unmapped addresses that read zero with ``pslverr``;
- a run of transfers with no idle clock between them, each read returning its
  own register.

With ``+apb_snapshot_clear`` every other snapshot also clears the counters, and
the values taken before each clear are added back, so the sums must still
follow the model and the reference.

The snapshot takes every counter in one clock, so a block's corrections and
its uncorrectable count must be in the same snapshot as the block itself. The
check has no slack, and a mismatch prints the model's sums one and two blocks
back. ``+apb_probe`` takes snapshots one
after another and fails on every decoder counter that differs from the
model's total at ``BLOCKS_DECODED``.

With ``+apb_apply_frame`` it applies new values of every CFG register before
that frame, placed as the testbench places its own applies, and tells the
model. With ``+both_resets`` it lowers ``rst_n`` and ``presetn`` in the same
clock for 8 clocks and reads ``ID`` in the first clock after. Across an apply
of ``BER_EDGE`` or ``EWMA_SHIFT`` the reference keeps one count and one E for
every clock from the model's load to 23 clocks after it at which the new value
may take over, and a read must match one of them. An apply of ``MOD`` turns
the ``NOISE_VAR`` check off.

Across a lone ``rst_n`` the decoder counters stay under check. The traffic
takes its first snapshot after the reset before any later block can drain, so
its ``BLOCKS_DECODED`` holds every block counted before the reset. When
``rst_n`` falls, the model makes the row writes of the frame being read up to
the last data clock read and counts the blocks that drain, so its count is
never below the design's. The snapshot's count must lie at most four blocks
below the model's, and the model's blocks between the two are the ones the
reset cut short, which every later snapshot and the final comparison leave
out. The case fails when no snapshot follows the reset.

Across a lone ``presetn`` the reference takes the reset values of
``BER_EDGE`` and ``EWMA_SHIFT`` from the word after the first low clock. The
counters restart at a clock near the rise that the pipeline decides, so a
read must equal the reference at some clock up to 64 clocks before it, less
the reference at some clock from 67 clocks before the rise to 4 after it.
These checks stay on only when the case's own values of ``BER_EDGE``,
``EWMA_SHIFT`` and ``MOD`` are the reset values, because the testbench writes
the case values again after its ``presetn``. A round whose transfers wait
across ``presetn`` is treated as cut by it. The case fails when no tracker
check follows the reset.

The case key ``apply_idle_clocks`` holds the input idle for that many clocks
right after the last valid word of the frame before ``apply_frame``, which is
the boundary where the apply loads. The run fails unless the model still has
the apply pending there, loads it and reads the next frame at the first valid
word after the idle clocks, and the sample ports saw exactly that many idle
clocks. The latency bound is not checked in such a case, because target 1
holds for an input without stalls.

For the repeated symbols at the skew limit, the design and the model serve
the lane again with a lead of 2 and count no overflow, although the spread of
the locked lanes is 34 clocks. Deskew and lane reorder in the interface
specification calls a lane whose spread exceeds the limit an overflow, and
also serves every lane whose lead is 1 to ``READ_MARGIN`` plus the limit, so
the test follows the second rule until the specification settles it.

Edges of the synchronized state
-------------------------------

These cases check Synchronized state in Deskew and lane reorder of the
interface specification. Each places an apply or ``CTRL.RESYNC`` so that it is
taken in a chosen clock near one edge, and we run one edge for every clock from
4 before the edge to 4 after it. The apply is a new ``REL_THR`` in
``CFG_QUANT``, and the next apply of the case writes the old value back.

The testbench finds the edge's clock from a copy of the model, which it replays
with every input the model has had and then runs ahead on the case's traffic
with no further request. It tells the model of the request before the model's
read side reaches that clock, and the model decides from its own edges when the
apply loads and which decision the request joins. Nothing is taken from the
design.

Around each edge the testbench reads ``STATUS`` in every transfer from 12
clocks before the edge to 8 after it, and it compares ``DESKEW_SYNCED`` and,
for an apply, ``APPLY_PENDING`` with the model's state in the clock of the
setup phase. A frame later it compares ``ACTIVE_QUANT`` with the model's active
set. The stream is compared bit for bit as in every case, and ``RESYNCS`` and
``IRQ_RAW`` at the end of the run, except in the cases that lower ``rst_n``.

Every top-level case without a reset or other APB traffic also compares
``RESYNCS`` after each resynchronization of the model. The testbench takes a
snapshot at least 8 clocks after the decision clock and clear of every other
decision clock by 3 clocks, because the count may step in the decision clock or
the one after, and a case fails at the first resynchronization that the two
count differently. ``+trace_resyncs`` prints the lane states that the model
used for each of its resynchronizations. The counters at the end of a run are
compared with the model as it stood when they were read, because the input that
finishes the model's last frames can make it resynchronize again.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Edge
     - Cases
   * - entering after ``rst_n``, nine resets
     - ``top_qpsk_sync_enter_reset_apply_n32``,
       ``top_qpsk_sync_enter_reset_resync_n32``
   * - entering after a software resynchronization, nine times
     - ``top_qpsk_sync_enter_resync_apply_n32``,
       ``top_qpsk_sync_enter_resync_resync_n32``,
       ``top_qpsk_sync_enter_resync_apply_n128``
   * - leaving at ``CTRL.RESYNC`` written in the middle of a frame, nine times
     - ``top_qpsk_sync_leave_software_apply_n32``,
       ``top_qpsk_sync_leave_software_resync_n32``,
       ``top_qpsk_sync_leave_software_resync_n128``
   * - leaving by the late-lane rule behind a port that locks late, one run
       for each clock
     - ``top_qpsk_sync_leave_late_apply_m4_n32`` to ``_p4_n32``,
       ``top_qpsk_sync_leave_late_resync_m4_n32`` to ``_p4_n32``
   * - leaving by the lost rule, with every port sending random samples for
       700 clocks in every 2,100 and ``UNLOCK_CNT`` and ``LOST_FRAMES`` at 1, nine times.
       Between the outages the lanes relock and are in time before their core
       IDs are accepted, and those frames count as lost
     - ``top_qpsk_sync_leave_lost_apply_n32``,
       ``top_qpsk_sync_leave_lost_resync_n32``

A case names its edge with ``edge`` (``reset``, ``resync``, ``software``,
``late`` or ``lost``), its request with ``edge_request`` and its offsets with
``edge_offsets``, and ``+edge_offset=K`` runs one offset alone. The lost-rule
cases use ``dead_ports`` (a mask of ports that go quiet together),
``dead_period`` (the outage repeats) and ``dead_noise`` (a quiet port sends
random samples). The cases have no idle clocks, so the model places the
decision clock 4 clocks after the frame boundary, as the specification gives it
without idle clocks.

Threshold sweep
---------------

``make sweep`` runs the C decoder model on its own at N = 128, over QPSK and
AWGN with the ideal noise variance, and writes ``build/sweep/sweep_report.txt``.
It measures target 2 and sets ``COMMIT_BUDGET``. Each configuration is a
commit budget (P = 2, 4, 8, 16 or unlimited) with or without reliability marks,
on quantized 8-bit samples or in double precision. The double-precision model
runs the same schedule and drop rules and marks a bit reliable when its LLR is
at least 16. The budget is the smallest power of two whose threshold is within
0.05 dB of the unlimited schedule.

The threshold is the Es/N0 at which the output BER over payload bits first
falls below 1e-5, interpolated in log BER between the two points that bracket
it. A coarse grid (5.5 to 12 dB in 0.25 dB steps, 600 blocks a point) finds the
bracket, and a fine grid of 0.05 dB steps over 0.6 dB around it gives the
threshold from 3,000 blocks a point. The first 8 blocks of a point are not
counted. A fine point is seeded by its Es/N0 alone, so every configuration
decodes the same payload and noise there.

Output errors are not independent. Near the threshold a failed window leaves
about two wrong bits in each of one or two consecutive blocks, and a count of
bit errors would overstate the precision. We estimate the standard error of
every threshold, and of every difference between two, with a jackknife over 20
batches of consecutive blocks. A batch is left out at every point at once,
which keeps the pairing between configurations. The report gives the bit
errors, wrong blocks and bursts of consecutive wrong blocks of every point.

Budget run
^^^^^^^^^^

The default run leaves a standard error of about 0.008 dB on the difference
between P = 8 and unlimited with marks, and 0.010 dB without, which is too
coarse for a difference near the 0.05 dB limit. We decide the budget with runs
on a fixed grid of 7.55 to 7.75 dB at 12,000 blocks a point, one for each
independent seed set (``-s``):

.. code-block:: sh

   make sweep SWEEP_THREADS=1 SWEEP_REPORT=build/sweep/set1.txt \
       SWEEP_ARGS="-f 12000 -g 7.55,7.75 -k 0,1,4,7,8 -s 1"

``-g`` replaces the coarse grid by a fixed fine grid, and ``-k`` takes the
configurations by the index printed in the report. Seed sets 1 to 4 ran in
this form, at about 570 to 690 s of processor time each. Sets 5 and 6 ran the
two configurations without marks alone (``-g 7.60,7.75 -k 7,8``), at about
230 s each.

Each figure below is the mean over the seed sets. Its standard error combines
the jackknife errors of the sets, and the spread between the sets agrees with
it or is smaller. The bit errors are those of the two points that bracket the
threshold of the pooled counts, summed over the sets.

.. list-table::
   :header-rows: 1
   :widths: 40 14 14 10 22

   * - Figure
     - Mean (dB)
     - Standard error (dB)
     - Seed sets
     - Bit errors at the bracket
   * - threshold, quantized, P = 8
     - 7.6502
     - 0.0016
     - 4
     - 6,837 and 3,163
   * - threshold, double precision, P = 8
     - 7.6479
     - 0.0015
     - 4
     - 14,879 and 6,595
   * - threshold, quantized, unlimited
     - 7.6082
     - 0.0014
     - 4
     - 7,985 and 3,086
   * - threshold, quantized, P = 8, no marks
     - 7.6914
     - 0.0013
     - 6
     - 19,705 and 8,714
   * - threshold, quantized, unlimited, no marks
     - 7.6475
     - 0.0015
     - 6
     - 24,051 and 9,774
   * - P = 8 minus unlimited, with marks
     - 0.0420
     - 0.0019
     - 4
     -
   * - P = 8 minus unlimited, no marks
     - 0.0428
     - 0.0019
     - 6
     -
   * - target 2, quantized minus double precision at P = 8
     - 0.0022
     - 0.0014
     - 4
     -

Every point ran 11,992 counted blocks in each set. The 0.05 dB limit lies 4.3
standard errors above the P = 8 difference with marks and 3.8 without, so the
rule picks P = 8 in both cases, which is the RTL's value. The quantized decoder
at P = 8 loses 0.002 dB against double precision, far inside target 2.
Halving a standard error takes four times the blocks.

Results
-------

The figures below are from ``make coverage``, after the exclusions, over one
``make test`` run of every N = 32 and unit test on a version before release
1.0. The per-file figures were not taken again since, and the totals of the
current version's ``make coverage`` are given in the README. In that run every
file reached 100% of its points except these:

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - File under ``rtl/``
     - Line points hit
     - Branch points hit
   * - ``front/cfec_aligner.sv``
     - 38 of 38 (100%)
     - 74 of 75 (99%)
   * - ``front/cfec_deskew_lane.sv``
     - 8 of 8 (100%)
     - 16 of 17 (94%)
   * - ``front/cfec_deskew_read.sv``
     - 52 of 53 (98%)
     - 120 of 121 (99%)
   * - Total
     - 519 of 520 (99.8%)
     - 801 of 804 (99.6%)

The points still missed in the deskew are the age saturation of a deskew lane
and the arm of the read side for a lane one frame ahead of it. In the aligner
the branch that locks on the first match (``LOCK_CNT`` of 1) is not reached,
because no test at N = 32 or of the units sets that value. All 85 planned
cover points were hit, with ``c_budget_drop`` excluded because only the
full-size decoder runs reach it, and their models are built without coverage.

The APB access in the first clock after ``rst_n`` is reached since the top
testbench writes its reset request with a nonblocking assignment, so that
``rst_n`` rises in the clock of the first APB setup phase.

Mutants
-------

A mutant is a one-line fault in a copy of the tree under ``build/mutants``,
never in the design. ``mutants/table.tsv`` keeps every row drawn, with its
file, line, class, old and new text, the test that must catch it and its state.
The lines were drawn once with shuf from a fixed random source, across the
units and half in control logic, and each fault comes from a fixed list of
operators. In every draw shuf takes its random bits from
``scripts/mutants_random_source``. The draw takes only logic that reaches the
netlist, so it skips declarations, loop headers, localparams, generate
conditions and the bodies of functions that only those call. The table is
committed before any run, and later draws only add rows. A row that does not
build is a failure of the draw, never a kill, and it leaves the table, as does
a row whose line is gone. ``mutants/ci.list`` names the rows that
``make mutants`` runs. These are the 30 rows of the first draws, m39 to m41 and
m42 to m45, 37 rows in all. m39 to m41 were drawn from the blocks split out of
the commit arbiter, the window and the syndrome store after those draws, as
their share of the 30 by the number of lines a fault fits (126 of 1,135 lines
not yet drawn, two control rows and one datapath row).

m42 to m45 were drawn from the lines that were added or changed when the
missed mark of an alignment word was carried to the flags. These lines are in
five files:

- the aligner's missed mark (``cfec_aligner.sv``)
- the deskew lane's buffer word (``cfec_deskew_lane.sv``)
- the deskew's judgement of a missed frame and its erasure (``cfec_deskew.sv``)
- the interleaver's carry of the mark (``cfec_interleaver.sv``)
- the scheduler's flag below a missed frame (``cfec_sched.sv``)

A fault fits 22 of those lines, 18 control and 4 datapath, and the draw took
two rows of each class with the script's shares per unit and the same random
source. We left one line out of the pool, the scheduler's write of the flag
below a missed frame. Its target holds a cast, which the script does not take
for a target, so the relation operator turns its nonblocking ``<=`` into ``>``
and the fault would not build. The scheduler row (m42) runs against
``decoder_marks_n32``, the decoder case that drives missed frames, and the
others against the unit tests of their modules, which check the mark.

``make mutants`` first builds and runs every test that the rows name in a
clean copy of its own, and each of those runs must pass. Every row is then
applied to a fresh copy, built once with the same settings and run against its
test. Copies are built without coverage and at ``TEST_OPT=-O0``, which compiles
the decoder models several times faster and keeps the longest test run (the
proof harness) near 30 seconds of processor time. The compiler cache is shared,
so a copy recompiles only the model files that its fault changes. Rows run one
per core, or ``MUTANT_JOBS`` at a time.

A row is killed only when its test stops on its own checks, an assertion or
its cycle watchdog. A build error, a build time-out or a test time-out is never
a kill. Each row is run against the smallest test that reaches its line: the
unit test of its module, and a decoder case for the scheduler, which has no
testbench of its own. Rows in the budget scan of the commit arbiter run
against ``arbiter_budget``, and rows elsewhere in the arbiter (the budget
stage around the scan included) against ``arbiter_n32``. Later draws take
``decoder_errors_n32`` for the store's slot, entry and bypass, because the
proof harness leaves the store's lookup and zero flags unchecked. m09 and m10
were drawn against ``proof_n8`` and keep it.

We also applied faults outside the table to the blocks of m39 to m41 and to
the store's slot and entry, to find the kinds of fault that the named tests
miss. These survived:

- Faults on the store's lookup and zero flags (in the entry, the slot and the
  bypass) survived ``proof_n8``. ``decoder_errors_n32`` kills them, which is
  why later draws take it for those files.
- An inverted newer-bank compare in the arbiter's flips merged by window slot
  survived ``arbiter_n32``, whose testbench checked only the flat flip ports.
  It now checks the merged flips against its reference too, which kills the
  fault.
- A decode valid set in reset in the arbiter's budget stage survives
  ``arbiter_n32``. That bit feeds only the formal harness, so no port can show
  the fault, and a row drawn on it would need eqy.

A row that no test can kill is proved equivalent with eqy, and
``make mutants`` proves it again on every run. At most two rows may be waived,
each with a reason in the table.

m14 sets ``full_1`` in the reset branch of the aligner. The forced value
reaches the match pipeline two clocks after the reset, when ``valid_3`` is
still low from the same reset, so neither the frame state nor the marker takes
it, and no stimulus at the ports can show it. ``mutants/m14.eqy`` proves this
with eqy over the aligner at N = 32. Every flop runs on one global clock in
the proof, which covers the clock gate because the gate only removes edges.
The valid, full and match pipelines are left unmatched, start at zero in both
designs, and are proved by induction to depth 5 in the partitions that read
them. As a check of the configuration, run on m15 (the ``full_1`` compare
inverted outside reset) it finds the ``frame_offset`` partition not
equivalent.

m37 inverts the three-core flag that the scheduler passes from a block's fill
to its descriptor. The decoder only carries this flag, and the decoder
testbench used to hold it low, so the fault survived ``decoder_errors_n32``.
The testbench now changes the flag every two blocks and checks it on every
descriptor against the block that was filled, which kills the row.
