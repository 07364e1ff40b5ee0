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
make lint elab test coverage formal mutants
```

`.ci/run` installs what the tests use (missing system packages such as ccache,
and Python packages into `build/venv`), sets an empty home folder under
`build/` and runs exactly this command. Every test build carries coverage, so
`make coverage` only merges the databases that `make test` wrote and fails if
one is missing or stale. Tests, builds, proofs and mutants run one per core
(`nproc`). `make help` lists the other targets: `sweep`, `synth` and `pnr`.

## Features

| Feature | State |
|---|---|
| LLR combiner, QPSK and 16QAM max-log demapping, 3-bit soft bits, erasures | built, unit tested, top level in QPSK |
| Channel-quality tracker, EWMA, enhancement-factor correction, core fault | built, unit tested |
| Frame aligner, lock hysteresis, core ID and frame count | built, unit tested |
| Deskew, remap, substitution, resynchronization rules | built, unit tested, top level with swap, slip and maximum skew in QPSK |
| Cross-core interleaver, four and three cores | built, unit tested, top level with three cores in QPSK |
| Window decoder, 80 engines, full window, arbitration, W0 rule | built, bit-exact with the C model at both sizes |
| Zero-syndrome skip, bank gating, early end | built, bit-exact with the C model |
| Deframer, output FIFO, truncation, reset rules | built, unit tested, top level |
| APB4 registers, shadow configuration, counters, interrupts | built, unit tested, top level |
| 16QAM at the top level | noisy, three-core and maximum-skew cases pass at N = 32 |
| Syndrome store invariant | proved by induction at 8 by 8 (`make formal`), asserted in simulation at both sizes |

## Measured results

Targets are the requirements' figures. Each result names the make target that
measured it. Only the full size (N = 128) carries the product's figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, last input symbol to last payload bit, N = 128, QPSK, maximum skew, steady state | at most 200 clocks | 161 clocks | `make test` (`top_qpsk_skew_limit_n128`) |
| Quantized decoder loss against double precision, same schedule, output BER 1e-5 | at most 0.25 dB | 0.012 dB (7.693 against 7.682 dB Es/N0) | `make sweep` |
| Engine-cycles active at 1 dB above threshold (8.7 dB) | at most 25% | 11.4% | `make test` (`top_qpsk_target3_n128`) |
| Flip writes per bit position at 8.7 dB | at most 5% | 0.33% | `make test` (`top_qpsk_target3_n128`) |
| Commit budget P, smallest power of two within 0.05 dB of unlimited | rule of the architecture | 8 (P = 4 is 0.104 dB worse) | `make sweep` |

The sweep runs the C model (QPSK over AWGN, 3,000 blocks a point near the
threshold, fixed seeds) and writes `build/sweep/sweep_report.txt`.

Target 1 is checked on every block at full size in the top-level tests. Blocks
held in the window through a resynchronization are printed apart, as the
specification's Latency section allows (258 clocks in
`top_qpsk_skew_limit_n128`). The reduced build's frames carry 16 overhead
clocks, so its latency (up to 288 clocks) is printed but not checked.

## Verification

| Check | Result | Make target |
|---|---|---|
| Unit and top-level tests, 64 in `dv/tests.list` | 63 pass, 1 known issue | `make test` |
| Decoder against the C model, bit for bit, N = 32 and 128 | passes, including the review cases | `make test` (`decoder_*`) |
| Component code against galois, m = 8 and 6 | passes | `make test` (`code_galois`) |
| Combiner against a NumPy max-log demapper | passes | `make test` (`combiner_numpy`) |
| Syndrome store invariant at 8 by 8 | proved by k-induction, one task per store | `make formal` |
| Line and branch coverage, unit tests | 99% of lines and 99% of branches; 57 of 73 cover points hit, so the target fails | `make coverage` |
| Mutants, 30 deliberate test bugs | 28 in the CI list, 27 killed in the last runs, m14 waived | `make mutants` |

`make formal`, `make coverage` and `make mutants` were run by hand in this
round, not from CI (see Known issues).

## Synthesis

`make synth SYN_BUILD=<build> SYN_TOP=<module>` runs the stock OpenROAD flow on
ASAP7 through synthesis and times the netlist at the WC and BC corners with
one config (`syn/config.mk`) and one SDC (`syn/constraints.sdc`, 2.5 ns, min
and max delays on every port, no exceptions). Slacks are after synthesis, with
ideal clocks and no wire load.

| Run | Cells | Worst setup slack WC / BC | Time / memory |
|---|---|---|---|
| `make synth SYN_BUILD=full SYN_TOP=cfec_engine_bank` | 75,574 (16 engines of 3,252) | +1,825 / +2,151 ps | 3:47 / 0.5 GB |
| `make synth SYN_BUILD=reduced SYN_TOP=cfec_window` | 169,634 (8 slots of 12,251) | +1,701 / +2,092 ps | 4:10 / 0.7 GB |

The window run was made before the SDC's period reached the mapper, so its
netlist was mapped without a delay target. The whole reduced top and the full
size have not been synthesized yet.

## Known issues

| Item | Reason |
|---|---|
| `top_qpsk_mode_change_n32` fails | after a modulation change through the shadow registers, frame 14 and the correction counters differ from the model. The specification now says an apply governs samples entering from the clock after the load. The model still applies it from the read side's boundary clock, about 15 clocks of samples later, and has to follow. |
| Full-size elaboration (`make elab-full`) does not finish | Yosys needed more than 18 GB and was stopped after 36 minutes on this 24 GB machine. `make elab` covers the reduced build, which holds every unit of the full one at N = 32, and the proof build. `make lint` covers the full build. |
| Synthesis of the full size not run, and of the reduced top unfinished | only the full-size engine bank and the reduced window were synthesized and timed (both meet 2.5 ns after synthesis). The reduced top spent more than 25 minutes mapping the syndrome store, which is one flat module, and did not finish in this round. |
| Reduced window is 170,000 cells | about twice the plan's estimate, with 53,000 cells of hard-decision RAM built as flops because each is under 4,096 bits. Layout of the reduced build must split the window further than one module per slot. `make pnr` is not set up yet. |
| Coverage, formal and mutants are not part of the CI command | `make coverage` reruns the tests with instrumentation (50 to 60 minutes), `make mutants` rebuilds a test per mutant (about 45 minutes) and `make formal` takes 4 to 7 minutes. With `make test` they do not fit the CI time on this machine, so they were run by hand. |
| `make coverage` fails | 16 of the 73 cover points are not hit, among them the modulation and core-count changes under traffic, a resync request in the frame of an automatic one, a frame's last beat with one FIFO entry free, and counter saturation. The full-size top-level tests are left out of coverage because their instrumented build takes over an hour. |
| CI time | the whole test command has not been timed on a clean clone yet. The last figure, about 35 minutes, was for `make lint elab test` alone, mostly in the Verilator builds of the full-size decoder and top. |
| Mutant m14 waived | survives the aligner test with resets just after an alignment word, and is not yet proved equivalent (reason in `mutants/table.tsv`). |
| Reliability marks at LLR 16 | `make sweep` puts the double-precision threshold with marks at LLR 12 about 0.05 dB lower (7.634 against 7.682 dB). The mark level follows the quantizer thresholds 4, 8 and 16, chosen so that a wrong bit is almost never marked. |
