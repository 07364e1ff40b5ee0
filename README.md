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
| LLR combiner, QPSK and 16QAM max-log demapping, 3-bit soft bits, erasures | built, unit tested, top level in both modulations; no sample delay line, soft bits leave 2 clocks after the sample ports |
| Channel-quality tracker, EWMA, enhancement-factor correction, core fault | built, unit tested; the factor strobed with a group sets the thresholds of the next group |
| Frame aligner, lock hysteresis, core ID and frame count | built, unit tested |
| Deskew, remap, substitution, resynchronization rules | built, unit tested, top level with swap, slip and maximum skew |
| Cross-core interleaver, four and three cores | built, unit tested, top level with three cores |
| Window decoder, 80 engines, full window, arbitration, W0 rule | built, bit-exact with the C model at both sizes |
| Zero-syndrome skip, bank gating, early end | built, bit-exact with the C model |
| Deframer, output FIFO, truncation, reset rules | built, unit tested, top level |
| APB4 registers, shadow configuration, counters, interrupts | built, unit tested, top level; modulation changes under traffic pass, a core-count change does not (Known issues) |
| Syndrome store invariant | proved by induction at 8 by 8 (`make formal`), asserted in simulation at both sizes |

@@RESULTS@@

## Synthesis

`make elab` reads the full, reduced and proof builds with Yosys and fails on
an unintended latch, a combinational loop, or an undriven or multiply driven
net. The full build took 9 minutes 22 seconds and 6.2 GB at its peak
(`make elab-full`, on this 8-core machine while other builds ran). The units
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
@@SYNTH@@

Both rows were measured before the window, syndrome store, arbiter and front
end were split into the modules above. The window run was made before the
SDC's period reached the mapper, so its netlist was mapped without a delay
target. The full-size top has not been synthesized yet.

## Layout

`make pnr` lays out units of the reduced build (N = 32, 20 engines) one by one
with the stock flow, from the same config and SDC, because the reduced top is
far past 40,000 cells. Each routed block is timed at both corners with the
extracted parasitics, and `scripts/pnr_report.py` prints cells, area,
utilization, worst setup and hold slack per corner, router DRC count and
unrouted nets, failing on a missing report. `make pnr PNR_TOPS="<modules>"`
names the blocks.

@@PNR@@

@@KNOWN@@
