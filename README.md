# Marshal-INT

Marshal-INT is a 200 Gb/s egress match-action pipeline for an in-band
network telemetry transit node, written in SystemVerilog. It takes one frame
per cycle on a 1,024-bit AXI4-Stream bus at 360 MHz, parses it, runs six
match-action stages with stateful register arrays, inserts up to 48 bytes of
per-hop metadata, updates lengths and checksums, and raises change-triggered
reports for 65,536 flows on a second stream.

```
 s_axis ──► mi_rx ──┬─► delay line (mi_fifo_dw) ─────────────────────────────┐
 sideband           │                                                        ▼
                    └─► mi_prs ─► mi_stage x6 ─► mi_tmd ─► header-result ─► mi_dep ─► m_axis
                                  (mi_em, mi_tcm, mi_fw     FIFO              │
                                   mi_act, mi_sal)                            ▼
 AXI4-Lite ◄──► mi_csr ◄── register bus, maintenance slots ──►            mi_rpt ─► r_axis
```

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | Ports, frame rules, formats, registers, tables, ordering, reset, performance |
| doc/microarchitecture.rst | Units, header-path timing, internal interfaces |
| doc/design_review.rst | Review findings against the plan, their fixes and covering tests |
| doc/test_plan.rst | Cover points, their bins and the tests that hit them |
| sw/mi_regs.h | Register header for software |

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | RTL, one folder per unit, file list rtl/mi_top.f |
| dv/model/ | C reference model, driver (default parse program, cuckoo insert) and self-test |
| dv/tb/ | Top-level testbench (traffic manager, MAC, collector, AXI4-Lite, scoreboard) |
| dv/unit/ | Unit testbenches |
| dv/formal/ | SymbiYosys proofs and their Verilator harnesses |
| dv/gate/ | Gate-level checks, netlist wrappers and flop models |
| dv/mutants/ | Mutant table and its runner |
| dv/scripts/ | scapy frame generator and tshark checker |
| syn/ | Elaboration checks, synthesis (syn/synth) and layout (syn/pnr) scripts |

## Build and test

The test command is

```
make lint test elab formal mutants coverage
```

`make lint` runs Verilator `-Wall` and slang on the full-size build and on
the reduced configuration (`MI_REDUCED`), four independent targets. `make
test` builds every testbench once and runs the tests of `dv/tests.txt`, each
on a fixed seed with assertions on and random initial state, and ends with a
line `N passed, N failed`. The top-level build `tb`, which has the most work
behind it, starts first and runs with its tests at normal priority, while
the other builds and tests run at nice 10 on the cores it leaves idle.
Tests start longest first, in the order of the CPU times that the previous
run left in `build/logs/times.txt`, or in a fresh tree of
`dv/test_times.txt`. A test starts as soon as its own build is done, and
every top-level test shares the one `tb` build. `dv/run_tests.py` prints
the wall and CPU seconds of each build and test. Tests listed in
`dv/known_failures.txt` still run but do not fail the run.

Verilator writes the initial block of a unit testbench as one coroutine of
up to 200,000 lines, which gcc is slow to optimize, so `dv/sim_opt.mk`
compiles the files that hold a coroutine at `-O0` and the rest of a unit
build at `-O1`. The top-level build is compiled at `-O1`, with the code that
runs once at `-O0`. Builds that contain the parser are verilated with
`--unroll-stmts 1000000`, so that the loop over the two parse-graph banks in
each step is unrolled. The top-level and full-size deparser builds are
verilated with `-fno-dfg`, because Verilator's DFG passes took most of their
verilation time (220 of 353 CPU seconds for the top level), which every
top-level mutant row repeats. The tests write the same coverage data
without them. `make tb_reduced` builds the top-level testbench on the
reduced configuration with the reference model compiled for the same
sizes, which the testbench checks against the RTL package at start. It
runs outside `make test`.

Every test build carries Verilator line and user coverage, so `make test`
also leaves one coverage file per test in `build/coverage`. `make coverage`
runs the tests (or takes the run of `make test` in the same command), merges
their data with `verilator_coverage`, and fails if the statement blocks or
the branches under `rtl/` fall below 90%, or if a cover point of the
testbench or RTL was never hit, which it lists. `make coverage-report`
checks the data already there. The merged data and annotated sources are
left in `build/coverage_report`, and every exclusion is in
`dv/coverage_exclusions.vlt` with its reason.

`make elab` reads the whole full-size design in Yosys with behavioural RAMs
and fails on any latch, combinational loop, undriven or multiply driven net.
For the build with the ASAP7 macros, which differs only inside the RAM
wrappers, every wrapper size that the design uses is read alone with the
macros as black boxes from their Liberty files and given the same checks,
and must have no combinational path from an input to an output. slang then
elaborates the whole macro build against stubs of the macros, so a pin that
the Liberty lacks fails. The Makefile gives the reasons this covers the
whole macro build.
`make formal` runs the SymbiYosys proofs. `make mutants` applies each row of
`dv/mutants/mutants.tsv` to a copy of the tree and requires its tests to
fail. The tests of a row run in the listed order and stop at the first
failure. C++ compiles go through ccache, with the cache in `build/ccache`,
so rebuilds and the mutant copies reuse the objects of the main build.

`.ci/run` installs tshark and ccache from Debian and scapy from PyPI, then
starts the checks in the order test, elab, lint, formal and mutants, each as
soon as the memory it reserves is free, and coverage when the tests are
done. The test jobs, the proofs run at once and the mutant rows run at once
follow from `nproc` and the available memory, so on a machine with two
cores and 8 GB the checks largely run one after another. A mutant row waits
until the test run has built its testbench, so that its copy compiles from
the cache. Each check has its own log in `build/ci`. The run prints each
check's result, minutes and CPU minutes, and ends with `N passed, N failed`.

The following figures are from two `.ci/run` on clean clones. The 8-core
run is of the current tree, on a machine that also ran a timing run on
four of its cores. The 2-core run was held to cores 0 and 1 with
`taskset -c 0,1`, so that `nproc` gave 2, while other builds used the
other six cores and the machine used swap. It took 78.3 minutes with the
installs. It ran on the tree before the top-level and deparser builds
dropped Verilator's DFG passes, before five mutant rows put first the test
that killed them, and before top_sweep_maint, top_refuse and top_ecc_race
were added. CPU times on a loaded machine run higher than on an idle one,
so the two columns of CPU minutes differ by more than the changes.
`.ci/run` reserves memory for each check from the peak figures measured
one check at a time (elaboration 6 GB, the top-level testbench build
2.1 GB to verilate and about 1 GB a compile job).

| Check | Make target | Minutes, 8 cores | CPU minutes, 8 cores | Minutes, 2 cores | CPU minutes, 2 cores |
| --- | --- | --- | --- | --- | --- |
| Lint, four linters at once | lint | 2.1 | 2.2 | 8.6 | 2.0 |
| Tests, the 138 of `dv/tests.txt` (134 in the 2-core run) | test | 20.3 | 117.5 | 74.0 | 92.7 |
| Coverage check | coverage-report | 0.1 | 0.1 | 0.1 | 0.0 |
| Elaboration, both builds | elab | 14.5 | 13.6 | 56.6 | 12.9 |
| Proofs | formal | 8.6 | 13.3 | 50.0 | 11.9 |
| Mutants, 30 rows | mutants | 9.7 | 24.0 | 78.1 | 32.0 |
| Whole run | .ci/run | 30.1 | 170.7 | 78.1 | 151.6 |

`make synth` and `make pnr` run outside CI (sections below).

Verilator 5.052, Yosys with slang and SymbiYosys are expected on the path.

## Features

The following features are in the RTL and run at the top level.

| Unit | Feature |
| --- | --- |
| mi_rx | Sideband capture, runt, giant, keep and abort errors, early and late errors, delay line, header-result credits, maintenance slots |
| mi_prs | 64-entry ternary parse graph in two banks, twelve steps, container extraction, header-path length |
| mi_stage | Exact match of 4,096 keys in two cuckoo banks, 64-entry ternary match, 32 action programs of 16 operations, stateful ALU with forwarding |
| mi_tmd | Hop latency across the 2^48 wrap, queue and port averages, 1 to 12 metadata words, hop count and MTU decisions |
| mi_fw | 65,536 flow records, bucket, new, eviction, refresh and hysteresis reasons |
| mi_dep | Container write-back, insertion across beats, lengths and incremental checksums, output register slice |
| mi_rpt | Report frames from four collector templates, sequence numbers, token buckets, report FIFO, output register slice |
| mi_csr | AXI4-Lite slave, indirect table access, reset sweep, scrubber, counters, ECC log, interrupt |

## Results

This is a release candidate, because `make pnr` does not yet pass for every
unit and `make synth` has not timed the whole top. Every feature of the
specification is in the RTL and runs at the top level, and every target
measured by simulation is met. Known issues lists what remains: the layouts
of every unit but mi_csr, the gate-level check of the reduced top, the
linked timing of the whole top, and the two walk tests that run outside
`make test`. No test of `dv/tests.txt` is a known failure.

The following table gives each target of the specification, the figure
measured and the make target that measured it. Simulation figures are from
the top-level tests named in parentheses, on the full-size design with six
stages.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Latency, first beat in to first beat out, isolated frames | at most 96 cycles | 92 to 93 cycles | make test (top_latency) |
| Latency spread across three programs | at most 2 cycles | 0 cycles | make test (top_latency_programs) |
| Throughput with 12-word insertion, 60 to 300 bytes | at least 200 Gb/s | 311.3 Gb/s | make test (top_sweep) |
| Throughput with 12-word insertion, 60 to 300 bytes sent 30 times, scrub at its reset interval and a table write every 1,000 frames | at least 200 Gb/s | 311.3 Gb/s, 7,230 frames, none lost | make test (top_sweep_maint) |
| Throughput with 12-word insertion, 2,000 frames of random length from 60 to 9,216 bytes | at least 200 Gb/s | 365.2 Gb/s, no frame lost | make test (top_throughput_random) |
| Throughput, stream paced to the output rate | at least 200 Gb/s | 241.9 Gb/s, latency 92 cycles | make test (top_latency) |
| Overdriven stream (measured apart) | none | latency up to 131 cycles | make test (top_latency) |
| Reset sweep | 16,384 cycles | 16,385 cycles to ready | make test (top_reset_mid) |
| Report rate above the limit, 100,000 frames each raising a report | within 1% | 15,007 reports against 15,007.9 earned at the setting, -0.006% | make test (top_report_rate) |
| Report port held not ready, against the same frames with it ready | main path unchanged | identical throughput (331.7 Gb/s) and per-frame latency, 2,512 reports dropped and counted as FIFO full | make test (top_report_stall) |
| Reports below the limit | match the model, none missed or duplicated | every reason and edge, 84 reports byte for byte and in sequence | make test (top_fw_reasons, top_reports) |
| Line and branch coverage under rtl/ | at least 90% each | 94.40% of lines (1,079 of 1,143), 94.87% of branches (2,624 of 2,766), over the 138 tests of make test, no exclusion for a false loop | make coverage |
| Test plan cover points | every point hit | 240 of 240 hit | make coverage |
| Mutants | 30 rows, at most two waived | 29 killed, row 15 waived as equivalent | make mutants |
| Proofs | forwarding, byte conservation, ordering, nothing lost | seven proofs pass, section Formal | make formal |
| Timing at 360 MHz, slow corner, full size | no negative slack | every unit positive, +187.0 ps worst after buffering (mi_dep) and +401.1 ps worst before buffering; whole top not timed | make synth (per unit) |
| Layout, reduced configuration | every net routed, no DRC, no negative slack at WC and BC | mi_csr passes (setup +1,307.1 ps, hold +33.2 ps, no DRC); the other units not laid out | make pnr |
| Gate-level netlist | one top-level test passes, known outputs after reset from X | passes for mi_csr and mi_tmd; reduced top not run, no netlist | make gate |

## Synthesis

`make synth` synthesizes each unit at full size with Yosys (read_slang)
onto the ASAP7 RVT cells, with the RAM wrappers on the platform's macros,
and times it with OpenROAD at 360 MHz (2,778 ps) at the slow corner. Every
figure is before placement and without wire load. The worst slack is given
after buffering of high fan-out nets for slew and capacitance only, and
also before that buffering. The one timing exception is a false path from
`i_rst_n`, because the reset is not buffered before placement. Unit ports
are timed with zero external delay. One stage stands for the six, which
differ only in the STAGE constant (the register page base and the stage
number that a maintenance slot is compared with). Every Yosys and OpenROAD
run is held under a memory cap (`SYNTH_MEM_KB`, `STA_MEM_KB`), and a run
that passes it fails its make rule.

mi_prs and mi_dep do not fit a flattened run, so they are built by parts.
Each part (`SYNTH_PARTS_<unit>`) is synthesized once as its own top, the
unit is synthesized with its parts as boxes, and the two are linked in
Yosys, which fails on a port of another width. A parse step is mapped once
for its twelve instances and a checksum tree once for its sixteen. The
parts of mi_prs are mi_prs_step and mi_prs_extract, and those of mi_dep are
mi_dep_ins, mi_dep_wb and mi_dep_csum, which holds mi_dep_csum_tree. The
written netlist keeps the hierarchy and OpenROAD times it linked.

The top is synthesized with the units as boxes, and its timing run links
every unit netlist below the glue, so that each path across a unit boundary
is timed with its real logic on both sides. That run has not yet been made
(known issues).

The stateful ALU (256 tiles) and flow-record (640 tiles) arrays take their
RAM ports one cycle ahead and register them per group of eight tile rows,
so no address, enable or write-data net reaches more than one group. A
group loads only for an access to its own rows. No latency is added,
because the stateful ALU drops one of its fetch registers and the flow
record decodes the word in its select cycle. Before this change the two
address nets had -5,694.7 ps and -18,001.6 ps of slack before buffering.
mi_sal synthesized alone (`make build/synth/mi_sal/timing.txt`) now has
+889.8 ps before buffering. In the same way each exact-match bank computes
its row in the key cycle and registers the RAM request once per way, so no
address net reaches more than one way's 18 tiles. The bank 0 address net
had -1,503.7 ps before buffering and now has +2,479.8 ps.

The following table gives the results per unit, read from the reports by
`syn/synth/report.py`, each from its own make target (`make
build/synth/<unit>/timing.txt`). mi_rx, mi_tmd, mi_csr and mi_rpt were run
on the RTL just before the RAM port change, which leaves their RAM wrappers
on direct ports. mi_stage was run just before a table write of a stateful
ALU word stopped logging ECC errors, a gate on the error event only.
mi_prs and mi_dep were run on their current RTL. Their timing runs took
18:31 (4.7 GB) and 27:52 (6.9 GB), most of it in buffering (158,597 and
231,121 buffers). After buffering the worst path of mi_dep still starts at
the fetched beat register (64 cells), and its next paths start there too,
so that cone is the one to watch after placement. `make synth` has not been
run to its end in one invocation.

| Unit | Cells | Flops | RAM macros | Area (um2) | Worst setup slack (ps) | Before buffering (ps) | Worst path before buffering | Yosys time | Peak memory (MB) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| mi_rx | 24,149 | 7,071 | none | 4,110.7 | +878.9 | +1,012.1 | not recorded | 0:32 | 190 |
| mi_prs, by parts | 973,222 | 90,102 | none | 120,006.0 | +1,396.9 | +1,433.8 | step 0 key to step 0 context, 27 cells | 54:13 over 3 runs | 3,914 |
| mi_stage | 422,680 | 54,579 | 12 fakeram7_128x64, 180 fakeram7_256x32, 256 fakeregfile_128x64 | 194,194.6 | +747.2 | +966.5 | action program RAM through its decoder to the stateful ALU | 39:22 | 1,484 |
| mi_tmd | 45,204 | 17,375 | none | 9,064.9 | +1,139.5 | +1,214.6 | not recorded | 0:47 | 227 |
| mi_fw | 134,271 | 12,686 | 640 fakeregfile_128x64 | 193,371.5 | +378.4 | +649.9 | not recorded | 9:45 | 604 |
| mi_dep, by parts | 1,461,641 | 86,413 | 46 fakeram7_64x256 | 234,971.3 | +187.0 | +401.1 | fetched beat to the window FIFO staging register, 49 cells | 95:20 over 5 runs | 8,140 |
| mi_rpt | 134,025 | 23,277 | 12 fakeram7_64x256 | 37,148.7 | +1,104.5 | +1,260.2 | not recorded | 6:37 | 528 |
| mi_csr | 34,747 | 6,628 | none | 5,170.5 | +1,518.2 | +1,668.4 | not recorded | 1:19 | 284 |
| mi_top glue (units as boxes) | not run | | | | | | | | |
| Top total without the glue | 5,343,339 | 571,026 | 3,386 | 1,769,011.2 | +187.0 over the units | +401.1 over the units | | | |

The top total is mi_rx, mi_prs, six times mi_stage, mi_tmd, mi_fw, mi_dep,
mi_rpt and mi_csr, without the glue, whose synthesis on the earlier RTL
gave 261,977 cells, 47,033 flops and 75 RAM macros.

## Place and route

`make pnr` lays out each design of `PNR_DESIGNS` with the stock OpenROAD
flow on ASAP7, from `syn/pnr/config.mk` and `syn/pnr/constraint.sdc`, in
the reduced configuration (`MI_REDUCED`: one stage, 16 containers, 4
operations, small tables) with the RAM wrappers on the platform's macros.
The reduced top keeps the 1,024-bit data path and is far past 40,000 cells,
so the units are laid out alone. One layout routes about 60,000 cells on
this machine (8 cores, 24 GB), so a unit past that after the flow's
synthesis (`make pnr-synth-<unit>`) is laid out as the submodules of
`PNR_PARTS_<unit>`, each its own design from the same configuration and
SDC. Hold is repaired to a margin of 20 ps (`HOLD_SLACK_MARGIN`), so that
routed parasitics do not turn a zero margin after clock tree synthesis
negative. `syn/pnr/check_pnr.py` passes only with every net routed, no
router DRC violation, and no negative setup or hold slack at the WC and BC
corners, and fails on a missing report or an unparsed line.

The reduced units gave the following cell counts after the flow's
synthesis. mi_rx, mi_tmd and mi_fw are under the limit and are laid out
whole. The other four units are not yet in `PNR_UNITS` (known issues).

| Unit | Cells after synthesis | Laid out as | Make target |
| --- | --- | --- | --- |
| mi_csr | 17,783 | whole | make pnr-synth-mi_csr |
| mi_rx | 22,634 | whole | make pnr-synth-mi_rx |
| mi_tmd | 40,763 | whole | make pnr-synth-mi_tmd |
| mi_fw | 57,520 | whole | make pnr-synth-mi_fw |
| mi_prs, mi_stage, mi_dep, mi_rpt | not measured | not yet chosen | |

Every port but the clock has its own minimum and maximum delay at 360 MHz,
taken from the clock arrival at one register of the unit. The partner flop
of a port is a register of a neighbouring unit on the one balanced clock
tree of mi_top, so it sees the same insertion delay within the skew of that
tree. Inputs arrive at most 556 ps (a fifth of the period) and at least
30 ps after that edge, and outputs must be stable 556 ps before the next
edge and hold for 0 ps. In the mi_csr layout the reference register's
clock arrives at 228.5 ps at the slow corner, within the 203.3 to 235.1 ps
of its 2,942 registers (147.2 ps, within a skew of 25.2 ps, at the fast
corner). The skew of the top-level tree is not known until the top is laid
out, so this model is not yet checked against the top (known issues).

`make gate` takes the flow's synthesized netlist from unknown state through
reset in Icarus and requires every control output known. It then runs the
unit testbench on the netlist in Verilator and, for mi_csr, compares the
netlist with the RTL cycle by cycle under random inputs. For the reduced
top it does the same reset check and runs top_smoke on the netlist against
the reference model built for the reduced sizes (`make tb_reduced` builds
the same testbench on the reduced RTL). The Verilator runs take their flops
from `dv/gate/gate_cells.sv`, because Verilator compiles the table
primitive of the platform's flops into a level-sensitive blocking
assignment, with which one flop could take the new value of another at the
same edge.

The layouts of `make pnr` gave the following results. Slack is the worst
path over the WC and BC corners after detailed routing, with the corner
that sets it. Run time is summed over the flow steps, on a machine shared
with other builds (load 15 to 37). mi_csr was laid out from the start with
4 cores, on its RTL before the RAM 30 map of the reduced build (known
issues). The mi_tmd row is from its earlier attempt,
before the hold margin.

| Design | Cells | Area (um2) | Worst setup slack (ps) | Worst hold slack (ps) | Router DRC | Unrouted nets | Run time | Peak memory | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| mi_csr, reduced | 17,783 synthesized, 18,548 placed | 2,600 | +1,307.1 (WC) | +33.2 (BC) | 0 | 0 | 114.6 min (117 min wall) | 6.0 GB | Pass |
| mi_tmd, reduced | 40,384 placed | 6,831 | +909.7 (WC) after global routing | +4.7 (WC) after global routing | not measured | not measured | 108 min to global routing | 10.9 GB (detailed routing) | Not finished, stopped in its first detailed-routing iteration |

The gate-level checks gave the following results. The mi_csr checks ran on
the netlist of the layout above, before the RAM 30 map, and the mi_tmd
checks on the netlist of its earlier attempt, whose RTL has not changed
since.

| Netlist | Check | Result | Make target |
| --- | --- | --- | --- |
| mi_csr, mi_tmd | Control outputs after reset from unknown state | Known from the first reset edge | make gate (gate-reset-mi_csr, gate-reset-mi_tmd) |
| mi_csr | csr_directed_reduced | Passes | make gate (gate-test-mi_csr) |
| mi_csr | Outputs against the RTL over 200,000 cycles of random inputs (seed 11), with 38,336 register-bus requests and 514 maintenance slots | Equal in every cycle | make gate (gate-compare-mi_csr) |
| mi_tmd | tmd_all_reduced | Passes | make gate (gate-test-mi_tmd) |
| mi_top, reduced | Reset from unknown state, top_smoke | Not run, no netlist (the flow's synthesis of the reduced top was stopped after 100 minutes at 4.0 GB in Yosys's coarse optimization) | make gate (gate-reset-mi_top, gate-test-mi_top) |

## Formal

`make formal` runs the proofs of the following table, each property also
written as concurrent SVA that runs in Verilator under `make test`.

| Proof | Size | Kind |
| --- | --- | --- |
| Inserter byte conservation (mi_dep) | 8-byte beats | Bounded, depth 16 |
| Stateful ALU forwarding equals serial execution (mi_sal) | Short and stage-length pipelines | Unbounded (k-induction) |
| Double-width FIFO keeps order, loses and duplicates nothing, never collides on its one RAM port (mi_fifo_dw) | DEPTH 8, WIDTH 2 | Unbounded (abc pdr) |
| Mutant row 15 equals the unit (mi_dep_csum) | Full size | Bounded, depth 6, which covers every cycle of the five-stage pipeline without feedback |
| Flow records equal serial execution under any access pattern (mi_fw_rec) | 8 records in two RAM words, 11-bit records | Unbounded (k-induction, depth 10) |
| Hysteresis entries equal serial execution (mi_fw_hyst) | Full size, 64 queues, one tracked queue | Unbounded (k-induction, depth 4) |
| Delay line, side FIFO and header-result FIFO never overflow (mi_rx credits with three mi_fifo_dw) | Reduced: delay line 64, header-result FIFO 64, side FIFO 16, header path as a 40-cycle delay line | Unbounded (k-induction, depth 10) |

## Known issues

Each line gives an open item and its reason.

| Item | Reason |
| --- | --- |
| make pnr, six units | Only mi_csr has been laid out, and it passes. mi_rx, mi_tmd and mi_fw are in `PNR_UNITS` but were not laid out, because one layout of about 20,000 cells takes about two hours on this machine and only one runs at a time. The earlier mi_tmd attempt stopped in detailed routing. |
| make pnr, four units without a plan | The reduced cell counts of mi_prs, mi_stage, mi_dep and mi_rpt are not measured, because the flow's synthesis of each was stopped unfinished on a loaded machine, so these units are not in `PNR_UNITS` and have no submodule list. The flow's hierarchical synthesis (`SYNTH_HIERARCHICAL=1` with `SYNTH_MINIMUM_KEEP_SIZE`) is the way to their submodule counts, because `SYNTH_KEEP_MODULES` cannot name the modules that the slang front end creates. |
| make gate, reduced top | The flow's synthesis of the reduced mi_top was stopped after 100 minutes at 4.0 GB, still in Yosys's coarse optimization, so gate-reset-mi_top and gate-test-mi_top fail for lack of a netlist. The same top_smoke passes on the reduced RTL (`make tb_reduced`). |
| make synth, OpenSTA start on wide ports | OpenSTA seeds one input-delay arrival per port bit, and its tag set hashes them into one bucket, so the start grows with the square of the port count (297 s for the 22,780 port bits of mi_prs_step, 10 s without input delays). A unit's ports are timed as they are, so the fix belongs in OpenSTA. |
| make synth, whole top | The linked timing of mi_top (`make build/synth/mi_top/timing.txt`) has not been run. It needs the glue netlist and every unit netlist from the current RTL. Until then no path across a unit boundary is timed, and the 556 ps port budget of the layouts is not confirmed. |
| make synth, figures of older RTL | mi_rx, mi_tmd, mi_csr and mi_rpt were synthesized before the RAM port change, and mi_stage before its stateful ALU stopped logging errors on a table write. `make synth` has not run to its end in one invocation. |
| make synth, part link memory | mi_dep's unit run peaks at 8.1 GB of its 9 GB cap, most of it in reading the part netlists to link them. |
| make synth, flow-record read | The flow record decodes and compares the RAM word in one cycle, after the row select across 128 tile rows, with +378.4 ps before placement. Its timing after global placement has not been run, and wire delay across the 640 tiles will take part of that margin. |
| make synth, figures before placement | Every figure of the synthesis table is before placement and without wire load. |
| Port delay model | Port delays are taken from one register's clock arrival. In the mi_csr layout that register is within the 31.8 ps skew of the unit's own tree. The skew of the top-level tree is not known, so hold across unit boundaries under this model is not proven. With ideal port clocks instead, mi_csr missed hold at clock tree synthesis (-74.7 ps after 3,914 buffers). |
| Walk tests outside make test | top_fw_ageing and top_fw_scrub_frames pass at full size but take about 22 CPU minutes each, because the walk reaches the flow records only after 2,073,600 cycles at the shortest SCRUB_INTERVAL. They are run by name and are not counted by make coverage. On the reduced build (`make tb_reduced`) the walk is 240 slots, and top_fw_ageing_reduced and top_fw_scrub_frames_reduced run in make test. |
| Refusal of a table command during a bank switch | The specification accepts a table command written while a parse bank switch is pending, because the two change different state, and top_refuse checks that. Only BANK_SWITCH and bank writes are refused during a switch. |
| Error injection at the top level | top_ecc_race flips a stateful word in and after the cycle in which a table write stores it, and an exact-match entry under back-to-back frames. An error during a table write is tested at the top level for the stateful array only, and in the unit testbenches for the other tables. |
| Sweep with maintenance | top_sweep_maint sends its table writes to stages that no frame uses, so it tests throughput with maintenance slots, not ordering. The output is the bottleneck, so the input cycles that maintenance takes do not show in its figure. |
| Proof scope | The credit proof covers mi_rx and the three FIFOs of mi_top with a 40-cycle delay line in place of the header path, in the reduced configuration only, and takes that path as fixed-length and drop-free. The flow-record proof covers mi_fw_rec at 8 records of 11 bits on an error-free array. The hash, buckets and output register of mi_fw are covered by simulation only. |
| Unit references | The unit testbenches of mi_rx, mi_prs, mi_tmd, mi_csr, mi_em, mi_sal, mi_fw and mi_rpt check against references written by the same engineer as the unit. The top-level tests and the deparser and stage tests use the C reference model. |
| Long scrub slots | A three-cycle scrub slot holds the input ready low for two cycles. |
| Waived mutant | Row 15 of the mutant table survives its tests and is waived as equivalent, with the bounded proof named in the table. |
| Model frame size | The reference model takes frames of at most 10,240 bytes. |
| Receive slot width | mi_rx still carries the maintenance request beside the header window in its own slot. |
| Hysteresis placement check | top_race_hyst finds where each table write fell among the frames from the reports, with a margin of eight frames on the output timing, so the placement it finds is not exact. |
| mi_csr netlist before the RAM 30 map | The mi_csr layout and its gate-level checks are of the RTL before the reduced build kept the flow records at RAM 30. The reduced mi_csr now decodes the ECC_LOG page and the ECC_UNCORR bits differently, so gate-test-mi_csr (csr_directed_reduced) and gate-compare-mi_csr will not match the RTL on that netlist (csr_directed_reduced fails on the earlier RTL). They have not been run since, and mi_csr must be laid out again. At full size the register numbers are unchanged. |
| CI time on 8 cores | The run of the current tree took 30.1 minutes on 8 cores against the 30-minute aim, beside a timing run. The critical path is the top-level testbench build and its longest tests. |
| CI on two cores | The two-core run (78.1 minutes, 151.6 CPU minutes) is of the tree before the last three tests were added. The current tree has not been run on two cores. Most of the elaboration time is the Yosys check of the flattened design. |
