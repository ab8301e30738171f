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
run left in `build/logs/times.txt`, or in a fresh tree in the order of
`dv/test_times.txt`, which lists every build and test. A test starts as soon as its own build is done, and
every full-size top-level test shares the one `tb` build. `dv/run_tests.py` prints
the wall and CPU seconds of each build and test. Tests listed in
`dv/known_failures.txt` still run but do not fail the run.

Verilator writes the initial block of a unit testbench as one coroutine of
up to 200,000 lines, which gcc is slow to optimize, so `dv/sim_opt.mk`
compiles the files that hold a coroutine at `-O0` and the rest of a unit
build at `-O1`. The top-level build is compiled at `-O1`, with the code that
runs once at `-O0`, and is cut into C++ files of 20,000 statements with
functions of 5,000, because every file first loads the 105 MB precompiled
header (490 files in place of 899 at 5,000 statements). Builds that contain the parser are verilated with
`--unroll-stmts 1000000`, so that the loop over the two parse-graph banks in
each step is unrolled. The top-level and full-size deparser builds are
verilated with `-fno-dfg`, because Verilator's DFG passes took most of their
verilation time (220 of 353 CPU seconds for the top level), which every
top-level mutant row repeats. The tests write the same coverage data
without them. The build `tb_reduced` is the top-level testbench on the
reduced configuration with the reference model compiled for the same
sizes, which the testbench checks against every size of the RTL package at
start. The reduced parse graph cannot hold the driver's default parse
program, so this build loads the driver's reduced program, which parses
every header class but no VLAN tag, IPv6 extension header or tunnel. It
runs the tests whose names end in `_reduced`: the two walk tests, whose
walk reaches the flow records after 240 scrub slots instead of 129,600,
the register map of absent stages, the bit flips in the records of a
flow-watched frame's word, flips in another record of that word in and
after the cycle in which a frame or a table write stores it, a smoke
test of every header class and hop word count, the parse bank map and the
six-step limit, a fill of the report FIFO, the delay line and the
header-result FIFO under backpressure, the scrub walk meeting errors in
two ways of a bank 1 exact-match row, and frames, table commands and
scrubs of one flow-record word at every gap of 0 to 6 slots.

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

The following figures are from two `.ci/run` of commit 27e097f. Since
then the register boundaries, the reduced parse sizes, the FIFO and action
splits and ten tests have been added (150 tests in `dv/tests.txt`). A
`.ci/run` of commit 7e47e1e on a clean clone, on this 8-core machine, ended
`155 passed, 0 failed` (150 tests and the five other checks) in 15.3
minutes and 98.7 CPU minutes, the first minutes beside a testbench build:
lint 1.2, test 12.7 (72.1 CPU minutes), coverage 0.1, elab 8.4, formal 8.1
and mutants 6.9 minutes, with 94.61% of lines (1,177 of 1,244), 93.28% of
branches (2,900 of 3,109) and 296 of 296 cover points. Commit 8b0f4bf
after it changed the model only (one ageing function for the walk and the
scrub slot), and its affected tests were run alone (model_selftest,
fw_directed, fw_random, fw_ecc_reduced, top_fw_ageing_reduced). The 2-core time of the current tree has not been measured. The figures
below are those of commit 27e097f. They ran on clean clones with an empty HOME, one after
the other on an otherwise idle
8-core machine with 23 GB free. The 2-core run was held to cores 0 and 1
with `taskset -c 0,1`, so that `nproc` gave 2. Both ended `148 passed, 0
failed`: the 143 tests of `dv/tests.txt`, and lint, coverage, elab, formal
and mutants as one check each. tshark and ccache were already installed by
an earlier start on the same machine, so the installs took under a minute;
the whole-run wall time includes them. The same tree took 12.2 minutes and
87.9 CPU minutes (tests 64.9) on an earlier 8-core machine with the same
settings, so CPU minutes differ by more than half from one machine to
another.

| Check | Make target | Minutes, 8 cores | CPU minutes, 8 cores | Minutes, 2 cores | CPU minutes, 2 cores |
| --- | --- | --- | --- | --- | --- |
| Lint, four linters at once | lint | 4.5 | 1.9 | 6.8 | 2.0 |
| Tests of `dv/tests.txt` (143) | test | 16.8 | 103.3 | 73.1 | 108.2 |
| Coverage check | coverage-report | 0.1 | 0.0 | 0.1 | 0.0 |
| Elaboration, both builds | elab | 10.7 | 4.9 | 16.0 | 4.7 |
| Proofs | formal | 10.0 | 10.1 | 27.0 | 10.8 |
| Mutants, 30 rows | mutants | 9.8 | 19.9 | 71.4 | 20.2 |
| Whole run, with the installs | .ci/run | 20.0 | 140.2 | 73.3 | 146.1 |

The checks' own CPU minutes add up to 140.0 on 8 cores and 145.9 on 2; the
whole-run figure, from `/usr/bin/time`, adds the installs and `.ci/run`
itself. On 8 cores the tests took 72.9 CPU minutes in builds and 30.4 in
runs, and the top-level testbench build (786 s, 1,381 CPU s) ended last.
On 2 cores they took 69.8 in builds and 38.3 in runs, and the top-level
testbench build (1,319 CPU s) ended after 34.4 minutes. The 2-core run
kept both cores busy to its end (199% of a core by `/usr/bin/time`), so
its wall time is about half its CPU time, and a machine slower by a fifth
would take about 88 minutes.

`mi_prs_bank` writes its two banks (19,688 bits) entry by entry at constant
indices. When it wrote them at a variable index, the multiplexer cells of
that width, whose ports Yosys's `check` pass unpacks once per bit, made
`make elab` take 463 CPU seconds (7.6 minutes, 6.2 GB peak) on a shared
machine, against 256 CPU seconds (4.1 minutes, 5.2 GB) just after the
change on the same machine. The behavioural read of `make elab-rtl` took
236 CPU seconds against 437, and its `check` pass 148 seconds against 337.
Read alone, `mi_prs_bank` now takes 4 seconds of `check`, so the rest of
the pass is spent on other modules, which have not been measured one by
one.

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

This is a release candidate. `make synth` has run to its end on RTL commit
2ecda74 and finds no negative slack in any unit or in the whole top timed
with the unit models. The flow-record read of mi_fw now has an output
register after its row select and passes once the full-size unit is
placed, but the path from the slot through the flow hash to the record
address registers misses the clock by 65.9 ps after placement (missed after
two attempts), and the one change to mi_fw after 2ecda74 has not been
through `make synth`. Of the reduced layouts, mi_csr and mi_tmd pass (the
flow's synthesis of both gives the same netlist on the current RTL), mi_fw
misses (its detailed routing passed the 18 GB cap twice), mi_rx passed on
earlier RTL only, the
hierarchical layouts of mi_stage and mi_rpt have not been run, and mi_prs
and mi_dep are not laid out on this machine. No top-level test has run on
the netlist of the whole top, only on the reduced top with one unit at a
time as its netlist. Every feature of the specification is in the RTL and
runs at the top level, and every target measured by simulation is met.
Known issues lists what remains. No test of `dv/tests.txt` is a known
failure.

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
| Report rate above the limit, mi_rpt alone, one collector with RPT_BURST 1 offered a report in every cycle, 100,000 requests | within 1% | 2,778 reports against 2,779.0 earned at the setting, -0.04% | make test (rpt_rate_single) |
| Report port held not ready, against the same frames with it ready | main path unchanged | identical throughput (331.7 Gb/s) and per-frame latency, 2,512 reports dropped and counted as FIFO full | make test (top_report_stall) |
| Reports below the limit | match the model, none missed or duplicated | every reason and edge, 84 reports byte for byte and in sequence | make test (top_fw_reasons, top_reports) |
| Line and branch coverage under rtl/ | at least 90% each | 94.61% of lines (1,177 of 1,244), 93.28% of branches (2,900 of 3,109), no exclusion for a false loop, over the data of 150 tests merged in a `.ci/run` of commit 7e47e1e | make test, then make coverage-report (check_coverage.py on the merged data) |
| Test plan cover points | every point hit | 296 of 296 hit, in the same run | make coverage-report |
| Mutants | 30 rows, at most two waived | 29 killed, row 15 waived as equivalent | make mutants |
| Proofs | forwarding, byte conservation, ordering, nothing lost | seven proofs pass, section Formal | make formal |
| Timing at 360 MHz, slow corner, full size | no negative slack | +23.1 ps worst over every unit and the whole top timed with the unit models (mi_dep o_dl_ready), before placement, on RTL commit 2ecda74, with every unit boundary within the 556 ps rule; after placement the full-size mi_fw has -65.9 ps on the path from the slot through the flow hash to the record address registers, while its flow-record read has +603.3 ps (missed after two attempts, known issues) | make synth, make pnr-place-full-mi_fw |
| Layout, reduced configuration | every net routed, no DRC, no negative slack at WC and BC | mi_csr (setup +67.7 ps, hold +32.9 ps) and mi_tmd (setup +383.7 ps, hold +22.5 ps) pass on RTL commit 1c0ba12 with no DRC, and the flow's synthesis of both is unchanged on the current RTL; mi_fw missed after two attempts, +247.8 ps after global routing, its detailed routing stopped twice at the 18 GB cap; mi_rx passed on earlier RTL only; mi_stage and mi_rpt (hierarchical) not run; mi_prs and mi_dep not laid out | make pnr |
| Gate-level netlist | one top-level test passes, known outputs after reset from X | On the reduced top with one unit as its netlist of `make synth-reduced` and the others as RTL, on the RTL of commit ca05109 (b24ad1b for mi_fw and mi_rpt, which changed after it), every control output is known after reset from X and every test of the unit's list passes (top_smoke_reduced and two to four reduced tests of tables, actions, flow records, reports and FIFO fill, section Place and route), for each of mi_csr, mi_rx, mi_tmd, mi_fw, mi_stage and mi_rpt; the netlist of the whole reduced top (1,527,434 cells on earlier RTL) needs about 15 GB in Icarus and has not been run, and mi_prs, mi_dep and the glue of mi_top have not run as netlists at the top level | make gate (`gate-unit-<unit>`, `gate-unit-reset-<unit>`) |

## Synthesis

`make synth` synthesizes each unit at full size with Yosys (read_slang)
onto the ASAP7 RVT cells, with the RAM wrappers on the platform's macros,
and times it with OpenROAD at 360 MHz (2,778 ps) at the slow corner. Every
figure is before placement and without wire load. The worst slack is given
after buffering of high fan-out nets for slew and capacitance only, and
also before that buffering. The one timing exception is a false path from
`i_rst_n`, because the reset is not buffered before placement. Unit ports
are timed against the port budget of the layouts, inputs arriving 556 ps
after the edge and outputs required by 556 ps, so a port path past the
budget has negative slack in its unit's own report. One stage stands for the six, which
differ only in the STAGE constant (the register page base and the stage
number that a maintenance slot is compared with). Every Yosys and OpenROAD
run is held under its own address-space cap (`SYNTH_MEM_KB_<unit>`,
`STA_MEM_KB_<unit>`), and a run that passes it fails its make rule and
leaves no netlist. Without `-j` the runs go one at a time in make order,
and with `-j2` two at a time, the longest chains of runs (mi_dep, then
mi_prs) first. Netlists depend only on the RTL, `synth.tcl` and the
libraries, and each netlist folder names the last commit of the RTL and
`synth.tcl` it was built from (`rtl_commit.txt`), marked when either had
uncommitted changes. `syn/synth/report.py` fails unless every unit and part
names the same commit and the same mark, and prints the commit above its
table.

mi_prs and mi_dep do not fit a flattened run, so they are built by parts.
Each part (`SYNTH_PARTS_<unit>`) is synthesized once as its own top, the
unit is synthesized with its parts as boxes, and the two are linked in
Yosys, which fails on a port of another width. A parse step is mapped once
for its twelve instances and a checksum tree once for its sixteen. The
parts of mi_prs are mi_prs_step and mi_prs_extract, and those of mi_dep are
mi_dep_ins, mi_dep_wb and mi_dep_csum, which holds mi_dep_csum_tree. The
written netlist keeps the hierarchy and OpenROAD times it linked.

The top is synthesized with the units as boxes. A flat link of every unit
netlist under it would hold about 5.6 million cells, about 26 GB in
OpenSTA at the 4.7 KB a cell that the mi_dep run took, so the top is timed
hierarchically instead. Each unit's timing run writes a model of its
boundary after buffering (OpenSTA's `write_timing_model`), and the mi_top
run links the glue netlist with these models, so each path across a unit
boundary is timed with the unit's own port-to-register and
register-to-port delays on both sides. A model keeps only the worst delay
of each port, so the result is pessimistic, and it leaves out clock skew,
wire delay, hold and the paths inside each unit, which the unit's own run
times. The port delays are set to zero before a model is written, so that
the top does not count them twice. `syn/synth/boundary.tcl` reports, for
every unit instance, the worst arrival at its input pins and the earliest
required time at its output pins, against the 556 ps port budget of the
layouts. It gives each figure twice, over every path and over the paths
between units and glue registers only, because a unit input fed straight
from a top-level input arrives after 556 ps by the delay of the SDC's
driving cell alone, and the unit's own run already times that path. Every
unit pin without timing is listed with its reason: no net, a constant, no
arc in the unit's model (an input the unit does not use or an output it
drives from a constant), no timed start point before it, only the reset
before it, or no check after it. `syn/synth/report.py` fails on a pin
untimed for any other reason, on a unit instance missing from the report,
and on a model pin missing at the link.

The stateful ALU (256 tiles) and flow-record (640 tiles) arrays take their
RAM ports one cycle ahead and register them per group of eight tile rows,
so no address, enable or write-data net reaches more than one group. A
group loads only for an access to its own rows. The flow-record array also
registers the word selected across its 128 tile rows, so the read takes
three cycles, and mi_fw computes the flow hash in the cycle of the slot and
starts the read there. Neither unit's latency changes, because the stateful
ALU drops one of its fetch registers. Before the input stage the two
address nets had -5,694.7 ps and -18,001.6 ps of slack before buffering.
mi_sal synthesized alone (`make build/synth/mi_sal/timing.txt`, RTL commit
ca05109) has -825.8 ps before buffering, all of it on its output port path,
whose port budget does not hold inside mi_stage (section Place and route,
full-size mi_sal). In the same way each exact-match bank computes
its row in the key cycle and registers the RAM request once per way, so no
address net reaches more than one way's 18 tiles. The bank 0 address net
had -1,503.7 ps before buffering and now has +2,479.8 ps.

The following table gives the results of one `make -j2 synth` invocation,
started from an empty build folder and run to its end in 1 hour 47
minutes, on RTL commit 2ecda74, on this machine (8 cores, 23 GB) beside two
full-size placements, gate-level runs and testbench builds. The RTL changed
once after it, in commit 7d9253b (the container select of the mi_fw hash),
so mi_fw and the whole top are not yet synthesized from the RTL of main
(known issues).
Every figure is read from the reports by `syn/synth/report.py`. Yosys
times and peaks are over the runs of a unit built by parts. The worst path
is the one after buffering, with the cells on it. The top row is the glue
of mi_top timed with the unit models, and the total counts the six stages.

| Unit | Cells | Flops | RAM macros | Area (um2) | Worst setup slack (ps) | Before buffering (ps) | Worst path | Yosys time | Yosys peak (MB) | Timing run | Timing peak (MB) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| mi_rx | 24,236 | 7,072 | none | 4,119.9 | +440.4 | +440.4 | slot register to o_slot, 2 cells | 0:16 | 188 | 0:18 | 327 |
| mi_prs, by parts | 945,587 | 90,102 | none | 117,628.2 | +441.3 | +436.2 | extract side register to o_side, 2 cells | 9:15 over 3 runs | 3,767 | 12:32 | 4,652 |
| mi_stage | 425,865 | 54,579 | 12 fakeram7_128x64, 180 fakeram7_256x32, 256 fakeregfile_128x64 | 194,341.7 | +322.4 | +335.6 | slot register to o_ecc, 6 cells | 10:24 | 1,724 | 7:37 | 2,366 |
| mi_tmd | 45,204 | 17,375 | none | 9,064.9 | +441.3 | +441.3 | o_events register to o_events, 2 cells | 0:36 | 219 | 0:50 | 416 |
| mi_fw | 136,233 | 12,590 | 640 fakeregfile_128x64 | 193,186.0 | +448.6 | +448.6 | o_collector register to o_collector, 2 cells | 2:25 | 598 | 5:37 | 1,098 |
| mi_dep, by parts | 1,490,110 | 94,779 | 34 fakeram7_128x64, 20 fakeram7_64x256 | 212,097.2 | +23.1 | +80.0 | body FIFO push data to o_dl_ready, 15 cells | 27:44 over 5 runs | 8,465 | 1:04:00 | 7,079 |
| mi_rpt | 135,841 | 23,321 | 12 fakeram7_64x256 | 37,299.7 | +447.5 | +442.9 | o_r_tlast register to o_r_tlast, 2 cells | 3:03 | 510 | 1:44 | 837 |
| mi_csr | 34,716 | 6,713 | none | 5,178.3 | +168.0 | +218.9 | scrub table register to o_maint, 10 cells | 0:38 | 287 | 0:25 | 360 |
| mi_top glue, with the unit models | 267,749 | 47,691 | 37 fakeram7_128x64, 38 fakeram7_64x256 | 108,178.2 | +419.8 | +412.9 | mi_rx ready to o_s_tready, 3 cells | 3:01 | 1,238 | 3:35 | 1,821 |
| Whole top | 5,634,866 | 627,117 | 3,469 | 1,852,802.9 | +23.1 | +80.0 | mi_dep o_dl_ready | | | | |

No unit and no path of the top has negative setup slack at 360 MHz at the
slow corner before placement. mi_dep has the least margin, on its delay
line ready, which is an exception of the boundary rule (doc/
microarchitecture.rst, section 8.2) and leaves at 532.9 ps against the
556 ps allowed. The flow-record read of mi_fw, which had +378.4 ps before
its output register on RTL commit 1c0ba12, is no longer among the worst
paths of the unit. The largest runs were the link of mi_dep (8,465 MB) and
its timing run (7,079 MB, of which about 50 minutes writing its boundary
model), and the whole invocation peaked at about 15 GB used on the machine
with the other runs.

The following table gives the worst path of each unit from an input port to
a register and to an output port, with its arrival. Inputs arrive at 556 ps
and outputs are required by 556 ps.

| Unit | Input to register (ps) | Arrival (ps) | Path | To output (ps) | Arrival (ps) | Path |
| --- | --- | --- | --- | --- | --- | --- |
| mi_rx | +1,638.6 | 1,120.1 | i_hrf_pop to the ready register, 16 cells | +440.4 | 115.6 | slot register, 2 cells |
| mi_prs | +1,151.3 | 1,606.3 | i_slot to the step 0 port flag, 27 cells | +441.3 | 114.7 | extract side register to o_side, 2 cells |
| mi_stage | +1,016.3 | 1,711.7 | i_sweep_active to a ternary-match macro, 29 cells | +322.4 | 233.6 | slot register to o_ecc, 6 cells |
| mi_tmd | +1,600.8 | 1,158.3 | i_rb_req to the register-bus answer, 19 cells | +441.3 | 114.7 | o_events register, 2 cells |
| mi_fw | +960.4 | 1,798.3 | i_slot through the hash to a record address register, 29 cells | +448.6 | 107.4 | o_collector register, 2 cells |
| mi_dep | +199.8 | 2,569.8 | i_hrf to the write-back select, 58 cells | +23.1 | 532.9 | body FIFO push data to o_dl_ready, 15 cells |
| mi_rpt | +1,098.6 | 1,660.5 | i_req to the sequence register, 27 cells | +447.5 | 108.5 | o_r_tlast register, 2 cells |
| mi_csr | +1,709.0 | 1,050.5 | i_maint_ready to the scrub index, 14 cells | +168.0 | 388.0 | scrub table register to o_maint, 10 cells |

The top run reports the unit boundaries with `syn/synth/boundary.tcl`. The
following table gives, for each unit instance, the latest arrival at its
inputs and the earliest required time at its outputs over the paths between
units and glue registers, against inputs by 556 ps and outputs free from
556 ps. The six stages are given by their worst.

| Instance | Latest input arrival (ps) | Pin | Earliest output required (ps) | Pin |
| --- | --- | --- | --- | --- |
| u_rx | 378.4 | i_hrf_pop | 1,707.3 | o_slot |
| u_prs | 167.7 | i_rb_req | 1,753.6 | o_slot |
| g_stage[0..5].u_stage | 233.5 | i_rb_req | 1,516.4 | o_slot |
| u_tmd | 178.1 | i_tx_lport | 2,043.0 | o_slot |
| u_fw | 233.2 | i_rb_req | 2,538.3 | o_report |
| u_dep | 230.5 | i_hrf_valid | 1,654.6 | o_rpt |
| u_rpt | 176.0 | i_rb_req | 2,676.7 | o_rb_rsp |
| u_csr | 220.5 | i_ecc | 1,572.3 | o_sweep_active |

No unit pin between units and glue is past the rule. Over every path,
1,552 input pins arrive after 556 ps and one output pin is required before
it, all on paths from or to a top-level port: a unit input fed straight
from a block input arrives after the SDC's input delay and driving cell,
and the input ready of mi_rx reaches the block output `o_s_tready` through
the reset gate of mi_top (required at 522.6 ps). Each unit's own run times
these paths against the port budget. Of the unit pins, 24 have no
net, 830 no arc in their unit's model (inputs a unit does not use and
outputs it drives from a constant), 292 no timed start point before them
and 133 no check after them, and none is untimed for another reason.

## Place and route

`make pnr` lays out each design of `PNR_DESIGNS` with the stock OpenROAD
flow on ASAP7, from `syn/pnr/config.mk` and `syn/pnr/constraint.sdc`, in
the reduced configuration (`MI_REDUCED`: one stage, 16 containers, 4
operations, 16 parse graph entries, six parse steps, eight header
instances, a report FIFO of four reports and small tables, listed in the
specification's configuration table) with the RAM wrappers on the
platform's macros. The 1,024-bit buses, the 256-byte header window and the
12-word insertion are the same as at full size.
The reduced top keeps the 1,024-bit data path and is far past 40,000 cells,
so the units are laid out alone. One layout routes about 60,000 cells on
this machine (8 cores, 24 GB). mi_csr, mi_rx, mi_tmd and mi_fw are laid out
whole, and mi_stage and mi_rpt around their largest parts in the flow's
hierarchical mode (described below). mi_prs (262,817 cells reduced) and
mi_dep (748,243 before its FIFO split) are not laid out on this machine,
because their 1,024-bit crossbars between the 16 containers, the header
instances and the 256-byte window keep them, and several of their
submodules alone (mi_prs_extract 84,573 cells, mi_dep_wb 164,126, mi_dep_csum
outside its trees 184,200), far past that size. No RTL is split only to fit
a layout here, so the timing of these two units rests on `make synth` at
full size. Hold is repaired to a margin of 20 ps (`HOLD_SLACK_MARGIN`), so that
routed parasitics do not turn a zero margin after clock tree synthesis
negative. `syn/pnr/check_pnr.py` passes only with every net routed, no
router DRC violation, and no negative setup or hold slack at the WC and BC
corners, and fails on a missing report or an unparsed line.

The reduced units gave the following cell counts. The project's own
synthesis of the reduced configuration (`make synth-reduced`, section
Synthesis) counted every unit and the parts it links, and the other
submodules were synthesized alone in the same way (for example `make
build/synth_reduced/mi_act/netlist.v`, or with `SYNTH_PARAMS_mi_fifo_dw`
set to the depth and width of a FIFO slice). The flow's synthesis (`make
pnr-synth-<unit>`) counted the four units under the limit before the parse
sizes were reduced and was not run again, and on five submodules it gave
between 4% and 13% more or fewer cells than the project's. mi_rx, mi_tmd,
mi_fw and mi_csr are laid out whole, and mi_stage and mi_rpt around blocks
of their largest parts. The reduced top's netlist has 1,527,434 cells, against
2,338,376 before the parse sizes were reduced.

| Unit | Cells, project's synthesis | Cells, flow's synthesis | Laid out as |
| --- | --- | --- | --- |
| mi_csr | 15,674 | 17,430 | whole |
| mi_rx | 23,306 | 22,634 | whole |
| mi_tmd | 35,230 | 40,763 | whole |
| mi_fw | 41,619 | 57,520 | whole |
| mi_prs | 262,817 | not run | not laid out (mi_prs_step 23,220 a step, mi_prs_bank 20,993, mi_prs_extract 84,573) |
| mi_stage | 122,009 | not run | blocks mi_em (42,786), mi_tcm (21,480) and mi_act_op (16,021, one layout placed four times), with mi_sal (5,128), mi_stage_regs (5,239) and mi_act outside its operations (about 8,400 cells, from its 72,507 less its four operations) in the unit around them |
| mi_dep | 748,243 before the FIFO split, not counted since | not run | not laid out (mi_dep_wb 164,126, mi_dep_csum outside its trees 184,200) |
| mi_rpt | 156,894 | not run | blocks mi_rpt_build (30,979) and the mi_fifo_dw slice of its report FIFO (33,082, one layout placed three times), whose RAM of 2,020 bits is built from flops where the unsliced FIFO had a macro (134,633 cells for mi_rpt before the split), with mi_rpt_regs (10,168) and mi_rpt_bucket (3,697, four instances) in the unit around them |
| Glue of mi_top | 144,367 | not run | not planned |

mi_stage and mi_rpt are laid out in the flow's hierarchical mode by `make
pnr-hier-mi_stage` and `make pnr-hier-mi_rpt`, which `make pnr` includes.
config.mk lists the blocks of each unit (`MI_BLOCKS_<unit>`), which take
effect with `MI_HIER=1`. The flow lays out every block first as its own
design from `syn/pnr/block.mk`, which includes config.mk and selects the
block power grid of `syn/pnr/block_pdn.tcl` (below), and writes its
abstract (a LEF view and a Liberty timing model for each corner). It then lays out the unit around
the block macros with the platform's power grid for designs with blocks.
Every block layout and the unit are checked by check_pnr.py at the end of
the run. A block is a module name, and one layout serves every instance of
it, so mi_act_op is laid out once and placed four times. A block takes the
parameters that config.mk gives under its nickname
(`MI_PARAMS_<unit>_<block>`). The report FIFO holds 1,513 bits in slices of
505, 505 and 503 bits, and one module name stands for one width only, so
the slice is laid out at 505 bits and placed three times, with the two
spare bits of the last slice's macro tied low at its input and left open at
its output. In the synthesis of the unit, `syn/pnr/blocks.tcl` retypes every
instance of a block to the block's macro and checks its ports against the
macro's. Slang's own blackboxing is not used, because it keeps the instance
parameters, which Yosys refuses on a Liberty cell and OpenROAD's netlist
reader does not parse. blocks.tcl was tried outside the flow on the
elaborated mi_stage, with the abstract that the flow wrote from the
mi_act_op floorplan, where it placed the four operations as macros, and on
the elaborated mi_rpt, with a Liberty port list of the 505-bit slice
written by hand, where it padded the last slice. Neither hierarchical
layout has been run.

The platform's power grid for blocks has M1 and M2 rails, M5 stripes and an
M4 and M5 ring, but no grid for macros, while the RAM macros have their
supply pins on M4. On the mi_em floorplan under that grid (`make
pnr-hier-block UNIT=mi_stage BLOCK=mi_em STEP=floorplan`), OpenROAD's
`check_power_grid -floorplanning` found all 50 fakeram7_128x64 of the block
unconnected on VDD and on VSS. `syn/pnr/block_pdn.tcl` therefore adds a
grid for every macro that joins its M4 pins to the M5 stripes that cross
it, as the platform's grid for whole designs does. `syn/pnr/power_check.tcl`
runs the same check on both nets after the flow's power grid step
(`POST_PDN_TCL` in block.mk), so a block floorplan stops if a placed
instance (a macro or a tap cell) is off its grid. Standard cells are not
yet placed at that step and are not checked. The five block floorplans of
the table below pass the check. mi_em is the only block with RAM macros,
and pdngen leaves 28 crossings of one macro edge without a via, where a
stripe overlaps the pins by 0.04 um. The grid of the unit around its blocks
is the platform's grid for designs with blocks, which joins macros from M5
to M6 only. That fits the block abstracts, whose supply pins are M5
stripes, but not the two fakeregfile_64x64 of mi_sal in mi_stage, whose
pins are on M4, and it has not been checked (known issues).

A block boundary lies inside its unit and is not registered, so the unit
rule below does not fit it (the result of mi_act_op leaves a register
through 912.4 ps of logic in the measurement below, and mi_em hashes a key
that mi_stage selects in the same cycle). Each block therefore has port budgets of its own in
`syn/pnr/constraint.sdc`, looked up by the nickname that the flow runs it
under (`<unit>_<block>`), with a maximum and a minimum delay on every port.
The period of each path across a block boundary, less the unit port budget
where the path also crosses a unit port, is split between the block and
the rest of the unit in proportion to the delays measured on each side,
taking the worst bit of a port on each side. A block that meets its budget
thus leaves the path met wherever the rest of the unit meets its share. A
minimum delay is the fastest arrival at an input, or the fastest path after
an output less its hold time, at the fast corner. The budgets only guide
the block layouts. The layout of the unit times every path across a block
boundary through the block abstracts, and that run is the check.

`make pnr-budgets` measures the delays before placement and prints the
rows in the SDC's format, with the delays behind each row in
`build/budget/<unit>/budget_detail.txt`. It synthesizes each unit of
`PNR_HIER_UNITS` in the reduced configuration with `syn/synth/synth.tcl`
and its blocks as boxes, which is how the flow sees them, and each block as
its own top with the parameters that config.mk gives it (the FIFO slice at
DEPTH 4 and WIDTH 505). `syn/pnr/budget.tcl` buffers each netlist as
`syn/synth/sta.tcl` does, times each block alone and writes its boundary
model (`write_timing_model`) at WC and BC, and times the unit with these
models in place under `syn/synth/constraints.sdc`, at the slow corner for
maximum and the fast corner for minimum delays. A first pass moves the unit
ports out of reach, which leaves the paths from and to registers, and a
second moves them far ahead, which leaves the paths from and to the unit
ports. A port met by both takes the larger delay. The block side of a port
is the period less the required time at an input, or the arrival at an
output, on the block's model in the unit. The one path that runs through a
block from an input to an output (mi_rpt_build `i_r_tready` to `o_ready`,
276.3 ps inside the block) therefore counts as the block side of both
ports, which split the whole path in proportion and leave the block 637 ps
for it. The timing runs took 3 min 43 s and 0.5 GB at most, after the
synthesis of the seven netlists, which was not timed.

The SDC was first filled from an earlier measurement by the method above
on the same RTL, whose script is not kept. make pnr-budgets gives the same
worst setup slack with the models in place (+329.8 ps for mi_stage and
+447.6 ps for mi_rpt at the slow corner) and the same maximum delays within
1 ps on every port of mi_rpt, but differs on mi_stage by up to 167 ps
(i_lookup of mi_em) and by up to 16 ps elsewhere, and it finds the latest
input arrival of mi_em at 960.6 ps against 933.5 ps. The cause was not
found. Each value of the SDC is now the tighter of the two measurements, the
larger maximum and the smaller minimum, which took 13 values in 12 rows
from make pnr-budgets: the maximum of o_hit and o_action of mi_em and
mi_tcm (12 to 16 ps higher), of o_dst of mi_act_op (14 ps), of
i_maint_valid of mi_em (12 ps) and of four others (1 to 3 ps), and the
minimum of i_lookup of mi_em (44 against 58 ps) and of o_dst and o_write of
mi_act_op (8 ps lower). Where
make pnr-budgets gives the block more time, the earlier value stays, most
of all on i_lookup of mi_em (1,631 against 1,464 ps), i_op and i_prog_ok of
mi_act_op (10 and 11 ps), and the minimum delays of mi_rpt (up to 18 ps).

The full-size netlists of `make synth` are flat, so they have no block pins
to measure at. The ports of the five blocks have the same names and widths
at both sizes, except `o_used` of the FIFO slice (depth 16 at full size),
which has no budget, so the budgets would apply to a full-size block by
name, but their values hold for the reduced blocks only. In the flat
full-size netlist of mi_stage, with the registers of each block told apart
by name, the worst path into or out of mi_act_op had 869.8 and 960.8 ps of
slack, against 1,292.8 and 1,550.6 ps across its ports at reduced size, so
a full-size layout would need the budgets measured again. The following
table gives, for each block, the latest arrival at an input and the
earliest required time at an output from make pnr-budgets, after the clock
edge at the slow corner, and the smallest share that a budget of the SDC
leaves the block less the block's own delay on that port.

| Block | Latest input arrival | Earliest output required | Smallest block share less own delay |
| --- | --- | --- | --- |
| mi_em | 960.6 ps (i_key, from a unit input) | 556.0 ps (o_ecc, a unit output) | 261.7 ps (o_hit) |
| mi_tcm | 570.6 ps (i_sweep_addr, from a unit input) | 556.0 ps (o_ecc, a unit output) | 250.7 ps (o_hit) |
| mi_act_op | 815.3 ps (i_op) | 2,176.0 ps (o_dst) | 244.9 ps (i_prog_ok) |
| mi_rpt_build | 381.3 ps (i_r_tready) | 2,145.1 ps (o_ready) | 570.4 ps (o_r_tvalid) |
| mi_fifo_dw, 505 bits | 1,096.9 ps (i_push_valid, from a unit input) | 1,989.1 ps (o_pop_data) | 230.3 ps (o_pop_data) |

The blocks were taken through the floorplan under the current budgets and
block grid with `make pnr-hier-block` (`UNIT`, `BLOCK`, `STEP=floorplan`
and `PNR_CORES=2`), which runs the flow's synthesis first, one at a time on
a machine shared with a full-size synthesis and a full-size layout. Slack is
the worst setup slack at WC of the flow's floorplan report, and every
floorplan passed the power check. Under the unit rule, the mi_act_op
floorplan had -145.4 ps. Under the earlier budgets, mi_em had +271.9 ps
(with the old and with the new block grid) and mi_tcm +258.9 ps, and the
other three the same slack as now.

| Block | Cells, flow's synthesis | RAM macros | Worst setup slack after floorplan | Run time (wall) | Peak memory |
| --- | --- | --- | --- | --- | --- |
| mi_em of mi_stage | 47,899 | 50 fakeram7_128x64 | +257.9 ps | 7 min 43 s | 0.54 GB |
| mi_tcm of mi_stage | 24,934 | none | +246.9 ps | 2 min 1 s | 0.43 GB |
| mi_act_op of mi_stage | 18,050 | none | +252.9 ps | 1 min 46 s | 0.47 GB |
| mi_rpt_build of mi_rpt | 33,035 | none | +402.4 ps | 2 min 21 s | 0.76 GB |
| mi_fifo_dw of mi_rpt (DEPTH 4, WIDTH 505) | 32,947 | none | +208.2 ps | 2 min 43 s | 0.75 GB |

Every port but the clock has its own minimum and maximum delay at 360 MHz,
taken from the clock arrival at one register of the unit. The partner flop
of a port is a register of a neighbouring unit on the one balanced clock
tree of mi_top, so it sees the same insertion delay within the skew of that
tree. Every boundary follows one rule, stated in doc/microarchitecture.rst:
an output is valid at most 556 ps (a fifth of the period) after the edge,
and an input reaches its first register in the remaining 2,222 ps. So
inputs arrive at most 556 ps and at least 30 ps after the edge, and
outputs must be stable 2,222 ps before the next edge and hold for 0 ps.
The mi_csr and mi_rx layouts of the results table below were made under
an earlier SDC that let outputs settle until 556 ps before the next edge,
which together with the input budget did not close a boundary between two
units. In the earlier mi_csr layout the reference register's
clock arrives at 228.5 ps at the slow corner, within the 203.3 to 235.1 ps
of its 2,942 registers (147.2 ps, within a skew of 25.2 ps, at the fast
corner). This was not measured again on the current mi_csr layout. The
skew of the top-level tree is not known until the top is laid out, so this
model is not yet checked against the top (known issues).

`make gate` takes the flow's synthesized netlist of a unit from unknown
state through reset in Icarus and requires every control output known. It
then runs the unit testbench on the netlist in Verilator and, for mi_csr,
compares the netlist with the RTL cycle by cycle under random inputs. For
the reduced top it takes the netlist of `make synth-reduced`, because the
flow's synthesis of the reduced top does not finish, does the same reset
check and runs top_smoke_reduced on the netlist against the reference model
built for the reduced sizes. The whole reduced top does not fit in memory
on this machine (known issues), so `make gate` also runs the reset check
and a list of top-level tests on the reduced top with one unit as its
netlist of `make synth-reduced` and the other units as RTL, for each unit
of `GATE_UNITS` (`gate-unit-reset-<unit>` and `gate-unit-<unit>`). Each
unit has its own list (`GATE_UNIT_TESTS_<unit>` in the Makefile), which
holds top_smoke_reduced and the reduced tests that reach the unit's
function. Every test of a list runs, and the target fails after the last
one if any failed. In Verilator the netlist takes the place of the
unit's RTL file through the wrapper `dv/gate/gate_<unit>.sv`, which delays
its outputs by 1 ps as for the unit tests, and the testbench leaves out
only its bit-flip paths into that unit (`TB_GATE_<unit>`, into the RAMs of
mi_stage and mi_fw). A test that flips bits in the RAMs of the netlist unit
is therefore not in its list. This leaves top_fw_ageing_reduced,
top_fw_scrub_frames_reduced and top_ecc_em_scrub_reduced out of the list of
mi_stage, because the first two flip a stateful register to mark the scrub
walk and the third flips exact-match ways, and top_fw_scrub_frames_reduced,
top_fw_word_errors_reduced and top_fw_word_race_reduced out of the list of
mi_fw, because they flip flow records. top_fill_reduced reads
the used count of the report FIFO inside mi_rpt, which a netlist of mi_rpt
does not have, so it is not in the list of mi_rpt. Icarus does not
read the RTL (concurrent assertions and packed array parameters), so in the
reset check the other units are the RTL as elaborated by Yosys (read_slang
and proc, with no optimization or mapping). Its multiplexers are
conditional operators, which give an unknown result for an unknown select
where the inputs differ, while an if statement of the RTL would take its
else branch. The Verilator runs take their flops from
`dv/gate/gate_cells.sv`, because Verilator compiles the table primitive of
the platform's flops into a level-sensitive blocking assignment, with which
one flop could take the new value of another at the same edge.

The layouts of `make pnr` gave the following results. Slack is after
detailed routing at each corner. Run time is summed over the flow steps by
check_pnr.py, and peak memory is that of the largest step. The mi_csr and
mi_tmd rows are of RTL commit 1c0ba12 under the current SDC. The flow's
synthesis of both (`make pnr-synth-mi_csr`, `make pnr-synth-mi_tmd`) on the
current RTL (commit b24ad1b, which has every RTL change since) writes the
same netlist as the one laid out, line for line once the source paths in
its attributes are removed, so these layouts stand for the current RTL. They were laid out with 3 and 4 cores beside the full-size
synthesis. Each was run to global routing first and held there, and its
detailed routing was started once the memory it needs was free, which
check_pnr.py counts once. The mi_rx row is of RTL from before the register
bus and the maintenance ready were registered, under the earlier SDC of
the port-delay paragraph above, so it does not stand for the current RTL.

| Design | RTL | Cells, synthesized and placed | Area (um2) | Setup WC (ps) | Setup BC (ps) | Hold WC (ps) | Hold BC (ps) | Router DRC | Unrouted nets | Run time | Peak memory | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| mi_csr, reduced | 1c0ba12 | 17,590 and 18,428 | 2,620.5 | +67.7 | +314.8 | +43.7 | +32.9 | 0 | 0 | 18.8 min | 6.6 GB (detailed routing, 4 threads) | Pass |
| mi_tmd, reduced | 1c0ba12 | 40,187 and 40,606 | 6,632.5 | +383.7 | +470.4 | +23.2 | +22.5 | 0 | 0 | 56.9 min | 14.1 GB (detailed routing, 4 threads) | Pass |
| mi_fw, reduced | 1c0ba12 | 50,164 synthesized | not read | +247.8 after global routing | not reached | not reached | not reached | not reached | not reached | 18 min to global routing, then 10 and 20 min of detailed routing | 17.2 GB (detailed routing, 4 threads) | Missed: detailed routing stopped at the 18 GB cap twice (6 and 4 threads) |
| mi_rx, reduced | earlier | 22,634 and 27,568 | 4,603 | +978.3 | not kept | +16.1 | not kept | 0 | 0 | 162.5 min | 14.1 GB (detailed routing, 3 threads) | Pass on earlier RTL and SDC, not run on 1c0ba12 |

The full-size mi_fw is taken through the flow's floorplan and placement only
(`make pnr-place-full-mi_fw`), so that the flow-record read is timed with
the wire delay across its 640 fakeregfile_128x64 tiles. The tiles are
placed by `syn/pnr/macro_grid.tcl`, which the flow runs as its macro
placement script, because the automatic macro placer had not placed them
after an hour. The script takes the macros in name order and fills two
banks of 20 columns by 16 rows at the left and right core edges, so that
each group of eight tile rows lies in two grid rows of one bank. Each pair
of columns faces a 10 um channel with its pin edges. The record logic is
placed in the 61 um between the banks, so no tile is farther from it than
one bank width (303 um) and half the bank height (300 um). The die is 672 x
608 um (49.1% utilization, `config.mk`). Global placement is timing driven
but not routability driven, because the unit is placed only to be timed.
With both, it took 48.5 minutes, most of them in 32 routability
iterations, and that run was stopped before it wrote its result.
`syn/pnr/place_timing.tcl` reports the setup paths at WC with parasitics
estimated from the placement, and the worst paths through the row register
of the read select (rd_row_r in mi_ram_tiles) and through the tile outputs.
Wire delay is the sum of the interconnect delays on a path, and it leaves
out the delay that wire load adds to the cells.

On RTL commit 1c0ba12 the read selected across the 128 tile rows, decoded
and compared in one cycle, and it failed by 690.4 ps after detailed
placement (the select reached the first multiplexer gate after 962 to
996 ps through seven buffers). The read now registers the word after the
row select (OUTPUT_STAGE, section Synthesis) and mi_fw starts it in the
cycle of the slot, so the flow hash, the record index and the select of
the input-stage group now share that cycle. Two RTL commits were placed,
each with `make pnr-place-full-mi_fw` run end to end from an empty folder
on the machine shared with `make synth` and other builds. On ca05109 the
read passes, but the path from `i_slot` through the container select, the
CRC and the group select to a record address register fails, its container
select a chain of about twenty gates. On 7d9253b the container select is
one indexed multiplexer per word, and the same path fails by 65.9 ps. Its
34 cells, 11 of them buffers, are the input buffers (556 to 1,023 ps), the container select and CRC (to 2,165 ps), and the
group select and the load enable of the address registers (to 2,824 ps).

| RTL commit | Flow's synthesis (cells) | Stage | Worst setup slack (ps) | Total negative slack (ps) | Read from the row register (ps) | Read from a tile output (ps) | Run time, peak |
| --- | --- | --- | --- | --- | --- | --- | --- |
| 1c0ba12 | 160,932 | after global placement | -689.9 | -22,033.9 | -689.9 | -104.8 | |
| 1c0ba12 | | after detailed placement | -690.4 | -21,076.5 | -690.4 | -90.8 | 44:38 from floorplan, 3.5 GB |
| ca05109 | 172,715 | after global placement | -335.4 | -73,466.3 | +572.9 | +1,376.8 | |
| ca05109 | | after detailed placement | -330.8 | -71,395.6 | +575.4 (22 cells, 15% wire) | +1,397.2 (14 cells) | 1:23:15, 3.5 GB |
| 7d9253b | 189,149 | after global placement | -74.7 | -7,257.9 | +580.7 | +1,319.2 | |
| 7d9253b | | after detailed placement | -65.9 | -5,973.0 | +603.3 (20 cells, 17% wire) | +1,342.8 (14 cells) | 1:05:42, 3.6 GB |

The run of 7d9253b took 4:24 for the flow's synthesis, 3:00 for the
floorplan, 4:24 for global placement without I/O, 27:59 for global
placement, 10:18 for resizing and 10:52 for detailed placement, with the
peak (3.6 GB) in detailed placement.

The full-size mi_sal is placed in the same way (`make
pnr-place-full-mi_sal`), so that the read of its register array is timed
with the wire delay across its 256 fakeregfile_128x64 tiles. Its row select
spans the same 128 tile rows as the flow-record read, and the SECDED decode
follows the row multiplexer in the same cycle, ending at the first fetch
register (fetch_r), but no compare follows. The tiles fill two banks of 16
columns by 8 rows (241.8 x 298.2 um each), so that each input-stage group
of eight tile rows lies in one grid row, with 40.3 um for the logic between
the banks. The die is 528 x 306 um (50% utilization after detailed
placement, `config.mk`). mi_sal is placed alone under the unit port budgets
of `constraint.sdc`, although its ports face unregistered logic of
mi_stage, so its worst path is the ALU result to `o_out`, which exists only
in this run. The result leaves at about 1,270 ps against the 556 ps budget,
while in the flat mi_stage of `make synth` it reaches the write-back
register with positive slack before placement. place_timing.tcl therefore
also reports the worst path between two flops. The target was run end to
end on RTL commit ca05109 with `PNR_CORES=2`, on the machine shared with a
full-size synthesis. The flow's
synthesis gave 32,233 cells. The first global placement (without I/O)
stopped at its limit of 5,000 iterations with an overflow of about 0.55
instead of converging, which mi_fw did not show. The timing-driven global
placement after it converged.

The placement steps gave the following run times and peaks. The whole
target took 28:20 and peaked at 1.17 GB resident (`/usr/bin/time -v`).

| Step | Run time | Peak memory |
| --- | --- | --- |
| Synthesis | 0:46 | 0.4 GB |
| Floorplan | 0:56 | 0.5 GB |
| Macro placement (`macro_grid.tcl`) | 0:05 | 0.4 GB |
| Tap cells and power grid | 0:16 | 0.5 GB |
| Global placement without I/O, I/O placement | 18:38 | 0.6 GB |
| Global placement | 4:06 | 1.0 GB |
| Resizing | 0:53 | 0.8 GB |
| Detailed placement | 1:16 | 1.1 GB |

The timing of mi_sal at WC is given in the following table. The figures
after the floorplan are from place_timing.tcl run on the floorplan result
by hand, before any cell is placed, so they carry no wire delay. The worst
path between flops is the read from the row register in both placements.

| Stage | Worst setup slack, with the port paths (ps) | Total negative slack (ps) | Read path from the row register | Read path from a tile output | Worst path between flops |
| --- | --- | --- | --- | --- | --- |
| After floorplan | -449.9 | -12,834.8 | +1,507.1 ps, 27 cells, 1,262.2 ps arrival | +1,637.7 ps, 22 cells | +1,442.7 ps (execute register through the ALU to a write-data register of the RAM input stage) |
| After global placement | -719.6 | -26,971.6 | +412.6 ps, 28 cells, 224.7 ps of wire in a 2,338.6 ps arrival (10%) | +910.8 ps, 24 cells, 89.8 ps of wire (5%) | the read from the row register |
| After detailed placement | -718.3 | -26,969.2 | +416.4 ps, 29 cells, 250.9 ps of wire in a 2,334.7 ps arrival (11%) | +917.0 ps, 24 cells, 97.4 ps of wire (5%) | the read from the row register |

The register read therefore meets the clock once placed, with 416.4 ps to
spare after detailed placement. The row select reaches the first
multiplexer gate 759.6 ps after the clock edge through an inverter and five
buffers (848.2 ps through six buffers after global placement), against 962
to 996 ps in the mi_fw placement above. The select drives the multiplexers
of 72 code bits from two tile columns, where that of mi_fw drives five,
which is the likely reason. Every negative slack of the run ends at an
output port. After detailed placement the worst path from an input port to
a flop has +900.2 ps (a write-data register of the input stage), the worst
path to a tile input +2,032.5 ps, and no path runs from an input port
straight to an output port (these three from OpenSTA on the placed result
by hand). As for mi_fw, the flow's timing repair after placement and clock
tree synthesis was not run.

The gate-level checks gave the following results. The mi_csr and mi_tmd
checks ran on the netlists of the layouts above (RTL commit 1c0ba12).

| Netlist | Check | Result | Make target |
| --- | --- | --- | --- |
| mi_csr | Control outputs after reset from unknown state | Known from the first reset edge | make gate (gate-reset-mi_csr) |
| mi_csr | csr_directed_reduced | Passes | make gate (gate-test-mi_csr) |
| mi_csr | Outputs against the RTL over 199,976 cycles of random inputs (seed 11), with 29,758 register-bus requests and 551 maintenance slots | Equal in every cycle | make gate (gate-compare-mi_csr) |
| mi_tmd | Control outputs after reset from unknown state | Known from the first reset edge | make gate (gate-reset-mi_tmd) |
| mi_tmd | tmd_all_reduced | Passes | make gate (gate-test-mi_tmd) |
| mi_top, reduced (1,527,434 cells from `make synth-reduced`, RTL before commit ca05109) | Reset from unknown state, top_smoke_reduced | Not run on this netlist. On the earlier netlist of 2,338,376 cells both failed at the 4.5 GB cap (`GATE_TOP_MEM_KB`), Icarus in its compile and Verilator in its first read of the netlist. From the unit netlists Icarus needs about 15 GB for the current netlist. | make gate (gate-reset-mi_top, gate-test-mi_top) |
| mi_top, reduced, with one unit of `GATE_UNITS` as its netlist and the others as RTL | Control outputs after reset from unknown state | Known from the first reset edge, for each unit in the next table | make gate (`gate-unit-reset-<unit>`) |
| mi_top, reduced, with one unit of `GATE_UNITS` as its netlist and the others as RTL | Tests of the unit's list (`GATE_UNIT_TESTS_<unit>`) | Every test passes, for each unit (second table below) | make gate (`gate-unit-<unit>`) |

The one-unit checks gave the following figures, on the RTL of commit
ca05109, on a machine shared with a full-size synthesis, a layout and other
builds. Cells are counted by `make synth-reduced`, whose netlists the
checks take. The counts of the layout table are of the flow's own
synthesis and differ from these. Time and
peak memory were measured with `/usr/bin/time -v` by the make rules, and
the peak is that of the largest process. The netlist of mi_csr was
synthesized by `make gate-unit-mi_csr` itself, and those of the other
units by the same rule (`build/synth_reduced/<unit>/netlist.v`) run ahead,
beside the mi_csr checks. The Verilator build (`build.time`) is compiled
with 2 jobs. The reset check takes the Yosys elaboration of the rest of the
top (`elab.time`), the Icarus compile (`compile.time`) and the run
(`run.time`). Every step stayed under the 4.5 GB cap (`GATE_TOP_MEM_KB`).
The twelve targets ran one after another in 88 minutes. mi_fw and mi_rpt
changed after ca05109 (the hash select and the token bucket), so their four
targets ran again, one after another, on RTL commit b24ad1b, which has
every RTL change since, and passed every test of their lists. Their rows
give that run, and the test table below gives the run on ca05109. The synthesis and
build columns are of `make gate-unit-<unit>` and the reset check of `make
gate-unit-reset-<unit>`.

| Unit as netlist | Cells | Netlist synthesis | Verilator build | Reset check: elaboration, compile, run | Control outputs after reset |
| --- | --- | --- | --- | --- | --- |
| mi_csr | 15,885 | 10 s, 0.14 GB | 84 s, 1.08 GB | 26 s, 1.30 GB; 6.5 min, 0.91 GB; 9 s, 0.26 GB | Known from the first reset edge |
| mi_rx | 23,287 | 10 s, 0.18 GB | 86 s, 1.13 GB | 24 s, 1.25 GB; 6.4 min, 0.98 GB; 11 s, 0.29 GB | Known from the first reset edge |
| mi_tmd | 35,230 | 16 s, 0.20 GB | 2.0 min, 1.05 GB | 26 s, 1.25 GB; 7.6 min, 1.10 GB; 12 s, 0.33 GB | Known from the first reset edge |
| mi_fw (b24ad1b) | 47,647 | 28 s, 0.24 GB | 2.9 min, 1.21 GB | 20 s, 1.28 GB; 7.2 min, 1.26 GB; 11 s, 0.39 GB | Known from the first reset edge |
| mi_stage | 121,944 | 1.9 min, 0.56 GB | 4.8 min, 2.38 GB | 16 s, 1.10 GB; 5.1 min, 1.86 GB; 20 s, 0.63 GB | Known from the first reset edge |
| mi_rpt (b24ad1b) | 157,883 | 2.0 min, 0.59 GB | 14.4 min, 3.11 GB | 20 s, 1.23 GB; 8.0 min, 2.32 GB; 23 s, 0.78 GB | Known from the first reset edge |

The tests of each list gave the following results in `make
gate-unit-<unit>`, on the builds above, with the frames and reports that
the testbench checked against the reference model. Each time and peak is
that of the test alone (`<test>.time`).

| Unit as netlist | Test | Run time, peak memory | Frames and reports checked | Result |
| --- | --- | --- | --- | --- |
| mi_csr | top_smoke_reduced | 35 s, 0.18 GB | 40 and 0 | Passes |
| mi_csr | top_stage_map_reduced | 39 s, 0.15 GB | 0 and 0 | Passes |
| mi_csr | top_fw_scrub_frames_reduced | 49 s, 0.18 GB | 896 and 224 | Passes |
| mi_csr | top_ecc_em_scrub_reduced | 2.7 min, 0.18 GB | 39 and 0 | Passes |
| mi_rx | top_smoke_reduced | 36 s, 0.18 GB | 40 and 0 | Passes |
| mi_rx | top_fw_ageing_reduced | 56 s, 0.18 GB | 14 and 13 | Passes |
| mi_rx | top_fill_reduced | 48 s, 0.18 GB | 161 and 8 | Passes |
| mi_tmd | top_smoke_reduced | 31 s, 0.18 GB | 40 and 0 | Passes |
| mi_tmd | top_fw_ageing_reduced | 53 s, 0.18 GB | 14 and 13 | Passes |
| mi_tmd | top_fw_scrub_frames_reduced | 45 s, 0.18 GB | 896 and 224 | Passes |
| mi_tmd | top_fw_word_errors_reduced | 78 s, 0.18 GB | 25 and 25 | Passes |
| mi_fw | top_smoke_reduced | 29 s, 0.18 GB | 40 and 0 | Passes |
| mi_fw | top_fw_ageing_reduced | 47 s, 0.18 GB | 14 and 13 | Passes |
| mi_fw | top_fill_reduced | 40 s, 0.18 GB | 161 and 8 | Passes |
| mi_stage | top_smoke_reduced | 26 s, 0.18 GB | 40 and 0 | Passes |
| mi_stage | top_stage_map_reduced | 30 s, 0.15 GB | 0 and 0 | Passes |
| mi_stage | top_fw_word_errors_reduced | 66 s, 0.18 GB | 25 and 25 | Passes |
| mi_stage | top_fw_word_race_reduced | 81 s, 0.18 GB | 29 and 29 | Passes |
| mi_stage | top_fill_reduced | 34 s, 0.18 GB | 161 and 8 | Passes |
| mi_rpt | top_smoke_reduced | 32 s, 0.19 GB | 40 and 0 | Passes |
| mi_rpt | top_fw_ageing_reduced | 53 s, 0.19 GB | 14 and 13 | Passes |
| mi_rpt | top_fw_scrub_frames_reduced | 47 s, 0.19 GB | 896 and 224 | Passes |
| mi_rpt | top_fw_word_errors_reduced | 87 s, 0.19 GB | 25 and 25 | Passes |
| mi_rpt | top_fw_word_race_reduced | 1.7 min, 0.19 GB | 29 and 29 | Passes |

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
| make pnr, whole units | mi_csr and mi_tmd pass on RTL commit 1c0ba12, and the flow's synthesis of both writes the same netlist on the current RTL (section Place and route). The mi_fw RTL has changed since its attempts. mi_fw (50,164 cells after the flow's synthesis, five fakeregfile_64x64) misses after two attempts on that RTL: its best figures are +247.8 ps setup at WC after global routing, reached in 18 minutes. Its detailed routing stopped with "out of memory" at the 18 GB address-space cap (`PNR_MEMORY_mi_fw`) both times, with 6 threads after 10 minutes (17.1 GB resident, 70% of the first iteration) and with 4 threads after 20 minutes (17.2 GB resident, 90% of the first iteration, 12,649 violations left at 80%), so it needs a machine with more memory or a router run with fewer threads for longer than a session here. mi_rx passed on earlier RTL under the earlier SDC and has not been laid out on 1c0ba12. It needs a die at 20% utilization for its 5,928 pins (`config.mk`), and its detailed routing needed 14.1 GB resident with 3 threads, so the Makefile gives it 18 GB (`PNR_MEMORY_mi_rx`). |
| make pnr, mi_prs and mi_dep | Not laid out on this machine. At the reduced size mi_prs has 262,817 cells and mi_dep about 750,000, and submodules of each alone (mi_prs_extract 84,573, mi_dep_wb 164,126, mi_dep_csum outside its trees 184,200) are past the 60,000 cells that one layout routes here in 18 GB, because they are byte selects and compares across the 1,024-bit path, the 16 containers and the 256-byte window. No RTL is split only to fit a layout, so their timing rests on `make synth` at full size, before placement. |
| make pnr, hierarchical layouts | `make pnr-hier-mi_stage` and `make pnr-hier-mi_rpt` have not been run. Only the floorplans of the five blocks were run (section Place and route), each with positive setup slack under its own port budget. The block budgets are measured before placement on the project's synthesis of the reduced units (`make pnr-budgets`), not the flow's, so wire delay on either side of a boundary is not in them, and the smallest margin that a budget leaves a block over its own delay is 230.3 ps (mi_fifo_dw `o_pop_data`). make pnr-budgets and the earlier measurement that first filled the SDC differ by up to 167 ps on mi_stage for reasons not found, and the SDC keeps the tighter value of each, so its rows are not all what make pnr-budgets prints. The minimum delays at both ends of a block boundary count on the other end keeping its measured fast-corner minimum, so hold across a block boundary rests on the unit run. The budgets must be measured again when a block or the logic around it changes. The grid of the unit is the platform's grid for designs with blocks, which joins macros from M5 to M6 only, while the power pins of the two fakeregfile_64x64 of mi_sal in mi_stage are on M4, so they are likely unpowered in the unit layout, and the unit's grid has not been checked. The check of the block grids (`syn/pnr/power_check.tcl`) runs before placement and covers macros and tap cells, not standard cells. Block pins are placed by each block's own floorplan without the unit's placement. The unit's synthesis needs the block abstracts, so the blocks run first, and a block changed alone must be laid out again before its unit. blocks.tcl compares each instance with its macro by ports only, so an instance that differs from the block layout in a parameter that leaves the ports alone (STAGE of mi_em and mi_tcm, or a report FIFO depth of 6 in place of 4) would not be caught. Both units take the defaults of these parameters, and the slice parameters in config.mk are typed from the package, not derived from it. The cell count of each unit outside its blocks has not been measured. |
| make gate, reduced top | The netlist of the whole reduced top from `make synth-reduced` had 1,527,434 cells on the RTL before commit ca05109 and has not been synthesized since, and the reset check and top_smoke_reduced (gate-reset-mi_top, gate-test-mi_top) have not run on it, because it does not fit in memory. From the unit netlists, Icarus needs about 10 KB a cell (about 15 GB for this top) and Verilator about 17 KB a cell (about 26 GB), and the machine has 24 GB, shared with a full-size synthesis of up to 15 GB and a layout. On the earlier netlist of 2,338,376 cells both failed at the 4.5 GB cap (`GATE_TOP_MEM_KB`) before simulating a cycle. In their place the reset check and the unit's own test list pass on the reduced top with one unit at a time as its netlist (mi_csr, mi_rx, mi_tmd, mi_fw, mi_stage and mi_rpt, `gate-unit-reset-<unit>` and `gate-unit-<unit>`). mi_prs and mi_dep are built by parts, whose netlists hold modules of the same names as the RTL, so they are not offered by these targets, and they and the glue of mi_top have not run as netlists at the top level. In the reset check the other units are the RTL as elaborated by Yosys, not their netlists. |
| make gate, one-unit test scope | The list of a unit (`GATE_UNIT_TESTS_<unit>`) leaves out every reduced test that flips bits in the RAMs of that unit, so what only those tests reach has not run on its netlist. With mi_stage as the netlist, the tests load the ternary entries, action programs and stage default of the flow-watch program, but no exact-match entry and no stateful register program, so exact-match hits, cuckoo moves and the stateful ALU have not run on it (top_ecc_em_scrub_reduced loads exact-match entries but flips two of their ways). With mi_fw as the netlist, the records raise new and refresh reports (top_fw_ageing_reduced) and the reports of top_fill_reduced, but their SECDED correction, their scrub, and the bucket, eviction and hysteresis reasons have not run on it. With mi_rpt as the netlist, no report is dropped, because only top_fill_reduced fills the report FIFO and only the full-size top_report_rate exceeds the token rate. Run by hand on the builds of `gate-unit-mi_stage` and `gate-unit-mi_fw`, not by `make gate`, top_fw_ageing_reduced failed with mi_stage as the netlist and top_fw_scrub_frames_reduced with mi_fw, each on its refused bit flip and the errors that follow from it (the walk not seen at the flow records, and ECC logs and status that the model expects set), while every frame and report matched the model (14 and 13, and 7,744 and 1,944). |
| make synth, OpenSTA start on wide ports | OpenSTA seeds one input-delay arrival per port bit, and its tag set hashes them into one bucket, so the start grows with the square of the port count (297 s for the 22,780 port bits of mi_prs_step, 10 s without input delays). A unit's ports are timed as they are, so the fix belongs in OpenSTA. |
| make pnr-place-full-mi_fw, hash to record address | Missed after two attempts. Placed at full size (`make pnr-place-full-mi_fw`, section Place and route), the flow-record read now passes (+603.3 ps from the row register after detailed placement, against -690.4 ps on RTL commit 1c0ba12), but starting the read in the cycle of the slot puts the flow hash, the record index and the group select of the RAM input stage in one cycle. The best figure, on RTL commit 7d9253b, is -65.9 ps at WC after detailed placement (total -5,973.0 ps): `i_slot` through the input buffers (to 1,023 ps), the container select and the CRC (to 2,165 ps) and the group select with the load enable to a record address register of the input stage (2,823.6 ps arrival, 34 cells). The first attempt (ca05109, container select as a chain of compares) had -330.8 ps. The flow's timing repair after placement was not run. Registering the record index before the group select, or loading the group address registers without an enable, are the changes left. |
| make synth, RTL of main | The synthesis table is of RTL commit 2ecda74. Commit 7d9253b changed the container select of the mi_fw hash after that run, so mi_fw and the whole top have not been through `make synth` from the RTL of main. Its flow's synthesis and placement are those of the row above. |
| make synth, figures before placement | Every figure of the synthesis table is before placement and without wire load. |
| Port delay model | Port delays are taken from one register's clock arrival. In the mi_csr layout that register is within the 31.8 ps skew of the unit's own tree. The skew of the top-level tree is not known, so hold across unit boundaries under this model is not proven. With ideal port clocks instead, mi_csr missed hold at clock tree synthesis (-74.7 ps after 3,914 buffers). |
| Full-size walk tests | top_fw_ageing and top_fw_scrub_frames at full size take about 19 CPU minutes each, because the walk reaches the flow records only after 2,073,600 cycles at the shortest SCRUB_INTERVAL, so they run by name outside `make test` and are not counted by make coverage. Their reduced versions (top_fw_ageing_reduced, top_fw_scrub_frames_reduced) run in `make test`. Both were last run by name on the current testbench and model (`build/tb/Vtb +TEST=fw_ageing +SEED=803 +verilator+seed+803`, and `fw_scrub_frames` with 804) and pass, in 1,142 and 1,134 CPU seconds. |
| Refusal of a table command during a bank switch | The specification accepts a table command written while a parse bank switch is pending, because the two change different state, and top_refuse checks that. Only BANK_SWITCH and bank writes are refused during a switch. |
| Error injection at the top level | top_ecc_race and top_ecc_race_tables flip words of every table type in and after the cycle in which a table write stores them, with frame and indirect reads after each flip. top_fw_word_errors_reduced flips the other records of a flow-watched frame's word, and its own, while no frame or command is in flight, and meets two of these sets with an indirect read of one record before its frame. top_fw_word_race_reduced flips another record of the word in and after the cycle in which a frame or a table write stores it. The specification does not give the cycle in which a frame or a table write reads a flow-record word, so the tests find the store cycle from the RAM word, and no test places a flip in the read cycle or between it and the store cycle. The mi_fw unit testbench places its flips only where no access of the word is in flight. |
| First cycles of a pending command | A read sees STATUS.switch_pending and TBL_STATUS.busy from 2 cycles after the command, but a write is performed no earlier than 7 cycles after the write before it (specification, access rules), so no write can meet the bit in cycles 2 to 6. top_refuse meets each command with writes at 7 and in the last pending cycle, and its reads only check that the bit is high from cycle 2. The mi_csr unit testbench compares `o_switch_pending` with its model in every cycle, and its accesses pass the same slave, so no testbench performs a write in those cycles. |
| Register-bus request net | mi_top registers the request once for every unit, because Yosys merges identical copies of the register, so the request still reaches every unit of the die from one flop. Copies placed near each unit would need enables of their own. |
| Exact-match errors at the top level | top_ecc_em_row flips two ways of a bank 0 row at full size, and top_ecc_em_scrub_reduced two ways of a bank 1 row on the reduced build, where the scrub walk meets them between lookups of the row. No full-size test puts the walk on a row with two bad ways, because at full size the walk comes back to a row only after 2,335,744 cycles at the shortest interval. The reduced test takes the order of the ways in the walk from the specification (section 11) and fails if ECC_ADDR or ECC_INFO disagrees, so the order is checked for bank 1 of the reduced build only. |
| Reduced build coverage | The reduced parse program takes five of the six parse steps, so only the VLAN-tag program of top_smoke_reduced reaches the sixth step and the step limit. top_fill_reduced fills the report FIFO, the delay line and the header-result FIFO, which the model does not hold (it compares their sizes with the RTL package only), so the test checks the drop counters, `o_s_tready` and the order of the reports that leave, and reads the used counts of the delay line and the header-result FIFO once the input is held off. A full header-result FIFO is seen only through the FIFO's used count, because DL_BEATS equals HRF_DEPTH in this configuration. The narrower header instance field is checked by reading it back, not by its effect on the header-valid metadata. unit_dep_reduced compiles the model at full size. |
| Reports held behind the report FIFO | The specification gives the reports held behind the report FIFO (section 9.2), and top_fill_reduced requires the first drop after exactly RPT_FIFO_DEPTH + 4 placed reports when either of the first two reports has two beats, or + 5 when both have one. Its reports all have two beats, so the five-report case is not run at the top level, and the full-size figure (20) is not run there either, because the test raises 16 reports. The mi_rpt unit test rpt_drops runs both cases at full size, with the first drop after 21 reports of 118 bytes and after 20 reports of 129 and of 234 bytes. |
| Input hold-off with the output held | The specification gives the rule for `o_s_tready` against the delay line and the header-result FIFO exactly, but only upper bounds (45 beats, 11 header results) for what the deparser takes ahead of a held output (section 3.5), so the cycle in which `o_s_tready` falls cannot be predicted from the ports alone. top_fill_reduced checks the bounds and, once the input is held off, the delay line's used count (DL_BEATS - 1 inside a frame, DL_BEATS between frames) or a full header-result FIFO. In its three phases the input took 24 and 28 beats beyond DL_BEATS and 11 frames beyond HRF_DEPTH (top_fill_reduced, run by name through `dv/run_tests.py --only`). |
| Reset test stimulus | The last reset of top_reset_mid_report waits, for up to 96 cycles, for an open table command when no earlier reset met one, because register writes now take longer and two random resets no longer always met one. The check that every kind of activity met a reset is unchanged. |
| Window FIFO at full size | The bit slices of the window FIFO of mi_dep fall below the 4,096-bit macro threshold at both sizes, so its RAM is built from flops. The behaviour is the same, and the area and flop counts of the full-size design have not been measured since. |
| Sweep with maintenance | top_sweep_maint sends its table writes to stages that no frame uses, so it tests throughput with maintenance slots, not ordering. The output is the bottleneck, so the input cycles that maintenance takes do not show in its figure. |
| Proof scope | The credit proof covers mi_rx and the three FIFOs of mi_top with a 40-cycle delay line in place of the header path, in the reduced configuration only, and takes that path as fixed-length and drop-free. The flow-record proof covers mi_fw_rec at 8 records of 11 bits on an error-free array. The hash, buckets and output register of mi_fw are covered by simulation only. |
| Unit references | The unit testbenches of mi_rx, mi_prs, mi_tmd, mi_csr, mi_em and mi_sal check against references written by the same engineer as the unit. The top-level tests and the deparser, stage, flow watch and report generator tests use the C reference model. The mi_rpt testbench also keeps its own report reference, which agrees with the model on every report of its tests. The mi_fw testbench also keeps its own reference as a second check, which agrees with the model on every slot of its ten tests. |
| Long scrub slots | A three-cycle scrub slot holds the input ready low for two to four cycles. |
| Waived mutant | Row 15 of the mutant table survives its tests and is waived as equivalent, with the bounded proof named in the table. |
| Model frame size | The reference model takes frames of at most 10,240 bytes. |
| Receive slot width | mi_rx still carries the maintenance request beside the header window in its own slot. |
| Elaboration time | Yosys's `check` pass still takes 148 of the 236 CPU seconds of the behavioural read in `make elab-rtl`. `mi_prs_bank` accounts for 4 seconds of it when read alone, and the modules that take the rest have not been found. |
| Hysteresis placement check | top_race_hyst finds where each table write fell among the frames from the reports, with a margin of eight frames on the output timing, so the placement it finds is not exact. |
| CI time on other machines | The 2-core run took 73.3 minutes, under its 90-minute aim, with both cores busy throughout. The same commit took 87.9 CPU minutes on one 8-core machine and 140.2 on another, so on a machine much slower than the one measured the 2-core run can near the limit. |
