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
and the proof in `doc/formal.rst`. Software uses `sw/cfec_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, one module per file, and the file lists `cfec_full.f` (N = 128), `cfec_reduced.f` (N = 32, 20 engines) and `cfec_proof.f` (N = 8, window and store only) |
| `rtl/checkers/` | bound assertion and cover modules |
| `dv/` | unit testbenches, the top-level testbench, the C reference model and channel, the Python cross-checks, and `dv/tests/cases` |
| `formal/` | the SymbiYosys proof of the syndrome store invariant |
| `syn/` | one config and one SDC for the OpenROAD flow on ASAP7 |
| `mutants/` | the table of deliberate test bugs and the list run in CI |
| `sw/` | the C register header |

## Test command

```
make lint elab test formal
```

`.ci/run` installs what the tests use (missing system packages such as ccache,
and Python packages into `build/venv`), sets an empty home folder under
`build/` and runs exactly this command. Every test build at N = 32 and every
unit build carries coverage, so `make coverage` only merges the databases that
`make test` wrote and fails if one is missing or stale. Full-size models are
built without coverage. Tests, builds, proofs and mutants run one per core
(`nproc`), with at most one test build per 7 GB of memory at a time.
`make coverage` and `make mutants` are run by hand, not from CI (see Known
issues). `make help` lists the other targets: `sweep`, `synth` and `pnr`.

## Features

| Feature | State |
|---|---|
| LLR combiner, QPSK and 16QAM max-log demapping, 3-bit soft bits, erasures | built, unit tested, top level in both modulations; no sample delay line, soft bits leave 2 clocks after the sample ports |
| Channel-quality tracker, EWMA, enhancement-factor correction, core fault | built, unit tested; the factor strobed with a group sets the thresholds of the next group |
| Frame aligner, lock hysteresis, core ID and frame count | built, unit tested |
| Deskew, remap, substitution, resynchronization rules | built, unit tested, top level with swap, slip and maximum skew |
| Cross-core interleaver, four and three cores | built, unit tested, top level with three cores |
| Window decoder, 80 engines, full window, arbitration, W0 rule | built, bit-exact with the C model at both sizes |
| Zero-syndrome skip, bank gating, early end | built, bit-exact with the C model |
| Deframer, output FIFO, truncation, reset rules | built, unit tested, top level |
| APB4 registers, shadow configuration, counters, interrupts | built, unit tested, top level; modulation changes under traffic pass at both sizes, a core-count change does not (Known issues) |
| Syndrome store invariant | proved by induction at 8 by 8 (`make formal`), asserted in simulation at both sizes |

## Measured results

Targets are the requirements' figures. Each result names the make target that
measured it. Only the full size (N = 128) carries the product's figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, last input symbol to last payload bit, N = 128, QPSK, four cores, maximum skew | at most 200 clocks | 154 clocks | `make test` (`top_qpsk_skew_limit_n128`) |
| Latency, N = 128, 16QAM, four cores, maximum skew | at most 200 clocks | 154 clocks | `make test` (`top_qam16_skew_limit_n128`) |
| Latency, N = 128, QPSK, three cores, maximum skew | at most 200 clocks | 192 clocks | `make test` (`top_qpsk_three_core_skew_limit_n128`) |
| Latency, N = 128, 16QAM, three cores, maximum skew | at most 200 clocks | 192 clocks | `make test` (`top_qam16_three_core_skew_limit_n128`) |
| Latency, N = 128, blocks held in the window through a software resynchronization | at most 200 clocks | 348 clocks, 5 blocks unflagged past 200 (missed, see Known issues) | `make test` (`top_qpsk_resync_n128`) |
| Quantized decoder loss against double precision, same schedule, output BER 1e-5 | at most 0.25 dB | 0.012 dB (7.693 against 7.682 dB Es/N0, at P = 4) | `make sweep` |
| Engine-cycles active at 1 dB above threshold (8.7 dB) | at most 25% | 11.4% | `make test` (`top_qpsk_target3_n128`) |
| Flip writes per bit position at 8.7 dB | at most 5% | 0.33% | `make test` (`top_qpsk_target3_n128`) |
| Commit budget P, smallest power of two within 0.05 dB of unlimited | rule of the architecture | 8 (P = 4 is 0.104 dB worse) | `make sweep` |

The sweep runs the C model (QPSK over AWGN, 3,000 blocks a point near the
threshold, fixed seeds) and writes `build/sweep/sweep_report.txt`. It uses the
ideal noise variance and does not run the tracker.

Target 1 is checked on every block at full size that is followed by seven
blocks without a resynchronization (Latency in the specification). Blocks held
in the window through a resynchronization are printed apart, and a held block
that leaves unflagged past 200 clocks fails the test. The reduced build's frames carry 16 overhead
clocks, so its latency is printed but not checked.

## Verification

| Check | Result | Make target |
|---|---|---|
| Unit and top-level tests, 83 in `dv/tests.list` | 80 pass, 3 known issues | `make test` |
| Decoder against the C model, bit for bit, N = 32 and 128 | passes, including the review cases | `make test` (`decoder_*`) |
| Top level against the C model, bit for bit, N = 128 | 15 cases pass (QPSK and 16QAM, noisy, maximum skew, three cores in both modulations, swap with a slip, a core that dies and returns, a stall pattern, both resets, a modulation change and a round trip through the shadow registers); the software resynchronization and core-count change cases are known issues | `make test` (`top_*_n128`) |
| Component code against galois, m = 8 and 6 | passes | `make test` (`code_galois`) |
| Combiner against a NumPy max-log demapper | passes | `make test` (`combiner_numpy`) |
| Syndrome store invariant at 8 by 8 | proved by k-induction, one task per store, 110 to 131 s a task | `make formal` |
| Line, branch and cover-point coverage of the N = 32 and unit runs | 99% of lines (444 of 449) and 99% of branches (738 of 743); 67 of 73 cover points hit, so the target fails | `make coverage` |
| Mutants, 30 deliberate test bugs (m23 and m31 dropped, m32 drawn for m31) | run by hand and stopped before it finished: m01 to m04 were killed, m05 to m07 were still building, m14 stays waived | `make mutants` |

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
ideal clocks and no wire load.

| Run | Cells | Worst setup slack WC / BC | Time / memory |
|---|---|---|---|
| `make synth SYN_BUILD=full SYN_TOP=cfec_engine_bank` | 75,574 (16 engines of 3,252) | +1,825 / +2,151 ps | 3:47 / 0.5 GB |
| `make synth SYN_BUILD=reduced SYN_TOP=cfec_window` | 169,634 (8 slots of 12,251) | +1,701 / +2,092 ps | 4:10 / 0.7 GB |
| `make synth SYN_BUILD=reduced SYN_TOP=cfec_top` | not finished | | stopped after about 50 minutes in technology mapping, at the second of the eight store slots, on a loaded machine |

The first two rows were measured before the window, syndrome store, arbiter
and front end were split into the modules above. The window run was made
before the SDC's period reached the mapper, so its netlist was mapped without
a delay target. The reduced top maps every instance of a repeated module on
its own (see Known issues), and the full-size top has not been synthesized
yet.

## Layout

`make pnr` lays out units of the reduced build (N = 32, 20 engines) one by one
with the stock flow, from the same config and SDC, because the reduced top is
far past 40,000 cells. Each routed block is timed at both corners with the
extracted parasitics, and `scripts/pnr_report.py` prints cells, area,
utilization, worst setup and hold slack per corner, router DRC count and
unrouted nets, failing on a missing report. `make pnr PNR_TOPS="<modules>"`
names the blocks.

| Block | Cells | Area | Utilization | Setup slack WC / BC | Hold slack WC / BC | DRC | Unrouted | Run time / memory |
|---|---|---|---|---|---|---|---|---|
| `cfec_engine_bank` (4 engines) | 7,932 | 1,006 um² | 42% | +1,166.8 / +1,466.6 ps | +19.3 / +8.2 ps | 0 | 0 | 2:54 / 3.0 GB |

The engine bank is the only block laid out so far, so the reduced build as a
whole has not been through the flow. Its run was started by hand with the
same flow call, timing step and report script that `make pnr
PNR_TOPS=cfec_engine_bank` uses, before that target existed. It took 2 hours
54 minutes on a machine loaded by other builds, with the flow held to two
threads.

## Known issues

| Item | Reason |
|---|---|
| Core-count change fails | at N = 32 (`top_qpsk_core_count_change_n32`) every frame, flag, interrupt and the uncorrectable count now agree with the model after `CORE_EN` goes from four cores to three, but one corrected one is counted in `CORR_ONES[3]` that the model counts in `CORR_ONES[0]` (12 against 11 and 9 against 10). The full-size case (`top_qpsk_core_count_change_n128`) has not been run since the deskew read length was made to follow the frame being read. |
| Blocks held through a software resynchronization | in the model, a resynchronization in clean traffic (`top_qpsk_resync_n128`) lets about six blocks leave unflagged about 330 clocks after their last input symbol. The specification's Latency section exempts them, but target 1 as the requirements state it is missed for them. |
| Synthesis of the tops not finished | `make synth SYN_BUILD=full SYN_TOP=cfec_top` has not been run, and the reduced top was stopped in technology mapping. No top has a cell count or timing yet, and the zero-flag path from the commit register through the store and the scheduler into the bank clock gates, the arbiter's budget scan and the path from `enh_strobe` to the load enables of the quantizer set are untimed. |
| Layout covers one unit | `make pnr` is set up, but only the reduced engine bank has been laid out. The other units of `PNR_TOPS` have not been run. The gate-level checks (one top-level test on the synthesized reduced netlist, and an Icarus run from X through reset) do not exist yet. |
| Formal covers the store invariant only | the proofs of no double flip (commit arbiter and window), of fixed latency (scheduler) and of nothing lost or duplicated through the output stage are not written. |
| CI runs four of the six targets | `make coverage` fails (see Cover points), and `make mutants` was stopped after m01 to m04 (all killed) because each copy of the decoder test takes over 20 minutes to build at one compile job, so `.ci/run` runs `make lint elab test formal`. Its time has not been measured on a clean clone on eight cores or under two. `make test` took 60 minutes (79 tests from a cold build) on this 8-core machine with other builds running. |
| Cover points | `make coverage` fails on 6 of the 73 cover points. Three arbiter drops (`c_budget_drop`, `c_same_slot_drop`, `c_stale_drop_across_shift`) happen only in the full-size decoder runs, whose models are now built without coverage because the instrumented build takes over an hour. `c_core_count_change_in_traffic` belongs to the failing core-count case. No stimulus yet reaches `c_fifo_last_at_one_free` (a sweep of the tready stall puts it near clock 1539 of `qpsk_backpressure_n32`), and `c_apb_after_datapath_reset` is missed because the testbench's blocking write of its hold flag races the APB driver. Coverage is therefore not in the CI command. |
| Mutant m14 waived | survives the aligner test with resets just after an alignment word, and is not yet proved equivalent (reason in `mutants/table.tsv`). |
| Threshold lag on a factor step | the factor strobed with a group sets the thresholds of the next group (Channel-quality tracker), so a step in the enhancement factor is quantized one group late, and two groups late after a group shorter than 8 valid clocks. At σ² = 1,024 a doubling of the factor marks wrong bits reliable at about 3e-5 for that group. Groups shorter than 16 valid clocks also bias E low, and repeated groups of fewer than 8 valid clocks never leave the reset set. Design review row R16. |
| Fault state skipped after a short group | with `FAULT_EXIT` of 1, a core that is bad in one group only, followed by a group of fewer than 8 valid clocks, is never erased, because the kept set skips the fault state of that group. |
| Front-end depth | the specification's 7-clock depth from the sample ports to the deskew read side, which places an apply in the sample stream, was taken from the design when the mode-change cases were brought to agree. |
| Skew overflow rule | the model counts an overflow only when a lane's lead falls outside 1 to READ_MARGIN plus the limit, while the specification speaks of the spread of locked lanes. A port at the limit that repeats 128 symbols (a spread of 34 clocks against 32) is served without an overflow in the model. The RTL has not been run on this case. |
| Core ID at 16QAM near the threshold | with the default `ID_PERSIST` of 3, lane 0 never had its core ID accepted over 13 frames at 15 dB in the model, so `top_qam16_noisy_n128` sets `id_persist 1`. |
| Budget scan at N = 32 | with 4 lanes of at most 2 flips against a budget of 8, no decode can be dropped for budget in the reduced build, so only the full-size decoder tests reach the budget rule. |
| Hierarchy in synthesis | yosys-slang makes one module for every instance when it keeps the hierarchy, so the flow maps each window slot, store and entry cell on its own rather than once per unique module. |
| Reliability marks at LLR 16 | `make sweep` puts the double-precision threshold with marks at LLR 12 about 0.05 dB lower (7.634 against 7.682 dB). The mark level follows the quantizer thresholds 4, 8 and 16, chosen so that a wrong bit is almost never marked. |
| Sweep at P = 4 | the target-2 line of `make sweep` compares the quantized and double-precision decoders at P = 4, while the RTL's commit budget is 8. The sweep has no double-precision run at P = 8. Its quantized threshold at P = 8 is 7.603 dB, and the top-level figures of targets 1 and 3 are taken at P = 8. |
