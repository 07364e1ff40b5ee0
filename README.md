# Cuamba-FEC

Cuamba-FEC is the receive FEC of one four-core multicore fiber. It demaps the
equalized samples of four cores (eight tributaries, two polarizations each)
into 3-bit soft bits, aligns and deskews the cores, interleaves the soft bits
into 128 by 128 braid blocks and decodes them with one soft-aided
sliding-window decoder for a staircase-braided code on extended BCH(256,239).
It takes 1,024 coded bits per clock at 400 MHz and delivers about 350 Gb/s of
payload on a 1,024-bit AXI4-Stream. Configuration, counters and interrupts are
on APB4.

```
 in_i/in_q x4 ──► combiner x4 ──► aligner x4 ──► deskew ──► interleaver
 enh_factor ───► tracker ──┘ (thresholds,        (remap,       │ row writes
                              core fault)          erasures)    ▼
                     ┌──────────────── window decoder ─────────────────┐
                     │ window memory, 8 slots (hard, marks, flips)     │
                     │ syndrome store, 8 stores of N entries           │
                     │ 5 banks x N/8 BDD engines, scheduler, arbiter   │
                     └───────────────────────┬─────────────────────────┘
                                             ▼ drain
 APB4 ◄──► registers, counters, irq    deframer ──► output FIFO ──► m_axis
```

Everything seen at the ports and registers is defined in the interface
specification (`doc/interface.rst`). The review of the plan and the cases that
cover it are in `doc/design_review.rst`, the test plan in `doc/test_plan.rst`
and the proofs in `doc/formal.rst`. Software uses `sw/cfec_regs.h`.

## Folders

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, one module per file, and the file lists `cfec_full.f` (N = 128), `cfec_reduced.f` (N = 32, 20 engines) and `cfec_proof.f` (N = 8, window and store only) |
| `rtl/checkers/` | bound assertion and cover modules |
| `dv/` | unit testbenches, the top-level testbench, the C reference model and channel, the Python cross-checks, and `dv/tests/cases` |
| `formal/` | the SymbiYosys proofs, their harnesses and their small-size file lists |
| `syn/` | one config and one SDC for the OpenROAD flow on ASAP7 |
| `mutants/` | the table of deliberate test bugs and the list run in CI |
| `sw/` | the C register header |

## Test command

```
make lint elab test coverage formal mutants
```

`.ci/run` installs what the tests use (missing system packages such as ccache,
and Python packages into `build/venv`), sets an empty home folder under
`build/` and runs these six targets. Every target runs even when an earlier one
fails, and the run fails if any of them did. Where at least 16 GB of memory is
available, `make elab` runs beside `make test`, because the Yosys read of the
full build keeps one core busy for about ten minutes. Every test build at
N = 32 and every unit build carries coverage, so `make coverage` only merges
the databases that `make test` wrote and fails if one is missing or stale.
Full-size models are built without coverage. On a machine with fewer than
four cores, `make test` leaves the five `decoder_*_n128` cases to
`make test-full`, because the full-size decoder model takes about 1,400 CPU
seconds to build, and says so in its output. The top-level cases at N = 128
then still check the same decoder against the model. `make help` lists the
other targets: `test-full`, `sweep`, `synth`, `gate` and `pnr`.

`make test` runs each Verilator build as two steps, Verilator itself and the
C++ compile, and starts them and the test runs by the cores and memory each
needs. The step with the longest chain of work behind it goes first, so the
full-size top level and decoder start at once, and the runs of a model start
as soon as it is linked. A
full-size compile takes half the cores and any other compile two. Verilator
joins the generated C++ into 16 files per model. The evaluation code is
compiled at `-O1` and the constructors and initial blocks at `-O0`, because
gcc spends most of its time on them at `-O2` while they run once. `TEST_JOBS`
and `TEST_MEMORY` cap the cores and gigabytes that `make test` takes (every
core and the available memory less 2 GB by default), and `TESTS="names"` runs
a subset.

The figures below were taken with `make test` on this 8-core machine while
other builds kept its load average between 25 and 40, so wall times are
several times what an idle machine gives. The earlier flags (`-O2` on all
code, two compile units) took 1,360 s of wall time for the N = 32 top level.

| Model | Verilator, wall / CPU / peak | C++ compile, CPU |
|---|---|---|
| Top level, N = 32, coverage | 141 s / 69 s / 0.6 GB | 386 s |
| Decoder, N = 32, coverage | 124 s / 62 s / 0.5 GB | 244 s |
| Decoder smoke test, N = 32, coverage | 126 s / 62 s / 0.5 GB | 277 s |
| Top level, N = 128 | 630 s / 385 s / 2.9 GB | not finished |
| Decoder, N = 128 | 559 s / 338 s / 2.7 GB | 1,734 s |
| Decoder smoke test, N = 128 | 720 s / 388 s / 2.6 GB | not finished |

A sample of the N = 32 top level put the cost of gcc on 1.4 MB of evaluation
code at 2.6, 5.3 and 7.8 CPU seconds at `-O0`, `-O1` and `-O2`, and on
1.4 MB of initial code at 2.4 s at `-O0` against 19.6 s at `-O2`. The
evaluation code is kept at `-O1` because `decoder_long_n32` ran 8.5 times
longer when built at `-O0` (24.3 s against 2.9 s of CPU). Splitting the
generated functions at 2,000 statements (`--output-split-cfuncs 2000`) cut
the compile of the N = 32 decoder from 365 to 304 CPU seconds, but is not used
yet because the tests have not been run on such a build.

| Run | Cores | Load average | Wall time | CPU time |
|---|---|---|---|---|
| `make test TEST_JOBS=3` on the 52 cases below full size, from a cold build | 3 | 30 to 60 | 60 min | 2,003 s |
| `taskset -c 0,1 .ci/run` on a clean clone with an empty compiler cache, before the proofs, coverage stimulus and mutant run were merged | 2 | 42 at start | stopped in `make test`, after `make lint` and `make elab` had taken 49 min | |
| `.ci/run` on a clean clone with an empty home and compiler cache, all six targets | 8 | 10 to 18, with two layouts and two syntheses beside it | 46 min 39 s | 9,956 s |
| `taskset -c 0,1 .ci/run` on a clean clone with an empty home and compiler cache, all six targets, before the apply cases were added | 2 | 20 to 40, with syntheses, layouts and test builds on the other six cores | 1 h 43 min 44 s | 9,579 s |
| `.ci/run` in the CI that landed the previous version, on this 8-core machine with nothing beside it | 8 | | 27 min 28 s | |
| `.ci/run` on a clean clone with an empty home and compiler cache, all six targets, with the apply cases | 8 | 5 to 8, nothing beside it | 30 min 21 s | 10,332 s |
| `.ci/run` in the CI that landed the previous version, on this 8-core machine with nothing beside it | 8 | | 36 min 27 s | |
| `taskset -c 0,1 .ci/run` on a clean clone with an empty home and compiler cache, all six targets, the five full-size decoder cases left to `make test-full` | 2 | 17 to 27, with a full-size synthesis on two other cores and test builds on the remaining four | 1 h 27 min 3 s | |
| `taskset -c 0-5 .ci/run` on a clean clone of this release with an empty home and compiler cache; `make coverage` failed on the aligner's waiver, whose line had moved, and passed on the same data once the waiver was moved with it | 6 | two layouts and a gate-level build on the same and the other two cores | 56 min 5 s | |

In the last two-core run, `make lint` took about 17 minutes, `make test`
52 minutes with `make elab` beside it (116 cases, 109 passed and the 7 known
issues, 3,122 s on two cores and 8 GB), `make coverage` and `make formal`
about 9 minutes together (two proofs at a time, the store tasks 78 to 134 s
each and `flip_order` 146 s) and `make mutants` about 9 minutes (29 rows
passed). The split between targets is read from the order of the log, which
has no time stamps. The full-size
top-level model took 1,151 s to build, and it alone starts the top-level cases
at N = 128. Of the earlier runs, the two-core run of 1 h 43 min still built the
full-size decoder in CI, and it failed `model_chain_factor_swing_n32` because
several checks linked the chain model at once, which is now linked under a
temporary name.

`make test-full` runs `decoder_smoke_errors_n128` apart from CI. Its model
is a full-size decoder of its own, a third of the full-size build time, while
the five `decoder_*_n128` cases check the same decoder bit for bit against the
C model. It last passed on the earlier flags (`-O2`), in the full `make test`
run recorded under Verification.

## Features

| Feature | State |
|---|---|
| LLR combiner, QPSK and 16QAM max-log demapping, 3-bit soft bits, erasures | built, unit tested, top level in both modulations; no sample delay line, soft bits leave 2 clocks after the sample ports |
| Channel-quality tracker, EWMA, enhancement-factor correction, core fault | built, unit tested; the factor strobed with a group sets the thresholds of the next group, and a fault in a group that a held set skipped is still erased |
| Frame aligner, lock hysteresis, core ID and frame count | built, unit tested; core IDs come only from markers whose alignment word matched and whose ID field checks, so they are found with the default settings at the 16QAM threshold |
| Deskew, remap, substitution, resynchronization rules | built, unit tested, top level with swap, slip and maximum skew; every resynchronization is reported to the decoder, which flushes the window |
| Cross-core interleaver, four and three cores | built, unit tested, top level with three cores |
| Window decoder, 80 engines, full window, arbitration, W0 rule | built, bit-exact with the C model at both sizes; the budget has a pipeline stage of its own (DECODE_DEPTH = 11), and forced shifts keep the cadence through a resynchronization |
| Zero-syndrome skip, bank gating, early end | built, bit-exact with the C model; the zero flags are registered and the gating decisions fall on fixed slots, and each bank's clock-gate enable is a flop that leads the read |
| Deframer, output FIFO, truncation, reset rules | built, unit tested, top level |
| APB4 registers, shadow configuration, counters, interrupts | built, unit tested, top level; modulation and core-count changes under traffic pass at both sizes |
| Syndrome store invariant | proved by induction at 8 by 8 (`make formal`), asserted in simulation at both sizes |
| Fixed latency, output order and frames, no bit flipped twice | proved at small sizes (`make formal`), asserted in simulation at both sizes, see Verification |

## Measured results

Targets are the requirements' figures. Each result names the make target that
measured it. Only the full size (N = 128) carries the product's figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, last input symbol to last payload bit, N = 128, QPSK, four cores, maximum skew | at most 200 clocks | 157 clocks | `make test` (`top_qpsk_skew_limit_n128`) |
| Latency, N = 128, 16QAM, four cores, maximum skew | at most 200 clocks | 157 clocks | `make test` (`top_qam16_skew_limit_n128`) |
| Latency, N = 128, QPSK, three cores, maximum skew | at most 200 clocks | 195 clocks | `make test` (`top_qpsk_three_core_skew_limit_n128`) |
| Latency, N = 128, 16QAM, three cores, maximum skew | at most 200 clocks | 195 clocks | `make test` (`top_qam16_three_core_skew_limit_n128`) |
| Latency, N = 128, every block through a software resynchronization, the blocks held in the window included | at most 200 clocks | 157 clocks | `make test` (`top_qpsk_resync_n128`) |
| Latency, N = 128, every block through automatic resynchronizations (a slip near the threshold, three cores, `rst_n` around the decision) | at most 200 clocks | 157 clocks with four cores, 195 with three | `make test` (`top_qpsk_slip_resync_noisy_n128`, `top_qpsk_three_core_resync_n128`, `top_qpsk_resync_reset_after_n128`, `top_qpsk_resync_reset_before_n128`) |
| Quantized decoder loss against double precision, same schedule, output BER 1e-5 | at most 0.25 dB | 0.002 dB, standard error 0.0014 dB (7.650 against 7.648 dB Es/N0, at P = 8, four seed sets of 12,000 blocks a point) | `make sweep` with the budget run's arguments (Threshold sweep in the test plan) |
| Engine-cycles active at 1 dB above threshold (8.7 dB) | at most 25% | 11.6% | `make test` (`top_qpsk_target3_n128`) |
| Flip writes per bit position at 8.7 dB | at most 5% | 0.33% | `make test` (`top_qpsk_target3_n128`) |
| Commit budget P, smallest power of two within 0.05 dB of unlimited | rule of the architecture | 8, as in the RTL: P = 8 is 0.042 dB above unlimited with reliability marks and 0.043 dB without, each with a standard error of 0.002 dB (four and six seed sets of 12,000 blocks a point) | `make sweep` with the budget run's arguments (Threshold sweep in the test plan) |

The sweep runs the C model (QPSK over AWGN, fixed seeds) and writes
`build/sweep/sweep_report.txt`. It uses the ideal noise variance and does not
run the tracker. Its default run (3,000 blocks a point near the threshold)
leaves a standard error of about 0.008 dB on the difference between two
budgets, so the budget and target 2 come from the budget run of Threshold
sweep in the test plan: six independent seed sets of 12,000 blocks a point on
a fixed grid from 7.55 to 7.75 dB, taken on two cores of this machine in about
90 minutes. The earlier default-run reading of 0.056 dB for P = 8 with marks
was within that run's error. The default run has not been repeated since the
sweep's seeding changed.

Target 1 is checked on every block at full size, the blocks held in the
window through a resynchronization included (Latency and Flush in the
specification). The figures went up by 3 clocks with the registered zero test
and the budget stage, which move the retirement check from slot 10 to 13. The
reduced build's frames carry 16 overhead clocks, so its latency is printed but
not checked.

## Verification

| Check | Result | Make target |
|---|---|---|
| Unit and top-level tests in `dv/tests.list` | 126 passed, none failed and no known issues, in `make test` within `.ci/run` on a clean clone of this release (six cores, 2,035 s) | `make test` |
| Full-size decoder smoke case with errors (`decoder_smoke_errors_n128`) | passed in the last full `make test` before it moved out of CI, on the earlier compile flags | `make test-full` |
| Decoder against the C model, bit for bit, N = 32 and 128 | passes, including the review cases, idle clocks near every shift (`decoder_idle_n32`), a late crossing commit into the retiring pair (`decoder_late_n32`) and a flush with forced shifts (`decoder_flush_n32`) | `make test` (`decoder_*`) |
| Commit arbiter against a slot-by-slot reference of Arbitration rules 1 to 5, N = 32 | passes, with early and late stale drops (also after a shift), the budget and same-slot drops | `make test` (`arbiter_n32`) |
| Top level against the C model, bit for bit, N = 128 | 21 cases pass (QPSK and 16QAM, noisy, maximum skew, three cores in both modulations, swap with a slip, a core that dies and returns, a stall pattern, both resets, a modulation change, a round trip through the shadow registers, a core-count change, and five resynchronization cases with the latency checked on every block) | `make test` (`top_*_n128`) |
| Component code against galois, m = 8 and 6 | passes | `make test` (`code_galois`) |
| Combiner against a NumPy max-log demapper | passes | `make test` (`combiner_numpy`) |
| Syndrome store invariant at 8 by 8 | proved by k-induction, one task per store | `make formal` |
| Drain starts a fixed 15 clocks (RETIRE_SLOT + 2) after each completing write or forced shift, scheduler at N = 32, with free zero flags, gating, early end, flush strobes and marks; also 16 consecutive slots per interval, the forced-shift rule, a clock-gate enable that leads the read, and a flagged block before an empty or start-marked slot | proved by abc pdr | `make formal` |
| Output stage at N = 8: beats written and dropped by the specification's rules, passed once and in order, one `tlast` per frame, through backpressure, truncation and both resets | proved by k-induction (depth 5) | `make formal` |
| No position flipped twice by overlapping decodes or by two ports in one clock, commit arbiter and syndrome store at N = 16 | proved by k-induction (depth 3, bitwuzla) with invariants that every decode in flight carries the stale mark that drops it; the harness also runs in Verilator with random inputs (`flip_order_n16`) | `make formal`, `make test` |
| Line, branch and cover-point coverage of the N = 32 and unit runs | 519 of 520 lines and 801 of 804 branches, and all 85 planned cover points hit, with `c_budget_drop` excluded with its reason (Known issues). Every waiver names the text of the lines it waives, and a waiver whose text has moved fails the target | `make coverage` |
| Mutants, 30 deliberate test bugs in `mutants/ci.list` (m05, m11, m23 and m31 to m35 dropped, m36 to m38 drawn) | 29 passed in `make mutants` on this release: 28 killed by their tests, m14 proved equivalent with eqy (`mutants/m14.eqy`), and m16 waived (Known issues) | `make mutants` |
| Synthesized output stage (N = 32) started from X in Icarus: both resets low for 16 clocks with idle inputs, then tvalid, tlast, tuser, tkeep and the status outputs must be 0 or 1 on each of the 256 clocks from the release | passes from the first clock after the release | `make gate GATE_TOP=cfec_output_stage` |
| Synthesized reduced top started from X in Icarus, same reset sequence, with pready, pslverr and irq also checked | passes from the first clock after the release, on the netlist of this release (`make synth SYN_BUILD=reduced SYN_TOP=cfec_top`, 556,001 cells). A netlist made before the output register's flags were reset failed with tlast and tuser unknown on all 256 clocks, as it should | `make gate` |
| Synthesized reduced top against the C model in Verilator, with the top-level testbench on `qpsk_noisy_n32` (seed 2) and without its decoder probes | passes on the netlist of this release, 48 frames and 2,755 beats bit for bit, at most 172 clocks of latency. The build and run took about 25 minutes on two cores beside a CI run | `make gate` |

The proof times are given in Formal proofs, and `make formal` prints the
time of each task.

`make gate` takes the reduced top netlist of `make synth SYN_BUILD=reduced
SYN_TOP=cfec_top` (or the one named by `GATE_NETLIST`) and checks it twice.
Icarus runs it on the platform's own cell models, so every flop starts at X,
and the reset testbench checks the control outputs after both resets. For
Verilator, Yosys first flattens each cell into the assignments and flops of
its function and keeps the design's own modules (`dv/gate/gate_simple.tcl`),
and the repeated units are built once rather than inlined. The top-level
testbench then runs that netlist in place of the RTL. Gate and DFG merging are
turned off in that build, because they fold the crossbar's wide OR trees into
single expressions, and gcc took over 8 GB on one such file at `-O0`. Either
check fails the target when a tool, the netlist or its PASS line is missing.
The results above are for the reduced netlist of this release, and the
failing reset run is for an earlier one, before the output fix. `make gate` is not
part of CI.

## Synthesis

`make elab` reads the full, reduced and proof builds with Yosys and fails on
an unintended latch, a combinational loop, or an undriven or multiply driven
net. The full build took 8 to 9.5 minutes and 6.2 GB at its peak
(`make elab-full`, twice, on this 8-core machine while other builds ran). The units
that repeat are separate modules in generate loops (one syndrome store per
module and one cell per entry, one flip row per window row, one arbiter budget
scan per bank, one aligner cell per offset), and wide selects are trees.

`make synth SYN_BUILD=<build> SYN_TOP=<module>` runs the stock OpenROAD flow on
ASAP7 through synthesis and times the netlist at the WC and BC corners with
one config (`syn/config.mk`) and one SDC (`syn/constraints.sdc`, 2.5 ns, min
and max delays on every port, no exceptions). Slacks are after synthesis, with
ideal clocks and no wire load, and the run also reports the named paths below.

yosys-slang elaborates every instance as a module of its own when the
hierarchy is kept, so the flow used to map each store, window slot and engine
on its own. Before synthesis, `syn/dedup_modules.py` merges the modules whose
bodies are identical, which leaves one store slot, one window slot and one
engine. A store entry and a window flip row are kept as modules of their own
(`SYNTH_KEEP_MODULES`). Flattened into the store slot, the 32 entries form
a 22,600-gate network of 17-way XOR sums of masked syndromes. ABC's speed
script spends most of its time there in the choice computation (its first
`&dch` on one slot had not finished after 9 minutes, while mapping without
choices took 69 seconds), and the earlier run took about 18 minutes per slot.

| Run | Cells | Memory macros | Worst setup slack WC / BC | Time / peak memory |
|---|---|---|---|---|
| `make synth SYN_BUILD=reduced SYN_TOP=cfec_top`, this release | 556,001 | 6 fakeregfile_128x64 | +898.0 / +1,720.9 ps | 12:17 / 1.6 GB |
| `make synth SYN_BUILD=reduced SYN_TOP=cfec_top`, before the flips were registered by slot and the store bypass | 528,963 | 6 fakeregfile_128x64 | +545.1 / +1,554.1 ps | 39:50 / 1.6 GB |
| `make synth SYN_BUILD=reduced SYN_TOP=cfec_top`, before the registered zero test | 507,991 | 6 fakeregfile_128x64 | -34.2 / +1,279.8 ps | 31:00 / 1.5 GB |
| `make synth SYN_BUILD=full SYN_TOP=cfec_top`, fourth attempt, RTL of the registered zero test, the budget stage and the flush, before the flips were registered by slot and the store bypass | 3,772,149 | 8 fakeram7_64x256, 69 fakeregfile_128x64, 16 fakeregfile_64x64 | -8,275.8 / -2,178.4 ps from register to register | 1:09:57 / 9.7 GB |
| `make synth SYN_BUILD=full SYN_TOP=cfec_top`, third attempt, RTL before the registered zero test, the budget stage and the flush | 3,741,400 | 8 fakeram7_64x256, 69 fakeregfile_128x64, 16 fakeregfile_64x64 | -8,417.4 / -2,272.8 ps from register to register | 3:22:02 / 9.8 GB |
| `make synth SYN_BUILD=full SYN_TOP=cfec_synd_store` | 931,933 (8 slots of 108,270, 1,024 entries of 684) | none | +1,816.6 / +2,155.7 ps; -243.5 / +390.0 ps from the commit port to the zero flags | 43:45 / 2.4 GB |
| `make synth SYN_BUILD=full SYN_TOP=cfec_window` | 1,519,712 (8 slots of 158,487, crossbar 162,126) | 8 fakeram7_64x256, 16 fakeregfile_64x64 | +1,603.9 / +2,065.5 ps | 8:13 / 4.4 GB |
| `make synth SYN_BUILD=full SYN_TOP=cfec_window_slot`, flips registered by slot in the arbiter (one of 8) | 182,263 | none | +1,108.6 / +1,417.2 ps from the flip ports to the flip states; +2,258 / +2,364 ps from register to register | 9:43 |
| `make synth SYN_BUILD=full SYN_TOP=cfec_window_slot`, before that change | 158,627 | none | -7,743.4 / -2,411.2 ps from the flip ports to the flip states, through one OR4 driving 2,080 loads | 2:55 |
| `make synth SYN_BUILD=full SYN_TOP=cfec_synd_store`, same-clock commits added after the selects | 991,826 | none | +1,923.5 / +2,209.1 ps from register to register; from the commit port +209.8 / +602.9 ps to `lookup_touched` and +858.8 / +1,303.1 ps to `read_syndromes` | 52:16 / 2.5 GB |
| `make synth SYN_BUILD=full SYN_TOP=cfec_synd_store_slot`, same change (one of 8) | 106,095 | none | +588.0 / +775.0 ps | |
| `make synth SYN_BUILD=full SYN_TOP=cfec_synd_store_bypass` (one of 5) | 14,824 | none | +221.5 / +597.8 ps from port to port | |
| `make synth SYN_BUILD=full SYN_TOP=cfec_engine_bank` (one of 5) | 76,066 (16 engines of 3,283) | none | +1,828.6 / +2,155.8 ps | 4:28 / 0.5 GB |
| `make synth SYN_BUILD=full SYN_TOP=cfec_commit_arbiter` | 344,989 (5 budget scans of 42,698) | none | -341.7 / +1,115.5 ps | 1:28:26 / 1.3 GB |
| `make synth SYN_BUILD=full SYN_TOP=cfec_commit_arbiter`, two-stage budget, before the last change of the commit ports | | none | +114.3 / +1,328 ps from register to register; -116.1 / +553.9 ps on an input-port path | 77 minutes |
| `make synth SYN_BUILD=reduced SYN_TOP=cfec_commit_arbiter`, flips registered by slot | 45,408 | none | +1,450.2 / +1,968.9 ps from register to register; +700.5 / +830.4 ps on port paths | 3:19 |
| `make synth SYN_BUILD=reduced SYN_TOP=cfec_synd_store`, registered zero flags | 194,504 | none | +1,830 ps from register to register at WC; -45.4 ps at WC from port to port on the touched lookup; zero flags +1,403.7 ps | |
| `make synth SYN_BUILD=reduced SYN_TOP=cfec_synd_store`, same-clock commits added after the selects | 213,639 | none | +1,959.5 ps from register to register at WC; touched lookup +230.7 / +613.7 ps and read selects +925.0 / +1,328.3 ps from port to port | |
| `make synth SYN_BUILD=full SYN_TOP=cfec_sched` | 895 | none | +1,951.5 / +2,210.6 ps | 0:27 / 0.3 GB |
| `make synth SYN_BUILD=full SYN_TOP=cfec_tracker` | 38,798 | none | +1,027.3 / +1,779.3 ps | 4:54 / 0.4 GB |
| `make synth SYN_BUILD=full SYN_TOP=cfec_combiner` (one of 4) | 39,358 | none | +1,831.4 / +2,159.4 ps | 3:42 / 1.0 GB |
| `make synth SYN_BUILD=full SYN_TOP=cfec_aligner` (one of 4) | 50,049 | none | +1,549.3 / +2,024.0 ps | 3:32 / 0.4 GB |
| `make synth SYN_BUILD=full SYN_TOP=cfec_deskew` | 49,464 | 52 fakeregfile_128x64 | +1,482.9 / +1,981.8 ps | 1:38 / 0.4 GB |
| `make synth SYN_BUILD=full SYN_TOP=cfec_interleaver` | 34,872 | none | +2,089.8 / +2,276.0 ps | 1:14 / 0.4 GB |
| `make synth SYN_BUILD=full SYN_TOP=cfec_deframer` | 67,138 (payload shifter 17,935) | none | +1,174.4 / +1,838.9 ps | 4:53 / 0.5 GB |
| `make synth SYN_BUILD=full SYN_TOP=cfec_output_stage` | 12,538 | 17 fakeregfile_128x64 | +1,664.8 / +2,105.5 ps | 0:35 / 0.3 GB |
| `make synth SYN_BUILD=full SYN_TOP=cfec_regs` | 15,583 | none | +1,673.8 / +2,076.9 ps | 1:29 / 0.4 GB |

The reduced top and the first attempt at the full-size top were run on this
8-core machine with a load average near 30, the second attempt at 3 rising to
40, and the full-size units at a load average of 10 to 18, except the store,
whose last run saw a load average of 35 to 48. Times cover synthesis, and the
timing steps take a few minutes more (3 to 14 for the reduced top). Slack is
taken over register paths, and the paths from
the reset inputs are left out because the resets are unbuffered until
placement (-1,394.9 / +306.1 ps in the reduced top). Hold slack with ideal
clocks is +37.9 ps at WC and -11.9 ps at BC in the reduced top.

The full-size top did not finish, so the full size was synthesized unit by
unit from the same config. Each unit is timed with 30 percent of the period
outside each side of its ports, which is pessimistic for a path that runs
through the unit from port to port. In the full-size store that path is the
zero flag, from the arbiter's commit port through the port select, the entry
update, the 17-input XOR and the 2,176-input OR to `control.zero`.

The zero-flag path had -974.5 ps at WC while one compare per bank group
selected all eight ports of that group, and each selected port syndrome drove
the 128 entries of a store through one gate. Each crossing port is now
selected by its own copy of the store number, and its syndrome is gated per
tile before it reaches the entries, so no net on the path drives more than
one tile. This leaves -243.5 ps at WC in the store alone. The path takes
1.18 ns inside the store (port select 0.24 ns, tile gate and entry fan-out
0.27 ns, XOR 0.25 ns, OR tree 0.41 ns), against the 0.95 ns that the port
budgets leave. The behaviour is unchanged at every clock.

At full size the path was also timed from register to register, with the
same flow, config and SDC, on a synthesis wrapper that is not part of the
repository. The wrapper holds the arbiter's commit registers and commit port
logic (`cfec_arbiter_commit_ports`), the store, the scheduler and the five bank
clock gates, and every other input comes from a register. The worst path,
-1,164.4 ps at WC and +742.5 ps at BC, starts at the arbiter's `commit_base`,
runs through the store's zero flag and the scheduler's gating into
`bank_read`, and ends at the touched flags that the read clears. Of its
3.59 ns, 1.39 ns is `commit_base` and its unbuffered fan-out (one inverter
drives 302 loads), 1.45 ns the store up to `control.zero`, 0.35 ns the
scheduler and 0.40 ns the read clear into the touched flags. Placement will
buffer the fan-out, and the slow edge it leaves also adds about 0.2 ns inside
the store. The rest then comes to about 2.0 ns, which leaves roughly 0.4 ns
for the register and a buffer tree of 300 loads. The path is therefore
marginal, and it has not been timed after placement (Known issues).

### Full-size top

The full-size top was started three times with the settings above. The first
two runs were stopped by hand, and their steps took these times. The third,
started first thing in a session on the RTL before the registered zero test,
the budget stage and the flush, ran to the end in 3:22:02 at a peak of 9.8 GB
(2:59 of it in Yosys, 64 minutes of that in ABC), and its figures are in the
table above and under Known issues.

The fourth attempt ran on the RTL with the registered zero test, the budget
stage and the flush, and with the aligners, combiners and engine banks taking
their slices as ports, so identical copies merged before mapping. It was
started first thing in a session on two cores of its own (`taskset`), beside
a two-core CI run and test builds, and synthesis took 1:09:57 at a peak of
9.7 GB. The timing step then took about 20 minutes and about 10 GB. Its named
paths step was stopped by the kernel's out-of-memory killer at 17.6 GB while
test builds shared the machine, and a second query for the worst register
paths outside the window's flip states was stopped the same way, so the paths
between units other than the one below have no figure at full size.

The worst register path, -8,275.8 ps at WC from the scheduler's
`issue.advance` and -2,178.4 ps at BC from the arbiter's `commit_base`, ends
at the flip states of a window slot. Up to the slot's flip-tile decode it
takes 1.05 ns. There one OR5 drives 2,080 loads in 16 flip-row modules and
takes 7.47 ns, because ABC maps one module at a time and leaves a net that
leaves its module unbuffered. The flip rows add about 0.2 ns. The arbiter now
merges the flips by slot and registers them (`make synth SYN_BUILD=full
SYN_TOP=cfec_window_slot` gives +1,108.6 ps at WC from the registered flip
ports to the flip states, against -7,743.4 ps before), and the store adds the
same-clock commits after its selects. Both changes came after the fourth
attempt, so the full-size top of this release has not been synthesized whole.

| Step | First attempt | Second attempt |
|---|---|---|
| Reading and merging (`1_1_yosys_canonicalize`) | 12:06, 2.4 GB | 2:15, 2.3 GB |
| Coarse synthesis of the whole hierarchy, then again after the keep decision | 44 minutes, stopped at their end | 2:40 and 2:15 |
| Fine synthesis up to ABC (techmap, flip-flop mapping and their opt passes) | not reached | 28 minutes, 4.8 GB |
| ABC, one module at a time | not reached | 88 minutes for all 49 modules |
| Netlist clean-up and write, then timing | not reached | stopped at the start (`splitnets`) |
| Load average | near 30 | 3 at the start, 20 to 40 from the techmap on |

What we learned from the first two runs:

- No single pass took the first attempt's 44 minutes. The log and the
  module dump written after coarse synthesis show that both coarse steps had
  finished, and its reading step ran at 22 percent of a core, so the load
  explains the time.
- Nothing runs on the whole flattened design. Every unit stays a module of
  its own, and the merged top (28.8 MB of RTLIL) is about the sum of the
  units. The unit runs spent 16 seconds (store) to 2.5 minutes (arbiter) in
  the same coarse steps.
- ABC is the long step. It maps the modules one after another in name order,
  and the unit logs add up to about 52 minutes of it at a load of 10 to 18,
  16 of them in the arbiter and its budget scans. In the second attempt the
  merged budget scan module took 14 minutes, and one aligner took 17.
- The four aligners, four combiners and five engine banks are mapped once per
  copy. Each takes its index as a parameter and picks its own slice of shared
  signals, so `syn/dedup_modules.py` finds different bodies. Passing the
  slices in as ports would let them merge and save about 15 minutes of ABC
  by the unit logs.

No setting was changed for the second or the third attempt, because neither
log showed a pass that the unit runs did not also run. The third attempt was
left to finish and did so. The aligners, combiners and engine banks now take
their slices as ports, so identical copies merge before mapping, but that
change came after the third attempt started.

Cells per unit in the reduced top of this release (`make synth
SYN_BUILD=reduced SYN_TOP=cfec_top`, 556,001 cells):

| Unit | Instances | Cells each | Cells |
|---|---|---|---|
| `cfec_synd_store` | 1 | 213,579 | 213,579 |
| `cfec_synd_store_slot` | 8 | 22,986 | 183,888 |
| `cfec_window` | 1 | 153,065 | 153,065 |
| `cfec_synd_store_entry` | 256 | 514 | 131,584 |
| `cfec_window_slot` | 8 | 10,352 | 82,816 |
| `cfec_commit_arbiter` | 1 | 45,582 | 45,582 |
| `cfec_ram_1p` | 8 | 5,296 | 42,368 |
| `cfec_tracker` | 1 | 39,166 | 39,166 |
| `cfec_engine_bank` | 5 | 7,476 | 37,380 |
| `cfec_window_flip_row` | 256 | 100 | 25,600 |
| `cfec_bdd_engine` | 20 | 1,171 | 23,420 |
| `cfec_synd_store_bypass` | 5 | 4,509 | 22,545 |
| `cfec_aligner` | 4 | 5,332 | 21,328 |
| `cfec_regs` | 1 | 15,461 | 15,461 |
| `cfec_arbiter_commit_ports` | 10 | 1,383 | 13,831 |
| `cfec_ram_1r1w` | 6 | 1,834 | 11,005 |
| `cfec_combiner` | 4 | 2,652 | 10,608 |
| `cfec_deskew` | 1 | 10,370 | 10,370 |
| `cfec_window_select` | 10 | 880 | 8,800 |
| `cfec_deskew_read` | 1 | 5,270 | 5,270 |
| `cfec_deframer` | 1 | 5,014 | 5,014 |
| `cfec_interleaver` | 1 | 2,568 | 2,568 |
| `cfec_sched` | 1 | 893 | 893 |

Some rows are part of a row above them: the store slots, entries and bypasses
of the store, the window slots, hard-decision RAMs and flip rows of the
window, and the engines of the banks. Modules under 1,000 gate
equivalents are flattened into their parents, so the decoder, the output
stage and the arbiter's budget scan have no row of their own.

Named paths in the reduced top of this release, worst path into each set of
endpoints (`syn/report_paths.tcl` on the netlist of `make synth
SYN_BUILD=reduced SYN_TOP=cfec_top`, which runs it as its last step). The
paths into the clock-gate enables and the scheduler's gating state are timed
from any start, so their worst start is the unbuffered `rst_n`.

| Path | Endpoints | Slack WC / BC | Worst start |
|---|---|---|---|
| Commit registers to the store zero flags | zero-flag registers | no path between the name patterns | |
| Bank clock-gate enables | gate enables of the five banks | -342.5 / +814.9 ps | `rst_n` |
| Scheduler gating state | `gated` | -262.5 / +833.4 ps | `rst_n` |
| Store read selects | `read_syndromes` | +948.7 / +1,746.8 ps | the arbiter's `commit_base` |
| Arbiter budget stage | `select_admitted` | +2,228.1 / +2,343.3 ps | the arbiter's `budget_early_stale` |
| Arbiter select loop | `committed` | +1,899.7 / +2,186.3 ps | the arbiter's `committed` |
| Arbiter to window flip states | flip states of the window slots | +1,897.6 / +2,182.6 ps | the arbiter's `commit.own_tile` |
| Arbiter select to the slot flip registers | the arbiter's per-slot flip valids | +1,580.8 / +2,028.9 ps | the arbiter's `committed` |
| Deframer payload shift | `packed_bits` | +1,690.5 / +2,082.0 ps | the window's drain group |
| `enh_strobe` to the quantizer set loads | tracker thresholds | +1,305.9 / +1,514.0 ps | `enh_strobe` |

The two store unit paths of `syn/report_paths.tcl` match no cells in the top,
because they name the store's own ports. The worst register path of this
release (+898.0 ps at WC) runs from the arbiter's `commit_base` into the
touched flags of a store entry, and at BC (+1,720.9 ps) into an entry's
syndrome.

Two runs before this one, the worst register path (-34.2 ps at WC) ran from
the arbiter's `commit_base` through the store's zero flags and the scheduler's
gating into the `touched` flags of the store entries. With the zero flags
registered from the registered entries it was gone, and the worst register
path of the next run (+545.1 ps at WC) ran from `commit_base` into the window's
flip states. The flips now leave the arbiter registered by slot, so that path
starts at the arbiter's per-slot registers (+1,897.6 ps at WC).

## Layout

`make pnr` lays out the reduced build (N = 32, 20 engines) with the stock flow
on ASAP7, one unit at a time, from the same config and SDC as `make synth`.
The reduced top is about 510,000 cells, so it is never laid out whole. A unit
that repeats is laid out once and stands for its copies. The window and the
syndrome store are past 40,000 cells on their own, so each goes as its slot
module, and the window also as its crossbar. `make pnr PNR_TOPS="<modules>"`
names the blocks.

| Unit | Copies | Cells in the reduced top | Laid out as |
|---|---|---|---|
| LLR combiner | 4 | 2,652 each | `cfec_combiner`, whole |
| Channel-quality tracker | 1 | 39,391 | `cfec_tracker`, whole |
| Frame aligner | 4 | 5,422 each | `cfec_aligner`, whole |
| Deskew | 1 | 10,268 and 4 register-file macros | `cfec_deskew`, whole |
| Interleaver | 1 | 2,541 | `cfec_interleaver`, whole |
| Window memory | 1 | 164,168 | `cfec_window_slot` (8 copies of 10,637), `cfec_window_xbar` (17,878), `cfec_ram_1p` (8 hard-decision stripes of 5,281) and `cfec_ram_1r1w` (the hold buffer, 10,989). The other 7,900 or so cells have no block (Known issues). |
| Syndrome store | 1 | 176,052 | `cfec_synd_store_slot` (8 copies of 21,232). The other 6,196 cells are not laid out (Known issues). |
| Engine bank | 5 | 7,496 each | `cfec_engine_bank`, whole |
| Commit arbiter | 1 | 23,515 | `cfec_commit_arbiter`, whole |
| Scheduler | 1 | 908 | `cfec_sched`, whole |
| Deframer | 1 | 5,124 | `cfec_deframer`, whole |
| Output stage | 1 | 995 and 2 register-file macros | `cfec_output_stage`, whole |
| Registers | 1 | 15,279 | `cfec_regs`, whole |

The cell counts are from `make synth SYN_BUILD=reduced SYN_TOP=cfec_top`,
except those of the output stage and the two RAM wrappers. They and the macro
counts are from the unit's own run, `make synth SYN_BUILD=reduced SYN_TOP=<unit>`.

The window's hard decisions and its hold buffer sit behind `cfec_ram_1p` and
`cfec_ram_1r1w`, which are below the macro limit at N = 32 and map to flops.
Their defaults match no instance, so `syn/config.mk` gives each the shape the
window uses whenever it is the top. A stripe of a hard-decision bank is 64
words of N²/64 bits (64 by 16 at N = 32), and the hold buffer is 32 words of
N²/16 bits (32 by 64). Eight stripes and the hold buffer make about 53,200 of
the 61,177 cells that the slots and the crossbar leave over. The rest is the
window's logic around them, which is not a module of its own. The RAM wrappers are also used by the deskew and the
output stage in other shapes, which are laid out with those units.

Each routed block is timed at both corners with propagated clocks and the
extracted parasitics. `scripts/pnr_report.py` prints the figures below for
every run and fails on a missing report, a router DRC violation, an unrouted
net or a negative slack.

| Block | Cells | Area | Utilization | Setup slack WC / BC | Hold slack WC / BC | DRC | Unrouted | Run time / memory |
|---|---|---|---|---|---|---|---|---|
| `cfec_engine_bank` | 7,932 | 1,006 um² | 42% | +1,166.8 / +1,466.6 ps | +19.3 / +8.2 ps | 0 | 0 | 2:54 / 3.0 GB |
| `cfec_aligner` | 6,484 | 903 um² | 44% | +1,117.2 / +1,447.3 ps | +36.5 / +8.8 ps | 0 | 0 | 1:46 / 3.6 GB |
| `cfec_output_stage` | 1,646 and 2 macros | 731 um² | 42% | +828.3 / +893.7 ps | +83.0 / +5.2 ps | 0 | 0 | 0:10 / 2.0 GB |
| `cfec_combiner` | 3,231 | 388 um² | 44% | +1,330.6 / +1,520.8 ps | +27.2 / +26.9 ps | 0 | 0 | 1:22 / 3.7 GB |
| `cfec_sched` | 1,065 | 124 um² | 44% | +592.0 / +786.5 ps | +11.6 / +40.4 ps | 0 | 0 | 11:41 / 1.3 GB |
| `cfec_deframer` | 5,552 | 704 um² | 42% | +1,002.6 / +1,384.2 ps | +7.0 / +27.6 ps | 0 | 0 | 55:04 / 2.5 GB |
| `cfec_interleaver` | 3,309 | 470 um² | 45% | +1,262.1 / +1,476.2 ps | +10.4 / +32.1 ps | 0 | 0 | 55:52 / 3.4 GB |
| `cfec_ram_1r1w` (the window's hold buffer, 32 by 64) | 11,179 | 1,580 um² | 41% | +893.4 / +1,362.6 ps | +94.1 / +41.6 ps | 0 | 0 | 2:40:58 / 4.1 GB |

Every row was measured with `make pnr PNR_TOPS=<block>`, except the engine
bank, which was started by hand with the same flow call, timing step and
report script before that target existed. The combiner's run stopped after
its timing step, when its copy of `scripts/pnr.sh` was edited under it, so its
row was printed by `scripts/pnr_report.py build/pnr/cfec_combiner`. The
combiner was laid out from the RTL of commit 56e9c54.
We run two layouts at a time beside other builds, so the run times are those
of a loaded machine (load average 20 to 48). The flow takes four threads by
default, and `PNR_THREADS` lowers that when layouts share the machine. The
combiner ran with four. The hold buffer
(`cfec_ram_1r1w`) was laid out with two threads from the RTL of this release,
beside syntheses and test builds at a load average of 10 to 30, with the
earlier minimum input delay of 250 ps. Its run was the first to write the
clock latency reports, from which the SDC now takes 75 ps. The scheduler,
the deframer and the interleaver were laid out with two threads each, with
the 75 ps minimum input delay and the RTL of this release, two at a time on
two cores beside test builds and syntheses.

The scheduler's worst setup path at both corners runs straight from an input
to an output (`store_control.zero` to `issue.bank_read`). It meets the 40
percent of the period that the port budgets leave it, but the path continues
in the two neighbouring units at the top.

The pins of a block may use M4 to M7, one track apart, because the crossbar
has about 6,500 ports on 2,000 um². The engine bank and the window slot were
placed before that setting, so their pins are on M4 and M5 only. Those two and
the aligner were synthesized while the minimum input delay was 20 ps rather
than 250 ps, so their input hold paths were repaired against the smaller
delay, which is the stricter check. Setup depends on neither change.

The combiner had failed in clock tree synthesis against the 20 ps minimum
input delay. With 250 ps its clock tree step found no hold violation. Its
detailed routing was left with one violation after the fourth iteration and
cleared it in the first stubborn-tile iteration, after 71 minutes in all.

The blocks not yet in the table stand as follows:

- `cfec_tracker` was stopped in global placement after 31 minutes, because
  its detailed routing had taken 8.3 GB in the earlier run while less than
  5 GB of memory was free. Its earlier run had reached detailed routing.
- `cfec_window_slot` last ran with its pins on M4 and M5. It was left with one
  M1 spacing violation between a gated clock net and a flop after the fourth
  routing iteration, and the stubborn-tile iterations had not cleared it after
  three and a half hours.
- `cfec_window_xbar` failed in pin placement (6,521 ports against 2,980
  positions on M4 and M5), before pins were allowed on M4 to M7.
- `cfec_ram_1p` in the window's shape is synthesized and meets setup and hold
  at both corners (`make synth`), and its layout was stopped unfinished when this
  release was made.
- `cfec_regs` and `cfec_deskew` were in detailed routing, with the 75 ps
  minimum input delay and the RTL of this release, when this release was made.
- `cfec_commit_arbiter`, `cfec_synd_store_slot` and `cfec_synd_store_bypass`
  have not been run.

## Known issues

| Item | Reason |
|---|---|
| Full-size top timing | the fourth attempt at `make synth SYN_BUILD=full SYN_TOP=cfec_top` ran to the end on the RTL before the flips were registered by slot and the store took its same-clock commits after the selects (3,772,149 cells, 1:09:57 and 9.7 GB). Its worst register path, -8,275.8 ps at WC and -2,178.4 ps at BC with ideal clocks and no buffering, ends at a window slot's flip states through one OR5 that drives 2,080 loads (Full-size top). That net is gone in this release, and the full-size window slot meets timing from its flip ports (+1,108.6 ps at WC), but the whole full-size top of this release has not been synthesized, so the paths between its units are not timed at full size. The named paths of the fourth attempt were lost to the out-of-memory killer. The flip path has had two restructurings (the tile decode moved into each slot, then the flips registered by slot), and the second is measured at unit level only. A whole-top run takes about 1.5 hours with its timing and needs 10 GB or more beside the test builds. |
| Reduced top hold at BC with ideal clocks | `make synth SYN_BUILD=reduced SYN_TOP=cfec_top` on this release meets setup from register to register at both corners (+898.0 ps at WC, +1,720.9 ps at BC), but its hold slack with ideal clocks is -11.9 ps at BC (+37.9 ps at WC), which placement and the clock tree have not yet been given the chance to repair. Paths from the resets are left out, because the resets are unbuffered until placement (-784.7 ps at WC from `rst_n`). The named path from the commit registers to the store's zero flags finds no path between its name patterns. |
| Commit arbiter at full size | the budget scan has a pipeline stage of its own (Arbitration in the specification). `make synth SYN_BUILD=full SYN_TOP=cfec_commit_arbiter` on the two-stage arbiter gave +114.3 ps at WC from register to register, against -341.7 ps before. The arbiter now also decodes the flip ports by window slot in its select stage and registers them, which adds a 32-flip OR per port and a 5-way slot merge after the same-slot rule. At N = 32 this costs about 313 ps (`make synth SYN_BUILD=reduced SYN_TOP=cfec_commit_arbiter`, +1,450.2 ps at WC from register to register), and the full-size arbiter has not been synthesized since, so its select stage is the main open timing risk at full size. |
| Layout of the reduced build not finished | the engine bank, the aligner, the output stage, the combiner, the scheduler, the deframer, the interleaver and the window's hold buffer (`cfec_ram_1r1w`) are laid out clean (Layout). The scheduler, the deframer and the interleaver were laid out with the 75 ps minimum input delay, the others with the earlier 250 ps, and the combiner, aligner and engine bank have changed since their layouts. The tracker was stopped in global placement in an earlier run, and the window slot was last stopped in detailed routing on one stubborn violation. The crossbar has not been run since its pin placement failed, and it no longer carries the flips. The commit arbiter, the registers, the deskew, the store slot, the store's new bypass (`cfec_synd_store_bypass`) and the hard-decision stripe (`cfec_ram_1p`) have not been laid out, and about 7,900 cells of the window have no block. |
| Window and store remainders not laid out | the window's own logic (61,194 cells) and the store's own logic sit in the window and store modules beside their slots. In the window about 53,200 of them are the eight hard-decision stripes and the hold buffer, which at N = 32 are flop arrays behind the RAM wrappers and can be named as blocks (`cfec_ram_1p`, `cfec_ram_1r1w`). They have been synthesized as such and meet timing, but their layouts have not been run. The other 7,900 or so cells of the window, and in the store the fill contributions and the store decode, need modules of their own to be laid out. The store's same-clock commits for the bank reads are now a module of their own (`cfec_synd_store_bypass`), which has not been laid out. |
| Port budgets between units | every block is timed with 30 percent of the period outside each side of its ports, which holds only where a register sits at the unit boundary. The flips now leave the arbiter's registers merged by slot and reach the slots without the crossbar, and the store's commit ports reach its entries and its bypass from the arbiter's commit port logic, so both paths are bounded by registers at each end. The path from the arbiter's commit registers through the commit port logic into the store has not been timed end to end at full size. The minimum input delay is 75 ps, the smallest clock insertion delay at BC that a layout has measured (`cfec_ram_1r1w`, whose `final_clock_latency_BC.rpt` gives 75.0 to 95.2 ps). Every layout in the Layout table was made with the earlier 250 ps, so their input hold paths have not been checked at 75 ps. The outputs keep a minimum delay of -10 ps. |
| CI time on two cores | `taskset -c 0,1 .ci/run` passed in 1 h 27 min 3 s on a clean clone with an empty home and compiler cache, within the aim of 100 minutes. The run was not alone on the machine: a full-size synthesis ran on two other cores and test builds on the remaining four (load average 17 to 27), so memory bandwidth and the page cache were shared, and `make test` was given 8 GB because `make elab` ran beside it. On eight cores the CI that landed the previous version took 36 min 27 s, against the aim of about 30 minutes. Both figures are for the version before this release's test changes (five N = 32 top-level cases of about 5 s each were added since). Verilator's hierarchical blocks were tried for the window slot, store slot and engine (the engine bank is refused because of its modport ports) and cut the N = 32 decoder's C++ from 42 to 23 MB, but they are not used, because their builds warn and report a false combinational loop and no test has run on them. |
| Excluded cover point | `c_budget_drop` cannot be reached at N = 32, where a bank has four lanes of at most two flips against a budget of 8. The full-size decoder cases reach it but are built without coverage, and an instrumented arbiter test at N = 128 did not finish compiling in 45 minutes. It is excluded in `dv/coverage_waivers.txt` with this reason, and `make coverage` prints it. Two new cover points are bound but not planned for the same kind of reason: `c_late_drop_after_budget_drop` needs a budget drop, and `c_report_with_last_clock` needs a resynchronization decided in the clock of the frame's last data clock, which the 16 overhead clocks of an N = 32 frame never allow. |
| Mutants | m16 (one more clock edge for a disabled combiner) survives `combiner_n32` and is waived, because no killing test or proof of equivalence was found. m14 is proved equivalent with eqy on every run. The draw now takes only statements that reach the netlist, so m23 and m31 to m35, which fell in functions run only at elaboration or on lines that are gone, have left the table. m05 and m11 left it when the arbiter and the window were restructured, and m37 and m38 were drawn in their place. m38 is killed by `deskew_n32`. m37 (the three-core flag of a drained block inverted) survived `decoder_errors_n32`, whose testbench never changed that flag, so the testbench now switches it every two blocks and checks it on every descriptor, and m37 is killed. |
| Full-size decoder smoke case outside CI | `decoder_smoke_errors_n128` runs from `make test-full`, because it needs a full-size decoder model of its own. The five `decoder_*_n128` cases in CI check the same decoder bit for bit. |
| Threshold lag on a factor step | the factor strobed with a group sets the thresholds of the next group (Channel-quality tracker), so a step in the enhancement factor is quantized one group late, and two groups late after a group shorter than 8 valid clocks. At σ² = 1,024 a doubling of the factor marks wrong bits reliable at about 3e-5 for that group. Groups shorter than 16 valid clocks also bias E low, and repeated groups of fewer than 8 valid clocks never leave the reset set. Design review row R16. |
| Reliability marks at LLR 16 | `make sweep` puts the double-precision threshold with marks at LLR 12 about 0.04 dB lower (7.608 against 7.648 dB). The mark level follows the quantizer thresholds 4, 8 and 16, chosen so that a wrong bit is almost never marked. |
| Equal erased frames in the scoreboard | after an output truncation the scoreboard pairs the design's frames with the model's by whole frames in stream order. Inside a run of identical erased frames a lost or duplicated frame cannot be seen in the data, and only the comparison of `OUT_TRUNCATIONS` and `OUT_DROPPED_BEATS` at the end of a case catches it. After `rst_n` the first frame whose first beat matches is still taken. |
| Proof times on a small machine | `make formal` runs at most as many tasks as there are cores, each in one process with a limit of 600 s, and a task that reaches it fails. In the two-core CI run every task passed with two at a time (store tasks 78 to 134 s, `flip_order` 146 s), and at a load average of about 30 the store tasks took up to 549 s. A two-core machine that is also busy with other work can still reach the limit. |
| ID bound at the unsynchronized timer | a stopped core's aligner starts in hunt when it is enabled again, in the design and the model. Cases enable a stopped core again under traffic with four and three cores (`top_qpsk_core_count_return_n32`, `top_qam16_core_count_return_n32`, `top_qpsk_core_swap_noise_n32`, `top_qpsk_core_swap_id_n32`, `top_qam16_core_swap_skew_n32`, `top_qpsk_presetn_at_load_n32`) and check that `ID_ALARM` stays clear. The model checks core IDs only at synchronized frame decisions, so the ID bound at boundaries of the unsynchronized timer is checked by `deskew_n32` and by the absence of `ID_ALARM` in `top_qpsk_gap_apply*_n32` only. |
| Full-size arbiter only in a unit case | the N = 32 cases never reach the budget scan, because every lane of a bank is one of the four that are always admitted. CI checks the grouped scan with `arbiter_budget` (the full-size scan against a lane-by-lane reference on 50,000 random vectors) and through the full-size decoder and top-level cases. The full-size arbiter testbench (`dv/unit/arbiter/arbiter.mk` at N = 128) takes about 40 minutes to build and is run by hand only. It passed after the scan was restructured, and has not been run on the two-stage arbiter. |
