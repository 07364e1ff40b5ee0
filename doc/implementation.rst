Cuamba-FEC implementation notes
===============================

Cuamba-FEC is built with open tools only. Verilator builds the test models,
Yosys reads the whole design for the elaboration check, and the stock OpenROAD
flow on ASAP7 synthesizes and lays it out from one config (``syn/config.mk``)
and one SDC (``syn/constraints.sdc``). The product's figures come from the full
size (N = 128). Layout runs on the reduced build (N = 32, 20 engines), one unit
at a time. Each figure below names the make target that measured it, or says
how it was taken outside the make targets.

Most runs shared an 8-core machine with 24 GB with other builds, so their wall
times are several times what an idle machine gives. The tables give the load
average where it was recorded.

Test builds
-----------

``make test`` runs each Verilator build as two steps, Verilator itself and the
C++ compile, and starts them and the test runs by the cores and memory each
needs. The step with the longest chain of work behind it goes first, so the
full-size top level and decoder start at once, and the runs of a model start
as soon as it is linked. A full-size compile takes half the cores and any
other compile two. Verilator joins the generated C++ into 16 files per model.

The evaluation code is compiled at ``-O1`` and the constructors and initial
blocks at ``-O0``, because gcc spends most of its time on them at ``-O2``
while they run once. ``TEST_JOBS`` and ``TEST_MEMORY`` cap the cores and
gigabytes that ``make test`` takes (every core and the available memory less
2 GB by default), and ``TESTS="names"`` runs a subset.

Build costs
~~~~~~~~~~~

The figures below come from the first ``make test`` run with these flags,
while other builds kept the load average between 25 and 40. The two
full-size compiles marked as not finished had not finished when the figures
were taken, and the full-size decoder's compile time was added from a later
run. The earlier flags (``-O2`` on all code, two compile units) took 1,360 s
of wall time for the N = 32 top level.

.. list-table::
   :header-rows: 1

   * - Model
     - Verilator, wall / CPU / peak
     - C++ compile, CPU
   * - Top level, N = 32, coverage
     - 141 s / 69 s / 0.6 GB
     - 386 s
   * - Decoder, N = 32, coverage
     - 124 s / 62 s / 0.5 GB
     - 244 s
   * - Decoder smoke test, N = 32, coverage
     - 126 s / 62 s / 0.5 GB
     - 277 s
   * - Top level, N = 128
     - 630 s / 385 s / 2.9 GB
     - not finished
   * - Decoder, N = 128
     - 559 s / 338 s / 2.7 GB
     - 1,734 s
   * - Decoder smoke test, N = 128
     - 720 s / 388 s / 2.6 GB
     - not finished

Compile flags
~~~~~~~~~~~~~

We timed gcc outside the make targets on a sample of the generated C++ of the
N = 32 top level. On 1.4 MB of evaluation code it took 2.6, 5.3 and 7.8 CPU
seconds at ``-O0``, ``-O1`` and ``-O2``, and on 1.4 MB of initial code 2.4 s
at ``-O0`` against 19.6 s at ``-O2``. The evaluation code stays at ``-O1``
because ``decoder_long_n32`` ran 8.4 times longer when its evaluation code was
built at ``-O0`` (``TEST_OPT=-O0``, 24.3 s against 2.9 s of CPU).

Two other changes were tried outside the make targets and are not used:

- Splitting the generated functions at 2,000 statements
  (``--output-split-cfuncs 2000`` added to the Verilator call) cut the compile
  of the N = 32 decoder from 365 to 304 CPU seconds. No test has run on such
  a build yet.
- Verilator's hierarchical blocks for the window slot, the store slot and the
  engine cut the N = 32 decoder's C++ from 42 to 23 MB. The engine bank is
  refused as a hierarchical block because of its modport ports. These builds
  warn and report a false combinational loop, and no test has run on them.

CI runs
-------

``.ci/run`` runs ``make lint elab test coverage formal mutants``. ``make
lint`` runs beside ``make test``, and ``make elab`` does too where at least
20 GB of memory is available, or after it otherwise. ``make test`` is given
one core fewer for each target beside it and leaves 4 GB for ``make lint`` and
8 GB for ``make elab``. Their logs are written to ``build/ci`` and printed when
``make test`` ends.

Each lint build was timed alone with ``/usr/bin/time -v``, on the 8-core
machine beside other jobs (load average 5 to 20):

.. list-table::
   :header-rows: 1

   * - Target
     - Wall time
     - CPU time
     - Peak memory
   * - ``make lint-full``
     - 2 min 48 s
     - 152 s
     - 2.5 GB
   * - ``make lint-reduced``
     - 1 min 5 s
     - 29 s
     - 0.6 GB
   * - ``make lint-proof``
     - 17 s
     - 6 s
     - 0.2 GB

In the full build nearly all of the time is Verilator's. Run on its own, its
``-Wall`` pass took 178 s of CPU and 2.5 GB, and slang took 2 s and 0.6 GB,
at a load average of about 23.

The first and last rows below are ``make test`` runs. The others ran
``.ci/run`` on clean clones with an empty home and compiler cache, except the
two runs in the CI that landed a version and the second row, which had an
empty compiler cache only. All ran on an 8-core machine with 24 GB, and the
``.ci/run`` rows before the last release candidate ran ``make lint`` alone
before the other targets.

.. list-table::
   :header-rows: 1

   * - Run
     - Cores
     - Load average
     - Wall time
     - CPU time
   * - ``make test TEST_JOBS=3`` on the 52 cases below full size, from a cold
       build
     - 3
     - 30 to 60
     - 1 h
     - 2,003 s
   * - ``taskset -c 0,1 .ci/run``, before the proofs, coverage stimulus and
       mutant run were merged
     - 2
     - 42 at the start
     - stopped in ``make test``, after ``make lint`` and ``make elab`` had
       taken 49 min
     -
   * - ``.ci/run``, all six targets, with two layouts and two syntheses beside
       it
     - 8
     - 10 to 18
     - 46 min 39 s
     - 9,956 s
   * - ``taskset -c 0,1 .ci/run``, all six targets, before the apply cases,
       with syntheses, layouts and test builds on the other six cores
     - 2
     - 20 to 40
     - 1 h 43 min 44 s
     - 9,579 s
   * - ``.ci/run`` in the CI that landed the version before the apply cases,
       with nothing beside it
     - 8
     -
     - 27 min 28 s
     -
   * - ``.ci/run``, all six targets, with the apply cases and nothing beside
       it
     - 8
     - 5 to 8
     - 30 min 21 s
     - 10,332 s
   * - ``.ci/run`` in the CI that landed the version before this release,
       with nothing beside it
     - 8
     -
     - 36 min 27 s
     -
   * - ``taskset -c 0,1 .ci/run``, all six targets, the five full-size
       decoder cases left to ``make test-full``, with a full-size synthesis
       on two other cores and test builds on the remaining four
     - 2
     - 17 to 27
     - 1 h 27 min 3 s
     -
   * - ``taskset -c 0-5 .ci/run`` on the previous release candidate, with two layouts and a
       gate-level build on the same and the other two cores. ``make
       coverage`` failed on the aligner's waiver, whose line had moved.
     - 6
     - not recorded
     - 56 min 5 s
     -
   * - ``.ci/run`` on the last release candidate, the first with ``make
       lint`` beside ``make test``, beside a full-size synthesis, three to
       five layouts and a gate-level build
     - 8
     - 8 to 20
     - 51 min 25 s
     -
   * - ``.ci/run`` on release 1.0, with no other work running (a stopped
       layout held its memory)
     - 8
     - about 6
     - 18 min 51 s
     -
   * - ``taskset -c 0,1 .ci/run`` on release 1.0, with layouts, syntheses and
       a gate-level run on the other six cores
     - 2
     - not recorded
     - 1 h 4 min 45 s
     -
   * - ``taskset -c 0,1 .ci/run`` on the version before the erasure, stopped
       after about 60 min in ``make test`` with 168 cases passed and none
       failed
     - 2
     - not recorded
     - not finished
     -
   * - ``.ci/run`` on the version before the erasure, the first five
       minutes beside a gate-level run. ``make coverage`` failed on the read
       side's waiver, whose line had moved.
     - 8
     - not recorded
     - 21 min 32 s
     -
   * - ``make test TEST_JOBS=5 TEST_MEMORY=14`` on the version that erased
       missed frames, before the six top-level cases for alignment words missed in lock were added
     - 5
     - not recorded
     - 1,216 s
     -
   * - ``taskset -c 2-7 .ci/run`` on the version that erased each lane's
       missed frames in the aligner, beside the two-core run
     - 6
     - not recorded
     - 34 min 8 s
     - 8,399 s
   * - ``taskset -c 0,1 .ci/run`` on the same version, beside the six-core run
       for its first 41 minutes
     - 2
     - not recorded
     - 1 h 29 min 51 s
     - 6,743 s
   * - ``taskset -c 2-7 .ci/run`` on this version, beside the two-core run
     - 6
     - not recorded
     - 23 min 57 s
     - 5,860 s
   * - ``taskset -c 0,1 .ci/run`` on this version, beside the six-core run for
       its first 24 minutes
     - 2
     - not recorded
     - 1 h 8 min 33 s
     - 5,290 s

The rows before the erasure were made on the RTL before the aligner erased
each lane's missed frames, and the two rows after them on that version. The
``make test`` row passed 242 cases and failed none with 14 GB. In the two runs
of that version, made at the same time, ``make test`` passed 248 cases in
1,414 s on five cores and 243 cases in 4,479 s on one core.

This version judges a missed frame over its serving lanes and flags the frame
before it. Its last two rows ran at the same time on clean clones with an
empty home and compiler cache, each pinned to its own cores. In the six-core
run ``make test`` passed 262 cases in 1,090 s on four cores and 8 GB with
``make lint`` beside it, and ``make elab`` ran after it. In the two-core run
``make test`` passed 257 cases in 3,226 s on one core and 8 GB with ``make
lint`` and ``make elab`` beside it, the five ``decoder_*_n128`` cases going to
``make test-full``. Every other target passed in both, with 37 mutant rows.

In the eight-core run before the erasure ``make test`` passed 233 cases in
825 s on seven cores and 13 GB with ``make lint`` beside it, and ``make elab``
ran after it, because less than 20 GB was free at the start. ``make formal`` and
``make mutants`` (33 rows) passed. After the read side's waiver was moved with
its line, ``make coverage`` was repeated on the same data and passed.

In the eight-core run of release 1.0 ``make test`` passed 224 cases in 852 s
on six cores and 7 GB, with ``make lint`` and ``make elab`` beside it. In the
two-core run it passed 219 cases in 3,163 s on one core, with ``make lint``
and ``make elab`` on the other, and the five ``decoder_*_n128`` cases went to
``make test-full``. ``make coverage``, ``make formal`` and ``make mutants``
followed in both and passed.

The six-core run of the previous release candidate is the only recorded whole
run of its commit.
After the aligner's waiver was moved with its line, only ``make coverage`` was
repeated, on the same data, and it passed. Its ``make test`` passed 126 cases
in 2,035 s.

In the last two-core run, ``make lint`` took about 17 minutes and ``make
test`` 52 minutes with ``make elab`` beside it (116 cases, 109 passed and the
7 known issues of that version, 3,122 s on two cores and 8 GB). ``make
coverage`` and ``make formal`` took about 9 minutes together (two proofs at a
time, the store tasks 78 to 134 s each and ``flip_order`` 146 s) and ``make
mutants`` about 9 minutes (29 rows passed). The split between targets is read
from the order of the log, which has no time stamps. The full-size top-level
model took 1,151 s to build, and it alone starts the top-level cases at
N = 128.

In that run, memory bandwidth and the page cache were shared with the
synthesis and test builds beside it, and ``make test`` was given 8 GB because
``make elab`` ran beside it. The last two-core run and the last landing CI on
eight cores are for the version before this release's test changes, which
added five N = 32 top-level cases of about 5 s each.

Of the earlier runs, the two-core run of 1 h 43 min 44 s still built the
full-size decoder in CI. It failed ``model_chain_factor_swing_n32`` because
several checks linked the chain model at once, and the chain model is now
linked under a temporary name.

``make test-full`` runs ``decoder_smoke_errors_n128`` apart from CI. Its model
is a full-size decoder of its own, a third of the full-size build time, while
the five ``decoder_*_n128`` cases check the same decoder bit for bit against
the C model. On fewer than four cores those five cases also move to ``make
test-full``. The smoke case last passed on the earlier flags (``-O2``), in the
last full ``make test`` before it left CI, and has not been run on this
release.

Verification notes
------------------

Gate level
~~~~~~~~~~

``make gate`` takes the reduced top netlist of ``make synth SYN_BUILD=reduced
SYN_TOP=cfec_top`` (or the one named by ``GATE_NETLIST``) and checks it twice.
Icarus runs it on the platform's own cell models, so every flop starts at X,
and the reset testbench checks the control outputs after both resets. For
Verilator, Yosys first flattens each cell into the assignments and flops of
its function and keeps the design's own modules (``dv/gate/gate_simple.tcl``),
and the repeated units are built once rather than inlined. The top-level
testbench then runs that netlist in place of the RTL.

Gate and DFG merging are turned off in the Verilator build, because they fold
the crossbar's wide OR trees into single expressions, and gcc took over 8 GB
on one such file at ``-O0``. Either check fails the target when a tool, the
netlist or its PASS line is missing.

The reset testbench holds both resets low for 16 clocks with idle inputs and
then requires ``tvalid``, ``tlast``, ``tuser``, ``tkeep`` and the status
outputs to be 0 or 1 on each of the 256 clocks from the release, and on the
reduced top also ``pready``, ``pslverr`` and ``irq``. The output stage
(``make gate GATE_TOP=cfec_output_stage``) and the reduced top of this version
(``make gate``) pass from the first clock after the release. A reduced netlist
made before the output register's flags were reset failed with ``tlast`` and
``tuser`` unknown on all 256 clocks, as it should.

The Verilator check runs the top-level testbench on ``qpsk_noisy_n32`` (seed
2) without its decoder probes. On the reduced netlist of this version it
passed 48 frames and 2,755 beats bit for bit (67 of them flagged), with at
most 172 clocks of latency over 288 blocks. ``make gate`` passed both checks
in 9 min 9 s after the synthesis, at 6.9 GB, beside test builds. The version
before it, with each lane's missed frames erased in the aligner, gave the same
frames, beats and latency in 12 min 40 s.

The netlists of release 1.0 and of an earlier release candidate gave the same
frames, beats and latency. On release 1.0, with the read side's new edges,
the tracker's carried settings and the new ``ID``, ``make gate`` took 9 min
53 s after its synthesis, beside a layout. On the earlier candidate the build
and run took about 25 minutes on two cores beside a CI run.

Full-size arbiter testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The N = 32 cases never reach the budget scan, because every lane of a bank is
one of the four that are always admitted. CI checks the grouped scan with
``arbiter_budget`` (the full-size scan against a lane-by-lane reference on
50,000 random vectors) and through the full-size decoder and top-level cases.
The full-size arbiter testbench runs outside ``make test`` (``make -f
dv/unit/arbiter/arbiter.mk run N=128``) and takes about 40 minutes to build.
It passed after the scan was restructured and has not been run on the
two-stage arbiter.

Coverage
~~~~~~~~

``c_budget_drop`` cannot be reached at N = 32, where a bank has four lanes of
at most two flips against a budget of 8. The full-size decoder cases reach it
but are built without coverage. The arbiter testbench at N = 128 with
coverage on (``make -f dv/unit/arbiter/arbiter.mk run N=128``) did not finish
compiling in 45 minutes. The cover point is excluded in
``dv/coverage_waivers.txt`` with this reason, and ``make coverage`` prints it.

Two more cover points are bound but not planned for the same kind of reason.
``c_late_drop_after_budget_drop`` needs a budget drop, and
``c_report_with_last_clock`` needs a resynchronization decided in the clock of
the frame's last data clock, which the 16 overhead clocks of an N = 32 frame
never allow.

Mutants
~~~~~~~

m16 (one more clock edge for a disabled combiner) is killed by
``combiner_n32``, because the combiner's checker counts the edges of the gated
clock in every clock against the rule of a stopped core. No row is waived. m14
is proved equivalent with eqy on every run. m23 and m32 to m35 left the table
because they did not build, since their faults trip the elaboration check of
the three-core gearbox, and m31 because its line is gone. m05 and m11 left it
because their lines went when the arbiter and the window were restructured,
and m37 and m38 were drawn in their place. m36 was drawn for the dropped
interleaver row. m39 to m41 were drawn from the arbiter's stages and the
window's and store's blocks that were split out after those draws, and all
three are killed. m42 to m45 were drawn from the lines that carry the missed
mark through the aligner, the deskew, the interleaver and the scheduler, and
all four are killed by their unit tests. Run alone on two jobs, the four rows
took 141 s with the builds of their clean tests.

m38 is killed by ``deskew_n32``. m37 (the three-core flag of a drained block
inverted) survived ``decoder_errors_n32``, whose testbench never changed that
flag. The testbench now switches it every two blocks and checks it on every
descriptor, and m37 is killed.

Threshold sweep
~~~~~~~~~~~~~~~

``make sweep`` runs the C model (QPSK over AWGN, fixed seeds) and writes
``build/sweep/sweep_report.txt``. It uses the ideal noise variance and does
not run the tracker. Its default run (3,000 blocks a point near the threshold)
leaves a standard error of about 0.008 dB on the difference between two
budgets, so the budget and target 2 come from the budget run of Threshold
sweep in the test plan. That run takes four independent seed sets of 12,000
blocks a point on a fixed grid from 7.55 to 7.75 dB, and two more sets for the
configurations without marks. It took about 90 minutes on two cores.

The earlier default-run reading of 0.056 dB for P = 8 with marks was within
that run's error. The default run, before the sweep's seeding changed, put the
double-precision threshold with marks at LLR 12 about 0.04 dB lower than at
LLR 16 (7.608 against 7.648 dB). It has not been repeated since.

Synthesis
---------

``make elab`` reads the full, reduced and proof builds with Yosys and fails on
an unintended latch, a combinational loop, or an undriven or multiply driven
net. The full build took 8 to 9.5 minutes and 6.2 GB at its peak (``make
elab-full``, twice, while other builds ran). The units that repeat are
separate modules in generate loops (one syndrome store per module and one cell
per entry, one flip row per window row, one arbiter budget scan per bank, one
aligner cell per offset), and wide selects are trees.

``make synth SYN_BUILD=<build> SYN_TOP=<module>`` runs the stock OpenROAD flow
on ASAP7 through synthesis and times the netlist at the WC and BC corners with
one config and one SDC (2.5 ns, minimum and maximum delays on every port, no
exceptions). Slacks are after synthesis, with ideal clocks and no wire load,
and the run also reports the named paths below. Both reports come from
OpenSTA, which reads the Liberty files, the netlist and the SDC without an
OpenROAD database, in one run per corner.

yosys-slang elaborates every instance as a module of its own when the
hierarchy is kept, so the flow used to map each store, window slot and engine
on its own. Before synthesis, ``syn/dedup_modules.py`` merges the modules
whose bodies are identical, which leaves one store slot, one window slot and
one engine. A store entry and a window flip row are kept as modules of their
own (``SYNTH_KEEP_MODULES``).

Flattened into the store slot, the 32 entries form a 22,600-gate network of
17-way XOR sums of masked syndromes. ABC's speed script spends most of its
time there in the choice computation. Run on one slot outside the make
targets, its first ``&dch`` had not finished after 9 minutes, while mapping
without choices took 69 seconds. The earlier flow run took about 18 minutes
per slot.

Runs
~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Memory macros
     - Worst setup slack WC / BC
     - Time / peak memory
   * - ``make synth SYN_BUILD=reduced SYN_TOP=cfec_top``, this version
     - 559,809
     - 6 fakeregfile_128x64
     - +881.2 / +1,715.0 ps
     - 4 min 55 s / 1.6 GB
   * - ``make synth SYN_BUILD=reduced SYN_TOP=cfec_top``, missed frames
       erased in the aligner
     - 560,553
     - 6 fakeregfile_128x64
     - +890.2 / +1,717.6 ps
     - 6 min 16 s / 1.7 GB
   * - ``make synth SYN_BUILD=reduced SYN_TOP=cfec_top``, release 1.0
     - 560,405
     - 6 fakeregfile_128x64
     - +874.0 / +1,709.9 ps
     - 6 min 47 s / 1.7 GB
   * - ``make synth SYN_BUILD=reduced SYN_TOP=cfec_top``, the last release
       candidate
     - 560,152
     - 6 fakeregfile_128x64
     - +890.1 / +1,717.6 ps
     - 8 min 59 s / 1.7 GB
   * - ``make synth SYN_BUILD=reduced SYN_TOP=cfec_top``, the release
       candidate before it
     - 557,556
     - 6 fakeregfile_128x64
     - +890.3 / +1,727.7 ps
     - 12 min 47 s / 1.6 GB
   * - ``make synth SYN_BUILD=reduced SYN_TOP=cfec_top``, before the frame's
       ``REL_THR`` travelled with its data
     - 556,001
     - 6 fakeregfile_128x64
     - +898.0 / +1,720.9 ps
     - 12 min 17 s / 1.6 GB
   * - ``make synth SYN_BUILD=reduced SYN_TOP=cfec_top``, before the flips
       were registered by slot and the store bypass
     - 528,963
     - 6 fakeregfile_128x64
     - +545.1 / +1,554.1 ps
     - 39 min 50 s / 1.6 GB
   * - ``make synth SYN_BUILD=reduced SYN_TOP=cfec_top``, before the
       registered zero test
     - 507,991
     - 6 fakeregfile_128x64
     - -34.2 / +1,279.8 ps
     - 31 min / 1.5 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_top``, fourth attempt, RTL of
       the registered zero test, the budget stage and the flush, before the
       flips were registered by slot and the store bypass
     - 3,772,149
     - 8 fakeram7_64x256, 69 fakeregfile_128x64, 16 fakeregfile_64x64
     - -8,275.8 / -2,178.4 ps from register to register
     - 1 h 9 min 57 s / 9.7 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_top``, third attempt, RTL
       before the registered zero test, the budget stage and the flush
     - 3,741,400
     - 8 fakeram7_64x256, 69 fakeregfile_128x64, 16 fakeregfile_64x64
     - -8,417.4 / -2,272.8 ps from register to register
     - 3 h 22 min 2 s / 9.8 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_synd_store``, before the zero
       flags were registered
     - 931,933 (8 slots of 108,270, 1,024 entries of 684)
     - none
     - +1,816.6 / +2,155.7 ps. From the commit port to the zero flags
       -243.5 / +390.0 ps.
     - 43 min 45 s / 2.4 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_window``, before the flips
       were registered by slot
     - 1,519,712 (8 slots of 158,487, crossbar 162,126)
     - 8 fakeram7_64x256, 16 fakeregfile_64x64
     - +1,603.9 / +2,065.5 ps
     - 8 min 13 s / 4.4 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_window_slot``, flips
       registered by slot in the arbiter (one of 8)
     - 182,263
     - none
     - +1,108.6 / +1,417.2 ps from the flip ports to the flip states.
       +2,258 / +2,364 ps from register to register.
     - 9 min 43 s
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_window_slot``, before that
       change
     - 158,627
     - none
     - -7,743.4 / -2,411.2 ps from the flip ports to the flip states,
       through one OR4 driving 2,080 loads
     - 2 min 55 s
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_synd_store``, same-clock
       commits added after the selects
     - 991,826
     - none
     - +1,923.5 / +2,209.1 ps from register to register. From the commit
       port +209.8 / +602.9 ps to ``lookup_touched`` and +858.8 / +1,303.1 ps
       to ``read_syndromes``.
     - 52 min 16 s / 2.5 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_synd_store_slot``, same
       change (one of 8)
     - 106,095
     - none
     - +588.0 / +775.0 ps
     -
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_synd_store_bypass`` (one of
       5)
     - 14,824
     - none
     - +221.5 / +597.8 ps from port to port
     -
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_engine_bank`` (one of 5)
     - 76,066 (16 engines of 3,283)
     - none
     - +1,828.6 / +2,155.8 ps
     - 4 min 28 s / 0.5 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_commit_arbiter``
     - 344,989 (5 budget scans of 42,698)
     - none
     - -341.7 / +1,115.5 ps
     - 1 h 28 min 26 s / 1.3 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_commit_arbiter``, two-stage
       budget, before the last change of the commit ports
     -
     - none
     - +114.3 / +1,328 ps from register to register. -116.1 / +553.9 ps on
       an input-port path.
     - 1 h 17 min
   * - ``make synth SYN_BUILD=reduced SYN_TOP=cfec_commit_arbiter``, flips
       registered by slot
     - 45,408
     - none
     - +1,450.2 / +1,968.9 ps from register to register. +700.5 / +830.4 ps
       on port paths.
     - 3 min 19 s
   * - ``make synth SYN_BUILD=reduced SYN_TOP=cfec_synd_store``, registered
       zero flags
     - 194,504
     - none
     - +1,830 ps from register to register at WC. -45.4 ps at WC from port
       to port on the touched lookup. Zero flags +1,403.7 ps.
     -
   * - ``make synth SYN_BUILD=reduced SYN_TOP=cfec_synd_store``, same-clock
       commits added after the selects
     - 213,639
     - none
     - +1,959.5 ps from register to register at WC. From port to port, the
       touched lookup +230.7 / +613.7 ps and the read selects +925.0 /
       +1,328.3 ps.
     -
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_sched``, flag below a missed
       frame
     - 971
     - none
     - +1,914.9 / +2,197.0 ps from register to register. From port to port
       +619.8 / +793.2 ps (``store_control.zero`` to ``issue.bank_read``).
     - 10 s / 0.3 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_sched``
     - 895
     - none
     - +1,951.5 / +2,210.6 ps
     - 27 s / 0.3 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_tracker``, settings carried
       with their words
     - 39,521
     - none
     - +1,148.1 / +1,826.0 ps
     - 1 min 30 s / 0.4 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_combiner`` (one of 4),
       silent words
     - 45,980
     - none
     - +1,693.6 / +2,092.4 ps
     - 3 min 7 s / 1.1 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_combiner`` (one of 4),
       release 1.0
     - 39,358
     - none
     - +1,831.4 / +2,159.4 ps
     - 3 min 42 s / 1.0 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_aligner`` (one of 4), missed
       mark
     - 49,039
     - none
     - +1,468.3 / +1,984.2 ps from register to register. From the input ports
       +1,164.2 / +1,441.8 ps. Hold +50.9 ps at WC with ideal clocks.
     - 1 min 30 s / 0.4 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_aligner`` (one of 4), frames
       missed in lock erased
     - 50,659
     - none
     - +1,472.2 / +1,989.8 ps from register to register. From the input ports
       +1,169.8 / +1,450.9 ps. Hold +50.9 / +26.7 ps with ideal clocks.
     - 1 min 50 s / 0.4 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_deskew``, missed frames
     - 50,819
     - 52 fakeregfile_128x64
     - +1,474.1 / +1,978.4 ps. From port to port +645.2 ps at WC
       (``cfg.three_core`` to ``frame_boundary``).
     - 36 s / 0.4 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_deskew``, search from the
       boundary clock and three start counts
     - 50,434
     - 52 fakeregfile_128x64
     - +1,474.1 / +1,978.4 ps. From port to port +645.2 ps at WC
       (``cfg.three_core`` to ``frame_boundary``).
     - 41 s / 0.4 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_deskew``, edges of the
       synchronized state
     - 49,671
     - 52 fakeregfile_128x64
     - +1,482.9 / +1,981.8 ps. From port to port +619.0 ps at WC
       (``cfg.three_core`` to ``frame_boundary``).
     - 32 s / 0.4 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_interleaver``, missed mark
     - 34,959
     - none
     - +2,092.9 / +2,280.8 ps
     - 24 s / 0.4 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_interleaver``
     - 34,872
     - none
     - +2,089.8 / +2,276.0 ps
     - 1 min 14 s / 0.4 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_deframer``
     - 67,138 (payload shifter 17,935)
     - none
     - +1,174.4 / +1,838.9 ps
     - 4 min 53 s / 0.5 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_output_stage``
     - 12,538
     - 17 fakeregfile_128x64
     - +1,664.8 / +2,105.5 ps
     - 35 s / 0.3 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_regs``, core-fault mask
     - 15,551
     - none
     - +1,567.8 / +2,020.7 ps
     - 33 s / 0.3 GB
   * - ``make synth SYN_BUILD=full SYN_TOP=cfec_regs``, release 1.0
     - 15,583
     - none
     - +1,673.8 / +2,076.9 ps
     - 1 min 29 s / 0.4 GB

An earlier reduced-top run and the first attempt at the full-size top ran at a
load average near 30, the second attempt at 3 rising to 40, and the full-size
units at a load average of 10 to 18, except the store, whose last run saw a
load average of 35 to 48. Times cover synthesis, and the timing steps take a
few minutes more (3 to 14 for the reduced top). The reduced top, the
full-size top and the aligner of this version were synthesized several at a
time beside test builds and test runs, so their times are those of a loaded
machine.

Slack is taken over register paths. The paths from the reset inputs are left
out, because the resets are unbuffered until placement (-771.1 ps at WC from
``rst_n`` in the reduced top of the version before this one, -770.2 ps in this version, -769.9 ps in release 1.0, -784.7 ps in the previous
release candidate, and -1,394.9 / +306.1 ps in an earlier reduced-top run). Hold slack with ideal clocks is +37.9 ps at WC and
-11.9 ps at BC in the reduced top of this version. Placement and clock tree
synthesis repair hold, and the reduced top is never laid out whole.

Port budgets
~~~~~~~~~~~~

Before the full-size top was first synthesized whole, the full size was
synthesized unit by unit from the same config. Each unit is
timed with 30 percent of the period outside each side of its ports. This holds
only where a register sits at the unit boundary, and it is pessimistic for a
path that runs through the unit from port to port.

The flips now leave the arbiter's registers merged by slot and reach the slots
without the crossbar. The store's commit ports reach its entries and its
bypass from the arbiter's commit port logic, so both paths are bounded by
registers at each end. The path from the arbiter's commit registers through
the commit port logic into the store has not been timed end to end at full
size.

Before the zero flags were registered, the worst port path of the full-size
store was the zero flag. It ran from the arbiter's commit port through the
port select, the entry update, the 17-input XOR and the 2,176-input OR to
``control.zero``. It had -974.5 ps at WC while one compare per bank group
selected all eight ports of that group and each selected port syndrome drove
the 128 entries of a store through one gate. Each crossing port was then
selected by its own copy of the store number, and its syndrome gated per tile
before it reached the entries, so no net on the path drove more than one
tile. That left -243.5 ps at WC in the store alone (``make synth
SYN_BUILD=full SYN_TOP=cfec_synd_store``, before the zero flags were
registered). The path took 1.18 ns inside the store (port select 0.24 ns, tile
gate and entry fan-out 0.27 ns, XOR 0.25 ns, OR tree 0.41 ns), against the
0.95 ns that the port budgets leave. The behaviour was the same at every
clock.

The same path was also timed from register to register at full size, outside
the make targets, with the same flow, config and SDC on a synthesis wrapper
that is not part of the repository. The wrapper held the arbiter's commit
registers and commit port logic (``cfec_arbiter_commit_ports``), the store,
the scheduler and the five bank clock gates, and every other input came from a
register. The worst path, -1,164.4 ps at WC and +742.5 ps at BC, started at
the arbiter's ``commit_base``, ran through the store's zero flag and the
scheduler's gating into ``bank_read``, and ended at the touched flags that the
read clears. Of its 3.59 ns, 1.39 ns was ``commit_base`` and its unbuffered
fan-out (one inverter drove 302 loads), 1.45 ns the store up to
``control.zero``, 0.35 ns the scheduler and 0.40 ns the read clear into the
touched flags. Placement would buffer the fan-out, and the slow edge it leaves
also added about 0.2 ns inside the store. The rest came to about 2.0 ns, which
left roughly 0.4 ns for the register and a buffer tree of 300 loads.

Registering the zero flags from the registered entries removed this path
(Named paths). The minimum input delay is 75 ps, the smallest clock insertion
delay at BC that a layout has measured (``cfec_ram_1r1w``, whose
``final_clock_latency_BC.rpt`` gives 75.0 to 95.2 ps). The outputs keep a
minimum delay of -10 ps.

The window's lookup takes its marks inputs (``bank_row_marks`` and
``bank_column_marks``) only through the crossbar, which holds no register, so
they change well after 75 ps. The SDC gives those ports 70 ps more, for 145 ps
in all. The 70 ps are three quarters of their earliest arrival from any start
in the reduced top (96.2 ps at BC, Named paths), rounded down. We keep a
quarter in hand because the crossbar also carries its block's worst setup
path, and setup repair in a layout of the window can size up its gates.

Before this release the SDC gave those ports 80 ps more, taken from the path
of least hold slack through them (107.3 ps at the port, a falling edge). That
path is not the earliest, because the hold time of the capturing flop differs
by edge. A rising edge on another port arrives at 96.2 ps.

Full-size top
~~~~~~~~~~~~~

The full-size top was started four times with the settings above. The first
two runs were stopped before the end, and their steps took the times in the
table below. The third, on the RTL before the registered zero test, the budget
stage and the flush, ran to the end in 3 h 22 min 2 s at a peak of 9.8 GB
(2 h 59 min of it in Yosys, 64 minutes of that in ABC).

The fourth attempt ran on the RTL with the registered zero test, the budget
stage and the flush, and with the aligners, combiners and engine banks taking
their slices as ports, so identical copies merged before mapping. It ran on
two cores of its own (``taskset``), beside a two-core CI run and test builds,
and synthesis took 1 h 9 min 57 s at a peak of 9.7 GB. The timing step then
took about 20 minutes and about 10 GB. Its named paths step was stopped by the
kernel's out-of-memory killer at 17.6 GB while test builds shared the
machine. A second query for the worst register paths outside the window's flip
states was stopped the same way, so the paths between units other than the
one below have no figure at full size.

The worst register path, -8,275.8 ps at WC from the scheduler's
``issue.advance`` and -2,178.4 ps at BC from the arbiter's ``commit_base``,
ends at the flip states of a window slot. Up to the slot's flip-tile decode it
takes 1.05 ns. There one OR5 drives 2,080 loads in 16 flip-row modules and
takes 7.47 ns, because ABC maps one module at a time and does not buffer a net
that crosses a module boundary. The flip rows add about 0.2 ns.

The flip path has had two restructurings. The tile decode had moved into each
slot before the fourth attempt. After it, the arbiter merged the flips by slot
and registered them, and ``make synth SYN_BUILD=full SYN_TOP=cfec_window_slot``
gave +1,108.6 ps at WC from the registered flip ports to the flip states,
against -7,743.4 ps before. The store also added the same-clock commits after
its selects.

The fifth attempt ran on the RTL with both changes, which is the previous
release candidate's RTL except that the frame's ``REL_THR`` did not yet travel with its data (a
two-bit field beside the core count through the deskew read side and the
interleaver, which replaced a configuration wire into the window). It ran
beside four or five layouts and test builds at a load average of 10 to 16.
Synthesis took 2 h 17 min 11 s at a peak of 10.2 GB and gave 4,033,787 cells
with 8 ``fakeram7_64x256``, 69 ``fakeregfile_128x64`` and 16
``fakeregfile_64x64`` macros, and the timing step took 12 minutes. With ideal
clocks and no placement:

- Every register path meets the clock. The worst is +196.3 ps at WC and
  +1,367.6 ps at BC, in the arbiter's budget scan from ``budget_valid`` to
  ``select_admitted``, where the data arrives at 2,245.8 ps through about 45
  cells.
  The flip path of the fourth attempt is gone.
- The worst input path is from ``rst_n`` at -5,629.6 ps at WC and -1,540.6 ps
  at BC, into a window slot's flip states. The synchronous reset is one net
  to about a million flops and is not buffered until placement, so this path
  has no meaningful figure before a layout.
- Hold slack is +37.9 ps at WC and -11.9 ps at BC, before the clock tree and
  hold repair, the same as in the reduced top.
- Outputs meet their budget (+815.4 ps at WC, from ``presetn`` to
  ``m_axis_tvalid``).

Its named paths step was stopped by the out-of-memory killer at 17.6 GB again,
with one layout and a CI run beside it, so ``make synth`` failed on that step
and the named paths have no figure at full size. The timing step's summary
above covers every path of the top, so the paths between units are within
these figures.

The sixth attempt ran on the RTL of this release, with the arbiter in its
three stages and the window's and store's own logic in blocks of their own,
beside three to six layouts, a CI run and a gate-level build at a load average
of 8 to 20. The timing and the named paths now come from two OpenSTA runs on
the written netlist, one per corner. ``make synth SYN_BUILD=full
SYN_TOP=cfec_top`` ran to its end without error:

- Synthesis took 1 h 27 min 52 s at a peak of 10.3 GB (ABC 34 minutes of it)
  and gave 4,066,092 cells with the same 93 macros. The OpenSTA run at WC
  took 10 min 32 s at 14.4 GB and the one at BC 7 min 30 s at 14.5 GB.
- Every register path meets the clock. The worst is +223.4 ps at WC and
  +1,393.1 ps at BC, again in the budget scan, from the check stage's
  ``budgeting`` and ``budget_early_stale`` registers to ``select_admitted``
  in the budget stage.
- ``rst_n`` is -6,393.1 ps at WC and -1,679.9 ps at BC before it is buffered,
  and the bank clock-gate enables and the scheduler's gating state, timed
  from any start, show the same net. Hold is +37.9 ps at WC and -11.9 ps at
  BC with ideal clocks.
- The named paths between units at WC are the store read selects +809.0 ps,
  the arbiter's select loop +1,622.6 ps, the arbiter to the window flip states
  +1,770.7 ps, the select to the slot flip registers +1,227.3 ps, the deframer
  payload shift +1,537.0 ps and ``enh_strobe`` to the quantizer set loads
  +1,296.7 ps. There is no path from the commit registers to the store zero
  flags.

The last run took the RTL of this version (silent words, the core-fault mask,
the read side's search and participation, and missed frames judged over the
serving lanes with the frame before them flagged). It ran beside the layouts of
the four blocks that this change touched and test builds, and ran to its end
without error. The whole target took 43 min 2 s. Synthesis took 30 min 43 s at
a peak of 10.3 GB and gave 4,064,431 cells with the same 93 macros, and the
OpenSTA runs took 6 min 14 s at 14.4 GB (WC) and 6 min 4 s at 14.5 GB (BC).
The run before it, on the version whose aligner erased each lane's missed
frames, gave 4,061,521 cells and the same register-path slack.

Every register path meets the clock. The worst is +223.4 ps at WC and
+1,393.1 ps at BC, again in the arbiter's budget scan. ``rst_n`` is
-5,593.6 ps at WC and -1,520.8 ps at BC before it is buffered, and hold is
+37.9 ps at WC and -11.9 ps at BC with ideal clocks. The named paths are
these:

.. list-table::
   :header-rows: 1

   * - Path
     - Slack WC / BC
   * - Store read selects
     - +838.5 / +1,681.0 ps
   * - Arbiter select loop
     - +1,636.3 / +2,058.7 ps
   * - Arbiter to window flip states
     - +1,770.3 / +2,123.2 ps
   * - Arbiter select to the slot flip registers
     - +1,159.6 / +1,832.7 ps
   * - Deframer payload shift
     - +1,532.5 / +2,013.3 ps
   * - ``enh_strobe`` to the quantizer set loads
     - +1,317.3 / +1,516.5 ps
   * - Bank clock-gate enables, from ``rst_n``
     - -5,131.6 ps at WC
   * - Scheduler gating state, from ``rst_n``
     - -5,030.5 ps at WC

The earliest arrival at the lookup's crossbar-fed inputs is 238.7 ps at WC and
115.6 ps at BC over their 20,480 leaf pins, later than in the reduced top.
The named paths of the two store and arbiter unit groups match no cells in the
top, because they name the units' own ports. A run writes its cells per unit
to ``build/syn/full_cfec_top/summary.txt``. In the sixth attempt the largest
were the window slots (182,263 each), the store slots (105,844 each), the
budget stage (259,491), the engine banks (75,662 each) and the select stage
(104,639). In this version the four aligners are 47,901 cells each
(191,604).

.. list-table::
   :header-rows: 1

   * - Step
     - First attempt
     - Second attempt
   * - Reading and merging (``1_1_yosys_canonicalize``)
     - 12 min 6 s, 2.4 GB
     - 2 min 15 s, 2.3 GB
   * - Coarse synthesis of the whole hierarchy, then again after the keep
       decision
     - 44 min, stopped at their end
     - 2 min 40 s and 2 min 15 s
   * - Fine synthesis up to ABC (techmap, flip-flop mapping and their opt
       passes)
     - not reached
     - 28 min, 4.8 GB
   * - ABC, one module at a time
     - not reached
     - 1 h 28 min for all 49 modules
   * - Netlist clean-up and write, then timing
     - not reached
     - stopped at the start (``splitnets``)
   * - Load average
     - near 30
     - 3 at the start, 20 to 40 from the techmap on

What we learned from the first two runs:

- No single pass took the first attempt's 44 minutes. The log and the module
  dump written after coarse synthesis show that both coarse steps had
  finished, and its reading step ran at 22 percent of a core, so the load
  explains the time.
- Nothing runs on the whole flattened design. Every unit stays a module of its
  own, and the merged top (28.8 MB of RTLIL) is about the sum of the units.
  The unit runs spent 16 seconds (store) to 2.5 minutes (arbiter) in the same
  coarse steps.
- ABC is the long step. It maps the modules one after another in name order,
  and the unit logs add up to about 52 minutes of it at a load of 10 to 18,
  16 of them in the arbiter and its budget scans. In the second attempt the
  merged budget scan module took 14 minutes, and one aligner took 17.
- The four aligners, four combiners and five engine banks were mapped once per
  copy. Each took its index as a parameter and picked its own slice of shared
  signals, so ``syn/dedup_modules.py`` found different bodies. Passing the
  slices in as ports would let them merge and save about 15 minutes of ABC by
  the unit logs.

No setting was changed for the second or the third attempt, because neither
log showed a pass that the unit runs did not also run. The aligners, combiners
and engine banks now take their slices as ports, a change that came after the
third attempt started and was first used by the fourth.

In these attempts the timing step loaded the OpenROAD database of the whole
top and searched every path at both corners, and the named paths step did the
same again in a process of its own. Each
named path that starts at a set of registers then adds a filtered search over
their fan-out, the largest being the commit registers into the store. On the
reduced top the first load and search took 2.4 GB of the named paths step's
2.7 GB peak, and the commit path another 0.2 GB. The two steps are now one
OpenSTA run per corner. On the same reduced netlist, at a load average of
about 25, each run took about a minute and 2.0 GB and gave the same figures
at WC. At BC the worst register path is 0.1 ps smaller and the store read
selects 1.1 ps. A run of both corners warns that some arcs of the FF cells are
missing from the SS cells, while a BC run links to the FF cells alone, which
we take to be the cause. The full-size top has not been run with these steps.

Commit arbiter at full size
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The budget scan has a pipeline stage of its own (Arbitration in the interface
specification). ``make synth SYN_BUILD=full SYN_TOP=cfec_commit_arbiter`` on
the two-stage arbiter gave +114.3 ps at WC from register to register, against
-341.7 ps before. The arbiter now also decodes the flip ports by window slot in
its select stage and registers them, which adds a 32-flip OR per port and a
5-way slot merge after the same-slot rule. At N = 32 this costs about 313 ps
(``make synth SYN_BUILD=reduced SYN_TOP=cfec_commit_arbiter``, +1,450.2 ps at
WC from register to register). In the whole full-size top of
this version the select stage meets the clock in its select loop and into the
per-slot flip registers, and the worst path of the arbiter is the budget scan
(Full-size top).

Budget scan after layout
~~~~~~~~~~~~~~~~~~~~~~~~

The budget scan is the worst register path of the full-size top (+223.4 ps at
WC before placement). At N = 32 it runs from the budget stage's input ports
(``budget_early_stale``) to ``select_admitted``. After ``make synth
SYN_BUILD=reduced SYN_TOP=cfec_arbiter_budget_stage`` the data arrives 141.1 ps
after the port's 750 ps budget, with +1,539.9 ps of slack at WC. In the routed
block (``make pnr PNR_TOPS=cfec_arbiter_budget_stage``) it arrives 195.4 ps
after the port, so placement and wires added 54.3 ps, and the capture clock's
latency moved the required time out far enough to leave +1,607.7 ps. The
reduced path is short and starts at a pin on the die edge, so the share that
wires take of it does not carry over to the 2.2 ns scan at full size, whose
stage is 259,491 cells. No full-size layout exists to measure it, and the scan
was not split further in this release.

Cells per unit
~~~~~~~~~~~~~~

Cells per unit in the reduced top of an earlier run (``make synth
SYN_BUILD=reduced SYN_TOP=cfec_top``, 556,001 cells), before the arbiter and
the window's and store's own logic were split into blocks (Layout gives the
cells of the new blocks):

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells each
     - Cells
   * - ``cfec_synd_store``
     - 1
     - 213,579
     - 213,579
   * - ``cfec_synd_store_slot``
     - 8
     - 22,986
     - 183,888
   * - ``cfec_window``
     - 1
     - 153,065
     - 153,065
   * - ``cfec_synd_store_entry``
     - 256
     - 514
     - 131,584
   * - ``cfec_window_slot``
     - 8
     - 10,352
     - 82,816
   * - ``cfec_commit_arbiter``
     - 1
     - 45,582
     - 45,582
   * - ``cfec_ram_1p``
     - 8
     - 5,296
     - 42,368
   * - ``cfec_tracker``
     - 1
     - 39,166
     - 39,166
   * - ``cfec_engine_bank``
     - 5
     - 7,476
     - 37,380
   * - ``cfec_window_flip_row``
     - 256
     - 100
     - 25,600
   * - ``cfec_bdd_engine``
     - 20
     - 1,171
     - 23,420
   * - ``cfec_synd_store_bypass``
     - 5
     - 4,509
     - 22,545
   * - ``cfec_aligner``
     - 4
     - 5,425
     - 21,700
   * - ``cfec_regs``
     - 1
     - 15,461
     - 15,461
   * - ``cfec_arbiter_commit_ports``
     - 10
     - 1,383
     - 13,831
   * - ``cfec_ram_1r1w``
     - 6
     - about 10,990 for the window's hold buffer, a few for each of the five
       macro wrappers
     - 11,005
   * - ``cfec_combiner``
     - 4
     - 2,652
     - 10,608
   * - ``cfec_deskew``
     - 1
     - 10,370
     - 10,370
   * - ``cfec_window_select``
     - 10
     - 880
     - 8,800
   * - ``cfec_deskew_read``
     - 1
     - 5,270
     - 5,270
   * - ``cfec_deframer``
     - 1
     - 5,014
     - 5,014
   * - ``cfec_interleaver``
     - 1
     - 2,568
     - 2,568
   * - ``cfec_sched``
     - 1
     - 893
     - 893

Some rows are part of a row above them. The store holds its slots, entries and
bypasses, the window its slots, hard-decision RAMs, hold buffer, flip rows and
the ten selects of its crossbar, the arbiter its commit ports, the deskew its
read side, and the banks their engines. Modules under 1,000 gate equivalents
are flattened into their parents, so the decoder, the output stage, the
crossbar and the arbiter's budget scan have no row of their own.

Named paths
~~~~~~~~~~~

``syn/report_paths.tcl`` runs in the OpenSTA step of ``make synth``. The table
gives the worst path into each set of endpoints in the reduced top of this
release (``make synth SYN_BUILD=reduced SYN_TOP=cfec_top``). The paths into
the clock-gate enables and the scheduler's gating state are timed from any
start, so their worst start is the unbuffered ``rst_n``.

.. list-table::
   :header-rows: 1

   * - Path
     - Endpoints
     - Slack WC / BC
     - Worst start
   * - Commit registers to the store zero flags
     - zero-flag registers
     - no such path, because the zero flags are loaded from the registered
       entries
     -
   * - Bank clock-gate enables
     - gate enables of the five banks
     - -432.3 / +778.7 ps
     - ``rst_n``
   * - Scheduler gating state
     - ``gated``
     - -307.6 / +817.4 ps
     - ``rst_n``
   * - Store read selects
     - ``read_syndromes``
     - +979.3 / +1,736.2 ps
     - the arbiter's ``commit_base``
   * - Arbiter budget stage
     - ``select_admitted``
     - +2,181.4 / +2,321.0 ps
     - the arbiter's ``budget_early_stale``
   * - Arbiter select loop
     - ``committed``
     - +1,899.9 / +2,191.2 ps
     - the arbiter's ``committed``
   * - Arbiter to window flip states
     - flip states of the window slots
     - +1,950.4 / +2,212.2 ps
     - the arbiter's per-slot flip registers
   * - Arbiter select to the slot flip registers
     - the arbiter's per-slot flip valids
     - +1,584.7 / +2,032.8 ps
     - the arbiter's ``committed``
   * - Deframer payload shift
     - ``packed_bits``
     - +1,762.2 / +2,117.2 ps
     - the window's drain group
   * - ``enh_strobe`` to the quantizer set loads
     - tracker thresholds
     - +1,305.9 / +1,514.0 ps
     - ``enh_strobe``

The last named path gives an arrival time, not a slack. It is the earliest
arrival at the lookup's crossbar-fed inputs, over every start and both edges,
read from the arrival times of the 1,280 leaf pins behind those ports. In this
release it is 201.5 ps at WC and 96.2 ps at BC, a rising edge from the
lookup's ``newer_select`` through the AND-OR tree of one crossbar bank, and
the reduced top of this version gives the same figures. The SDC takes the
minimum input delay of those ports from the BC figure (Port budgets). The
arrival in the full-size top is later (Full-size top), so that delay also
holds at full size.

The store and arbiter unit paths of ``syn/report_paths.tcl`` match no cells
in the top, because they name the units' own ports. The worst register path of
this release (+890.1 ps at WC) runs from the arbiter's ``commit_base`` into the
touched flags of a store entry, and at BC (+1,717.6 ps) into another entry's
touched flags. The full-size figures are in Full-size top.

Two runs before this one, the worst register path (-34.2 ps at WC) ran from
the arbiter's ``commit_base`` through the store's zero flags and the
scheduler's gating into the ``touched`` flags of the store entries. With the
zero flags registered from the registered entries it was gone, and the worst
register path of the next run (+545.1 ps at WC) ran from ``commit_base`` into
the window's flip states. The flips now leave the arbiter registered by slot,
so that path starts at the arbiter's per-slot registers (+1,897.6 ps at WC).

Layout
------

``make pnr`` lays out the reduced build (N = 32, 20 engines) with the stock
flow on ASAP7, one unit at a time, from the same config and SDC as ``make
synth``. The reduced top is over 560,000 cells (``make synth SYN_BUILD=reduced
SYN_TOP=cfec_top``), so it is never laid out whole. A unit that repeats is
laid out once and stands for its copies. The window and the syndrome store
are past 40,000 cells on their own, so the window goes as its slot, its
crossbar, its two RAM wrappers and its fill, drain and lookup blocks, and the
store as its slot, its bypass and its fill, decode and read blocks.
``make pnr PNR_TOPS="<modules>"`` names the blocks.

The commit arbiter is 45,582 cells in the reduced top, also past the
40,000-cell mark, so it goes as its three pipeline stages. The check stage
(``cfec_arbiter_check_stage``) holds the read context, the candidate capture
and the early stale check, the budget stage (``cfec_arbiter_budget_stage``)
the budget scan, the late stale drops and the same-slot pairs, and the select
stage (``cfec_arbiter_select_stage``) the grants, the commit ports and the
commit register. Each stage ends in its own registers, and
``cfec_commit_arbiter`` only connects them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Copies
     - Cells in the reduced top
     - Laid out as
   * - LLR combiner
     - 4
     - 2,652 each
     - ``cfec_combiner``, whole
   * - Channel-quality tracker
     - 1
     - 39,044
     - ``cfec_tracker``, whole
   * - Frame aligner
     - 4
     - 5,506 each
     - ``cfec_aligner``, whole
   * - Deskew
     - 1
     - 10,370 and 4 register-file macros
     - ``cfec_deskew``, whole
   * - Interleaver
     - 1
     - 2,568
     - ``cfec_interleaver``, whole
   * - Window memory
     - 1
     - 153,065
     - ``cfec_window_slot`` (8 copies of 10,352), ``cfec_window_xbar`` (its
       ten selects are 8,800), ``cfec_ram_1p`` (8 hard-decision stripes of
       5,296) and ``cfec_ram_1r1w`` (the hold buffer, 10,989). The other
       8,100 or so cells are in ``cfec_window_fill`` (595),
       ``cfec_window_drain`` (1,094) and ``cfec_window_lookup`` (6,269).
   * - Syndrome store
     - 1
     - 213,579
     - ``cfec_synd_store_slot`` (8 copies of 22,986) and
       ``cfec_synd_store_bypass`` (5 copies of 4,509). The other 7,146 cells
       are in ``cfec_synd_store_fill`` (1,646), ``cfec_synd_store_decode``
       (1,173) and ``cfec_synd_store_read`` (5,092).
   * - Engine bank
     - 5
     - 7,476 each
     - ``cfec_engine_bank``, whole
   * - Commit arbiter
     - 1
     - 45,582
     - ``cfec_arbiter_check_stage``, ``cfec_arbiter_budget_stage`` and
       ``cfec_arbiter_select_stage``
   * - Scheduler
     - 1
     - 893
     - ``cfec_sched``, whole
   * - Deframer
     - 1
     - 5,014
     - ``cfec_deframer``, whole
   * - Output stage
     - 1
     - 995 and 2 register-file macros
     - ``cfec_output_stage``, whole
   * - Registers
     - 1
     - 15,461
     - ``cfec_regs``, whole

The cell counts are from ``make synth SYN_BUILD=reduced SYN_TOP=cfec_top``,
except those of the output stage, which is flattened into the top, the
hold buffer and the fill, drain, lookup, decode and read blocks of the window
and the store. They and the macro counts are from the unit's own run, ``make
synth SYN_BUILD=reduced SYN_TOP=<unit>``. The aligner's count is from the
reduced top of this version and the others from earlier runs. The crossbar
was 17,878 cells in an earlier reduced-top run, when it still carried the
flips.

The window's hard decisions and its hold buffer sit behind ``cfec_ram_1p`` and
``cfec_ram_1r1w``, which are below the macro limit at N = 32 and map to flops.
Their defaults match no instance, so ``syn/config.mk`` gives each the shape
the window uses whenever it is the top. A stripe of a hard-decision bank is 64
words of N²/64 bits (64 by 16 at N = 32), and the hold buffer is 32 words of
N²/16 bits (32 by 64). Eight stripes and the hold buffer make about 53,400 of
the 61,449 cells that the slots and the crossbar's selects leave over. The
rest is the window's own logic, which is split into the fill stage
(``cfec_window_fill``), the preload, hold buffer control and drain
(``cfec_window_drain``) and the lookup selects with the marks registers
(``cfec_window_lookup``). The store's own logic is split the same way into
its fill contributions (``cfec_synd_store_fill``), its store and tile decode
(``cfec_synd_store_decode``) and its bank selects with the read registers
(``cfec_synd_store_read``). The window and the store themselves hold only
instances and wiring. The RAM wrappers are
also used by the deskew and the output stage in other shapes, which are laid
out with those units.

Layout runs
~~~~~~~~~~~

Each routed block is timed at both corners with propagated clocks and the
extracted parasitics. ``scripts/pnr_report.py`` prints the figures below for
every run and fails on a missing report, a router DRC violation, an unrouted
net or a negative slack. Every row was laid out with the SDC's 75 ps minimum
input delay, and the lookup's crossbar inputs with 145 ps.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Area
     - Utilization
     - Setup slack WC / BC
     - Hold slack WC / BC
     - DRC
     - Unrouted
     - Run time / memory
   * - ``cfec_engine_bank``
     - 7,853
     - 1,007 um²
     - 42%
     - +1,111.1 / +1,408.7 ps
     - +10.5 / +29.8 ps
     - 0
     - 0
     - 1 h 15 min 36 s / 3.0 GB
   * - ``cfec_window_slot``
     - 11,791
     - 1,907 um²
     - 32%
     - +410.9 / +687.2 ps
     - +33.0 / +28.1 ps
     - 0
     - 0
     - 1 h 46 min 56 s / 5.3 GB
   * - ``cfec_window_xbar`` (earlier run)
     - 11,266
     - 1,144 um²
     - 44%
     - +358.8 / +599.7 ps
     - +139.0 / +95.6 ps
     - 0
     - 0
     - 1 h 8 min 51 s / 2.4 GB
   * - ``cfec_ram_1p`` (a stripe of a hard-decision bank, 64 by 16, earlier run)
     - 5,453
     - 779 um²
     - 41%
     - +960.5 / +1,318.1 ps
     - +20.8 / +28.9 ps
     - 0
     - 0
     - 58 min 33 s / 2.5 GB
   * - ``cfec_ram_1r1w`` (the window's hold buffer, 32 by 64)
     - 11,231
     - 1,584 um²
     - 41%
     - +897.8 / +1,362.7 ps
     - +19.3 / +24.8 ps
     - 0
     - 0
     - 1 h 37 min 45 s / 4.2 GB
   * - ``cfec_window_fill``
     - 1,111
     - 129 um²
     - 56%
     - +1,341.2 / +1,508.0 ps
     - +5.2 / +38.4 ps
     - 0
     - 0
     - 18 min 39 s / 1.0 GB
   * - ``cfec_window_drain``
     - 1,861
     - 236 um²
     - 52%
     - +712.1 / +843.6 ps
     - +3.7 / +32.9 ps
     - 0
     - 0
     - 11 min 15 s / 1.2 GB
   * - ``cfec_window_lookup``
     - 9,319
     - 1,254 um²
     - 50%
     - +758.7 / +858.2 ps
     - +26.7 / +29.7 ps
     - 0
     - 0
     - 27 min 57 s / 3.2 GB
   * - ``cfec_synd_store_fill``
     - 2,162
     - 223 um²
     - 46%
     - +376.1 / +669.6 ps
     - +178.4 / +111.9 ps
     - 0
     - 0
     - 8 min 4 s / 1.0 GB
   * - ``cfec_synd_store_decode``
     - 2,307
     - 165 um²
     - 77%
     - +617.4 / +798.2 ps
     - +150.8 / +99.2 ps
     - 0
     - 0
     - 12 min 26 s / 1.5 GB
   * - ``cfec_synd_store_read``
     - 6,303
     - 632 um²
     - 46%
     - +643.0 / +815.0 ps
     - +9.2 / +29.6 ps
     - 0
     - 0
     - 36 min 51 s / 2.2 GB
   * - ``cfec_synd_store_bypass`` (earlier run)
     - 6,724
     - 717 um²
     - 51%
     - +25.9 / +517.6 ps
     - +233.0 / +136.0 ps
     - 0
     - 0
     - 1 h 15 min 51 s / 1.3 GB
   * - ``cfec_arbiter_check_stage``
     - 9,041
     - 1,208 um²
     - 50%
     - +956.6 / +1,336.8 ps
     - +15.0 / +31.1 ps
     - 0
     - 0
     - 32 min 25 s / 3.1 GB
   * - ``cfec_sched`` (flag below a missed frame)
     - 1,129
     - 134 um²
     - 44%
     - +546.5 / +764.0 ps
     - +9.1 / +38.4 ps
     - 0
     - 0
     - 3 min 0 s / 1.3 GB
   * - ``cfec_combiner`` (silent words)
     - 3,617
     - 404 um²
     - 46%
     - +1,192.1 / +1,472.7 ps
     - +12.6 / +14.5 ps
     - 0
     - 0
     - 9 min 9 s / 2.2 GB
   * - ``cfec_aligner`` (missed mark)
     - 6,188
     - 887 um²
     - 44%
     - +1,292.7 / +1,512.2 ps
     - +8.5 / +20.6 ps
     - 0
     - 0
     - 10 min 34 s / 2.5 GB
   * - ``cfec_output_stage``
     - 1,851 and 2 macros
     - 746 um²
     - 43%
     - +760.5 / +865.6 ps
     - +5.5 / +9.8 ps
     - 0
     - 0
     - 45 min 35 s / 1.2 GB
   * - ``cfec_arbiter_budget_stage``
     - 8,014
     - 954 um²
     - 52%
     - +983.9 / +1,351.3 ps
     - +13.9 / +31.3 ps
     - 0
     - 0
     - 1 h 3 min 55 s / 2.4 GB
   * - ``cfec_interleaver`` (missed mark)
     - 3,384
     - 479 um²
     - 45%
     - +1,200.7 / +1,475.3 ps
     - +8.3 / +30.0 ps
     - 0
     - 0
     - 8 min 5 s / 1.9 GB
   * - ``cfec_deframer``
     - 6,547
     - 849 um²
     - 42%
     - +939.6 / +1,369.6 ps
     - +10.2 / +28.9 ps
     - 0
     - 0
     - 14 min 59 s / 2.9 GB
   * - ``cfec_regs`` (core-fault mask)
     - 16,767
     - 2,295 um²
     - 42%
     - +628.0 / +807.8 ps
     - +29.7 / +30.9 ps
     - 0
     - 0
     - 24 min 29 s / 5.8 GB
   * - ``cfec_synd_store_slot``
     - 26,335
     - 2,977 um²
     - 43%
     - +402.7 / +682.5 ps
     - +47.7 / +37.4 ps
     - 0
     - 0
     - 1 h 14 min 8 s / 8.0 GB from global routing on
   * - ``cfec_arbiter_select_stage``
     - 43,578
     - not kept
     - 40%
     - +274.6 / +611.1 ps
     - +73.1 / +40.7 ps
     - 0
     - 0
     - 59 min 36 s / 14.7 GB from global routing on
   * - ``cfec_tracker`` (settings carried with their words)
     - 44,459
     - 5,494 um²
     - 43%
     - +656.0 / +1,405.7 ps
     - +40.4 / +13.3 ps
     - 0
     - 0
     - 1 h 22 min 44 s, about 36 min of it stopped / 11.8 GB
   * - ``cfec_deskew`` (missed frames)
     - 14,267 and 4 macros
     - 2,818 um²
     - 43%
     - +570.2 / +774.2 ps
     - +25.3 / +14.5 ps
     - 0
     - 0
     - 24 min 44 s / 4.9 GB

The store slot's detailed routing was stopped twice by the out-of-memory
killer (at 6.2 and 7.8 GB) and taken up again from its global routing result
with the same flow call, timing step and report script, so its run time and
memory count from global routing on. Its routing started from 6,076 faults
and was clean after the fourth iteration.

The deskew, the aligner, the interleaver and the scheduler, the four blocks
whose RTL the missed frames changed, were laid out from this version with one
``make pnr PNR_TOPS="cfec_deskew cfec_aligner cfec_interleaver cfec_sched"`` on
two threads (``PNR_THREADS=2``), in 46 min 50 s beside the full-size synthesis
and test builds. The other 21 blocks keep their layouts from earlier RTL that
is this version's for them. The rows marked as earlier runs come from the
release candidate before release 1.0, whose RTL and config for those blocks
are the same as this version's. The combiner and the registers were laid out
with ``make pnr PNR_TOPS=<block>`` from this version's RTL for them, three
threads each, two at a time beside a full-size synthesis and test builds. Every
other row was laid out from the RTL of release 1.0, which for those blocks differs
from this version only by a package constant that they do not use. Those runs
took one to three threads each, three to seven at a time beside a full-size
synthesis, CI runs and test builds, at a load average of 8 to 30, so their run
times are those of a loaded machine.

Three blocks needed a setup of their own in ``syn/config.mk``:

- The window slot is almost all flops in gated tiles. At 40 percent
  utilization its detailed routing kept thousands of faults between clock nets
  and flop pins, and an earlier run ended on one M1 spacing fault after three
  and a half hours. At 30 percent, a placement density of 0.45 and cell
  padding it routed clean, with 459 faults left after the second iteration.
- In the scheduler and the arbiter's check stage the router left the clock
  pin one track from a data pin on M5, a spacing fault that no iteration
  cleared (two faults each in the first runs). With pins two tracks apart
  both are clean.

The pins of a block may use M4 to M7, one track apart, because the crossbar
has about 6,500 ports on 2,000 um². The crossbar holds no register, so its
worst path runs from an input to an output (``newer_select`` to
``bank_row_marks``) within the 40 percent of the period that the port budgets
leave it. The scheduler's worst setup path also runs straight from an input to
an output (``store_control.zero`` to ``issue.bank_read``), and so do the
store's fill and decode blocks, which hold no register. Those paths continue
in the neighbouring units at the top.

The combiner failed in clock tree synthesis at 20 ps and again at 75 ps,
where hold repair stopped at the flow's buffer limit after 649 buffers with
-140.5 ps at BC left. The failing registers took the samples and the
configuration bits straight from the ports behind the core's clock gate, and
their clock arrived well after the 75 ps at which an input may change. The
combiner now registers its samples, valid and settings on the free-running
clock and demaps them after that register, so the gate drives only the output
stage. The erasure zeroes the word after the output register, and only the
quantizer thresholds reach a gated register from a port, through the compare
logic. A stopped core's capture registers load nothing, so they are clocked
but do not toggle. The latency stays at 2 clocks. Its layout then needed 272
hold buffers and measured 65.2 ps of BC clock latency to its earliest flop
(``capture_qam``), below the 75 ps of the SDC.

The silent-word check reads the capture registers and loads only the erasure
register, which runs on the free-running clock, so it adds no path into a
gated register.

The minimum input delay of the SDC was 20 ps at first, then 250 ps, then
100 ps and now 75 ps. Every row above was made with 75 ps.

The lookup failed in clock tree synthesis while its crossbar inputs had 75 ps.
Hold repair found 1,341 endpoints at up to -53.5 ps into its ``row_marks`` and
``col_marks`` registers and stopped at the flow's buffer limit after 1,857
buffers, because those registers take the crossbar's outputs through one
select. With 145 ps on those inputs (Port budgets) hold repair in clock tree
synthesis inserted 39 buffers for 61 endpoints, and the routed block gives
+43.7 / +78.1 ps of hold slack from the marks inputs at WC and BC. Its setup
and hold figures are the same as in its earlier clean run at 155 ps.

Blocks that needed several runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three blocks routed clean only after earlier runs failed:

- ``cfec_arbiter_select_stage`` was stopped by the out-of-memory killer in
  detailed routing at 11.1 GB while other builds shared the machine. Taken up
  again from its global routing result alone on the machine, it routed clean.
- ``cfec_tracker`` was stopped twice in detailed routing, once to free memory
  for the full-size synthesis and once by the out-of-memory killer at 10.7 GB.
  Taken up again alone, it routed clean.
- ``cfec_deskew`` left -3.3 ps of hold at BC from a read-side register into a
  register-file macro, whose clock arrives about 40 ps after the flop's. Reruns
  from placement with 20 ps and 5 ps of hold margin stopped at the buffer limit
  of hold repair in clock tree synthesis. The flow now adds 15 ps of hold
  margin at the macros' clock pins only in the repair after global routing,
  and the block is clean with it.

A run taken up again counts its run time and memory from global routing on,
with the same flow call, timing step and report script.
