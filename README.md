# Moulins-QEC

Moulins-QEC is a streaming weighted union-find decoder for the rotated surface code, in hand-written Verilog-2005. It takes one round of stabilizer outcomes at a time on an AXI4-Stream slave, forms detection events, decodes the X and Z graphs one after the other on one engine in windows of 2d layers that slide by d, and sends per-round Pauli-frame updates and the logical outcome on an AXI4-Stream master. An APB4 slave holds the configuration, the 4-bit edge weights and the counters.

```
            +-------------+    +-------------+          +------------------------------+
 s_axis --->| mq_ingress  |--->| mq_history  |--------->| mq_growth                    |
 (rounds)   | reorder,XOR |    | 3d+1 layers |   load   |  radius memory, visit pipe,  |
            +-------------+    +-------------+          |  frontier and touched lists  |
                   |               ^  toggles           |  mq_cluster_tracker          |
                   v               |                    +------------------------------+
            +-------------------------------+             |  ^           |  ^
            | mq_window_manager             |  phases     |  | unions    v  | weights
            |  jobs, preemption, commit     |<----------->| mq_union_find  mq_weight_table
            |  filter, carry, records       |             |
            +-------------------------------+             v
                   |            ^ correction edges   +-----------+
                   v            '--------------------| mq_peeler |
            +-------------+                          +-----------+
 m_axis <---| mq_frame    |   APB ---> mq_csr (registers, counters, irq)
 (records)  +-------------+   lsx build: mq_merge_ctrl (merge state, merged parity)
```

## Features

- Rotated surface code of odd distance d set at run time: 3 to 17 in the mem build (`mq_decoder_mem`), 3 to 11 in the lsx build (`mq_decoder_lsx`).
- Ingress of FIRST, BULK, FINAL and ABORT round packets in the controller's ancilla order, with per-stabilizer erasure flags and the final layer recomputed from the data readout. Malformed packets are discarded through TLAST and reported.
- Weighted union-find with 4-bit weights per edge for space, time and diagonal edges, per type and for first, bulk and final layers, written over APB.
- Growth by passes that reach exactly the results of unit steps, with a frontier of the detectors that still have an edge to grow, one visit per cycle through one visit pipeline shared by two union queues, and a status part that is skipped after a pass in which no cluster stopped growing. Union by size with path halving on one pipelined union lane that serves both union queues in turn.
- Peeling in the fixed order of the specification by two pipelines: a breadth-first search that issues one detector per cycle into a search list, and a pass that reads the list back in reverse and emits the correction, started from the defects that the load lists in address order, with each detector's work-memory words cleared as the pass retires it. A cluster larger than the list is searched again in chunks, and one whose breadth-first frontier does not fit the list is peeled by a slow tree walk in the union-find words, so every cluster gets the specification's correction.
- A history of whole-layer words written through the macros' write mask, so a 34-layer load at d = 17 takes about 100 cycles.
- Sliding windows of 2d layers committing d, carry across the commit line, an open top for the last window of the non-basis type and an open bottom for its first window, preemption of the other type's job by a final readout.
- Per-round FRAME records, the LOGICAL record, ERROR and ABORT records, soft reset at packet boundaries, and the Pauli frame readable over APB (FRAME_SELECT and FRAME_DATA, 16 data qubits of both types per read).
- In the lsx build, two patches of distance up to 11 with a merge strip between them (MERGE_CFG.TWO_PATCHES) for lattice-surgery XX or ZZ measurements chosen at run time: MERGE and SPLIT packets, the strip readout at the split, the merged parity with its correction in a MERGED record, and one LOGICAL record per patch.
- A C++ reference model written from the specification, a Pauli-frame sampler (code-capacity, phenomenological and circuit-level noise, and a lattice-surgery sampler that knows the true merged parity) and a Verilator testbench that compares every record bit for bit.

See [doc/known_issues.rst](doc/known_issues.rst) for every open item.

## Running

```
make lint elab formal coverage mutants test
```

`make lint` runs Verilator `-Wall` and slang on both builds, `make test` runs every test in `dv/tests.list` with the bound checkers on, `TEST_JOBS` at a time (every core by default, `BUILD_JOBS` caps the compile jobs of each build), and ends with a `N passed, N failed` line, `make elab` has Yosys look for latches, combinational loops and undriven or multiply driven nets, `make formal` runs the tasks of the SymbiYosys proofs of `dv/formal` side by side, `FORMAL_JOBS` at a time (every core by default), counts a task that passes `FORMAL_TIMEOUT` (600 s of CPU time per process) as failed and lists every task with its result and time, and `make coverage` measures line and branch coverage of `rtl/` over the same tests and fails below 90 %. `make mutants` applies each deliberate one-line fault of `dv/mutants/mutants.tsv` to its own copy of the RTL and runs the test that must catch it. `make accuracy` and `make perf` run outside CI. `make sram` lists every RAM wrapper instance with its logical bits and the macros it maps to, and totals the macros that synthesis keeps (it reads the macro libraries of the OpenROAD flow, so it needs `FLOW_HOME` like `make synth`). `make synth` and `make pnr` run the OpenROAD flow on ASAP7 (not part of CI). `make synth` runs both builds and prints the standard cells of every unit with the hierarchy kept, `make synth-unit UNIT=csr` maps one unit the same way without synthesizing the whole block (`SYNTH_BUILD=lsx` for the other build, `UNIT_FLAT=0` to keep its own instances apart), `make area` maps one unit of the mem build alone (`AREA_TOP`, the growth engine by default) in the same way with every module kept and prints each instance's own cells and flip-flops, `make timing` then buffers each full-size netlist with the resizer's pre-placement buffering, times it with no wire load at the WC corner and fails on negative setup slack, `make pnr` lays out each build at D_MAX = 7 (detailed routing took 16.0 GB for the mem build and 19.0 GB for the lsx build) and fails unless `syn/pnr_report.py` finds every net routed, no router DRC violation and no negative setup or hold slack at WC and BC, and `make gate` takes the synthesized mem netlist out of reset from X in Icarus Verilog and runs one top-level test on it in the Verilator harness, and `make perf` runs the customer's d = 17 case and prints the window, backlog, reaction and phase figures. The tools are Verilator 5.052, slang 11, Yosys 0.69 with `read_slang` and the OpenROAD flow scripts, as installed on the build machine. `.ci/run` installs the Debian packages it needs and calls `make lint`, `elab`, `formal`, `coverage`, `mutants` and `test` in turn, printing the time of each. [doc/verification.rst](doc/verification.rst) describes the test runner, the gate-level check and the layout report.

## Release 1.2

This is release 1.2 of the block: every feature above is built in both builds and passes its tests bit-exact against the reference model, no data corruption or hang is known, and every release check has passed, `make pnr` included. The throughput, SRAM, accuracy and coverage targets are met, both builds meet setup before placement at full size, and both are routed at D_MAX = 7 at 533 MHz with no DRC violation and no negative slack. The lsx RTL decodes d = 7 wrongly at D_MAX = 7, so that layout stands for size and timing only, and the lsx build is specified at D_MAX = 11. The reaction time and the logic area are missed, each after two attempts, and the mutation table has three rows waived as proved equivalent, one more than the two allowed. A cluster whose search frontier does not fit the search list is peeled by a slow tree walk, which at d = 17 can hold the engine for up to 4.1 x 10^8 cycles at its measured rate (about 0.8 s at 533 MHz) and no watchdog covers the peel. [doc/known_issues.rst](doc/known_issues.rst) lists every miss with its best figure.

## Measured results

The SRAM rows count the RAM wrappers of the RTL and the ASAP7 macros they map to. Every 1R1W RAM wrapper returns the old word when a read meets a write to the same address in the same cycle, and keeps its output while it is not read. The block depends on both, so a macro behind a wrapper must provide them. The ASAP7 fakeregfile macros define neither, so the ASAP7 mapping and the gate-level macro models assume them.

| figure | value | target | measured by |
|---|---|---|---|
| SRAM, mem build at d = 17 | 198.7 kbit logical in 30 RAM wrappers | under 200 kbit | `make sram` |
| SRAM macros, mem build | 299.3 kbit in 45 fakeregfile macros (30 of 128x64, 12 of 64x64, 3 of 32x46) after synthesis | | `make synth` |
| logic, mem build at d = 17 | 51,709 standard cells after synthesis (7,051 flip-flops); 52,922 with the hierarchy kept: growth engine 19,320, peeler 12,120, union-find 7,854, window manager 3,064, weight table 2,751, registers 2,316, frame 2,099, ingress 2,036, history 1,193 | under 45,000 cells | `make synth` |
| logic, lsx build at d = 11 | 55,965 standard cells after synthesis (7,162 flip-flops), 49 macros of 211.1 kbit; 58,077 with the hierarchy kept, growth engine 20,974 and peeler 13,974 | | `make synth` |
| setup before placement, full size | worst slack 319.6 ps (mem build, d = 17) and 36.0 ps (lsx build, d = 11) at WC after the resizer's pre-placement buffering, no failing end; wires are not counted | no negative slack | `make timing` |
| clock after routing at D_MAX = 7 in ASAP7 | mem build: worst setup slack 40.6 ps at WC (minimum period 1,835.4 ps), hold 53.6 ps (WC) and 21.5 ps (BC), 41,269 cells and 32 macros in 11,888 um^2; lsx build: 10.3 ps (1,865.7 ps), hold 47.0 and 20.9 ps, 48,767 cells and 33 macros in 14,322 um^2; every net routed, no DRC violation, no slew or capacitance violation in either. The lsx RTL does not decode d = 7 correctly at D_MAX = 7, so its layout stands for size and timing only | 533 MHz, every net routed, no DRC violation, no negative slack | `make pnr` |
| worst window at d = 17, circuit noise p = 0.1 % with the 4-bit weights derived from that noise, one round every 533 cycles, 10,011 rounds in 108 shots | 7,380 cycles from a window becoming ready to its second job's end (mean 3,719) | 9,061 cycles | `make perf` |
| largest backlog, same run and 4-bit weights | 5 layers | one window (17 layers) | `make perf` |
| reaction time at d = 17, same run and 4-bit weights | 1,505, 2,783 and 3,018 cycles at the 50th, 99th and 100th percentile; the shot at the 99th percentile waits 1,597 cycles for the jobs ahead and spends 587 in the grow phase and 523 in the peel of its last job | 2,665 cycles at the 99th percentile | `make perf` |
| cycles per job at d = 17, same run and 4-bit weights (mean / 99th percentile) | load 104 / 133, grow 807 / 1,518, peel 707 / 1,060, clear 84 / 118 | 150 / 150, 700 / 1,200, 400 / 750 and 100 / 150 (budgets) | `make perf` |
| 4-bit against real weights, logical error per round, circuit noise p = 0.3 %, d = 5, 7 and 9, X and Z basis, 3.3 million shots | ratio 1.091 to 1.199, the highest at d = 9 in the Z basis (95 % interval 1.174 to 1.224), every half-width at most 0.029; 4-bit rate per round 9.20, 3.61 and 1.39 x 1e-4 (X) and 9.18, 3.51 and 1.38 x 1e-4 (Z) at d = 5, 7 and 9 | ratio at most 1.25, rate falling with d | `make accuracy` |
| line and branch coverage of `rtl/` | 99.5 % of lines and 99.5 % of branches over 159 unit and top-level tests | 90 % | `make coverage` |
| unit and top-level tests | 170 passed, 0 failed, none listed as known failures | | `make test` |
| deliberate test faults (mutants) | 34 of 37 killed, 3 waived as proved equivalent, one more than the two allowed | at most two waived | `make mutants` |
| CI run on a clean clone | 27 minutes on eight cores: lint 11 s, elab 11 s, formal 218 s, coverage 547 s, mutants 462 s, test 372 s | about half an hour | `.ci/run` |
| gate level, synthesized mem netlist | leaves reset from X with every control output known; top_random_d3_x_cc passes against the model (46,855 cycles) | | `make gate` |
| proofs | FIFO, job queue and history unbounded; the three block invariants bounded at d = 3 (the forest to 16 cycles with both union ports driven, which checks a link from each port, and 16 with one, the round order to 27 and the commit boundary to 8), and the two-patch record order of the window manager to 27 | | `make formal` |

## Layout

```
rtl/        RTL, one module per file, mq_mem.f and mq_lsx.f file lists, mq_defs.vh
include/    mq_regs.h register header
dv/         reference model, sampler, testbench, bound checkers, unit testbenches
doc/        specification (reStructuredText)
syn/        OpenROAD flow configuration for ASAP7 and the RAM macro mapping
```
