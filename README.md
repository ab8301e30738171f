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
each step is unrolled.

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

The following figures are from one `.ci/run` on a clean clone, on an
8-core machine with 24 GB that also ran a layout and a synthesis, so its
load stayed between 7 and 33. Wall times on an idle machine are shorter,
and the CPU times carry over to another machine. `.ci/run` reserves memory
for each check from the peak figures measured one check at a time
(elaboration 6 GB, the top-level testbench build 1.6 GB to verilate and
about 1 GB a compile job).

| Check | Make target | Minutes | CPU minutes |
| --- | --- | --- | --- |
| Lint, four linters at once | lint | 4.6 | 2.6 |
| Tests, the 135 of `dv/tests.txt` | test | 27.7 | 119.4 |
| Coverage check | coverage-report | 0.1 | 0.1 |
| Elaboration, both builds | elab | 31.2 | 15.9 |
| Proofs | formal | 18.0 | 16.1 |
| Mutants, 30 rows | mutants | 15.7 | 35.8 |
| Whole run | .ci/run | 43.4 | 189.9 |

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

This is release 1.0. Every feature of the specification is in the RTL
and runs at the top level, and every target measured by simulation is met.
The release misses the following, each listed under Known issues: the
layout passes for mi_csr only, the synthesis of mi_dep and mi_prs did not
finish, CI takes longer than its aim, and top_race_hyst fails undiagnosed.

The following table gives each target of the specification, the figure
measured and the make target that measured it. Simulation figures are from
the top-level tests named in parentheses, on the full-size design with six
stages.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Latency, first beat in to first beat out, isolated frames | at most 96 cycles | 92 to 93 cycles | make test (top_latency) |
| Latency spread across three programs | at most 2 cycles | 0 cycles | make test (top_latency_programs) |
| Throughput with 12-word insertion, 60 to 300 bytes | at least 200 Gb/s | 311.3 Gb/s | make test (top_sweep) |
| Throughput with 12-word insertion, 2,000 frames of random length from 60 to 9,216 bytes | at least 200 Gb/s | 365.2 Gb/s, no frame lost | make test (top_throughput_random) |
| Throughput, stream paced to the output rate | at least 200 Gb/s | 241.9 Gb/s, latency 92 cycles | make test (top_latency) |
| Overdriven stream (measured apart) | none | latency up to 131 cycles | make test (top_latency) |
| Reset sweep | 16,384 cycles | 16,385 cycles to ready | make test (top_reset_mid) |
| Report rate above the limit, 100,000 frames each raising a report | within 1% | 15,007 reports against 15,007.9 earned at the setting, -0.006% | make test (top_report_rate) |
| Report port held not ready, against the same frames with it ready | main path unchanged | identical throughput (331.7 Gb/s) and per-frame latency, 2,512 reports dropped and counted as FIFO full | make test (top_report_stall) |
| Reports below the limit | match the model, none missed or duplicated | every reason and edge, 84 reports byte for byte and in sequence | make test (top_fw_reasons, top_reports) |
| Line and branch coverage under rtl/ | at least 90% each | 94.37% of lines (1,073 of 1,137), 94.79% of branches (2,586 of 2,728), over the 133 tests that passed | make coverage |
| Test plan cover points | every point hit | 210 of 210 hit | make coverage |
| Mutants | 30 rows, at most two waived | 29 killed, row 15 waived as equivalent | make mutants |
| Proofs | forwarding, byte conservation, ordering, nothing lost | seven proofs pass, section Formal | make formal |
| Timing at 360 MHz, slow corner, full size | no negative slack | +378.4 ps worst over the timed units before placement, mi_dep and mi_prs not finished | make synth |
| Layout, reduced configuration | every net routed, no DRC, no negative slack at WC and BC | mi_csr passes (setup +1,307.1 ps, hold +33.2 ps, no DRC), mi_tmd not finished | make pnr |
| Gate-level netlist | one test passes, known outputs after reset from X | passes for mi_csr and mi_tmd | make gate |

## Synthesis

`make synth` synthesizes each unit at full size with Yosys (read_slang)
onto the ASAP7 RVT cells, with the RAM wrappers on the platform's macros,
and times it with OpenROAD at 360 MHz (2,778 ps) at the slow corner. Every
figure is before placement and without wire load. The worst slack is given
after buffering of high fan-out nets for slew and capacitance only, and
also before that buffering. The one timing exception is a false path from
`i_rst_n`, because the reset is not buffered before placement. Unit ports
are timed with zero external delay. One stage stands for the six. The top
is synthesized with the units as black boxes, whose pins become ports of
the glue, and the glue is timed like a unit.

The stateful ALU (256 tiles) and flow-record (640 tiles) arrays take their
RAM ports one cycle ahead and register them per group of eight tile rows,
so no address, enable or write-data net reaches more than one group. A
group loads only for an access to its own rows. No latency is added,
because the stateful ALU drops one of its fetch registers and the flow
record decodes the word in its select cycle. Before this change the two
address nets had -5,694.7 ps and -18,001.6 ps of slack before buffering.
mi_sal synthesized alone (`make build/synth/mi_sal/timing.txt`) now has
+889.8 ps before buffering.

The following table gives the results of `make synth` per unit, with the
Yosys run time and peak memory. mi_rx, mi_tmd, mi_csr and mi_rpt were run
on the RTL just before the RAM port change, which leaves their RAM wrappers
on direct ports. mi_stage was run before one term was added to the write
condition of the stateful ALU, which keeps a scrub from rewriting an
uncorrectable word.

| Unit | Cells | Flops | RAM macros | Area (um2) | Worst setup slack (ps) | Before buffering (ps) | Yosys time | Peak memory (MB) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| mi_rx | 24,149 | 7,071 | none | 4,110.7 | +878.9 | +1,012.1 | 0:32 | 190 |
| mi_prs | not finished | | | | | | stopped after 14:12 | 2,060 |
| mi_stage | 428,559 | 54,448 | 12 fakeram7_128x64, 180 fakeram7_256x32, 256 fakeregfile_128x64 | 194,471.4 | +743.5 | -1,503.7 | 31:16 | 1,484 |
| mi_tmd | 45,204 | 17,375 | none | 9,064.9 | +1,139.5 | +1,214.6 | 0:47 | 227 |
| mi_fw | 134,271 | 12,686 | 640 fakeregfile_128x64 | 193,371.5 | +378.4 | +649.9 | 9:45 | 604 |
| mi_dep | not finished | | | | | | killed after 23:20 | 5,516 |
| mi_rpt | 134,025 | 23,277 | 12 fakeram7_64x256 | 37,148.7 | +1,104.5 | +1,260.2 | 6:37 | 528 |
| mi_csr | 34,747 | 6,628 | none | 5,170.5 | +1,518.2 | +1,668.4 | 1:19 | 284 |
| mi_top glue (units as black boxes) | 261,977 | 47,033 | 37 fakeram7_128x64, 38 fakeram7_64x256 | 107,486.8 | not timed | not timed | 8:34 | 1,221 |
| Top total without mi_dep and mi_prs | 3,205,727 | 440,758 | 3,415 | 1,523,181.5 | +378.4 over the units, glue not timed | -1,503.7 over the units | | |

The top total is the glue plus mi_rx, six times mi_stage, mi_tmd, mi_fw,
mi_rpt and mi_csr, and its slack is the worst of the timed units. mi_dep and mi_prs
are missing from it (known issues). The figures were read from the reports
by `syn/synth/report.py`. `make synth` itself was not run to its end,
because it would start the two unfinished units again.

## Place and route

`make pnr` lays out each design of `PNR_DESIGNS` unit by unit with the
stock OpenROAD flow on ASAP7, from `syn/pnr/config.mk` and
`syn/pnr/constraint.sdc`, in the reduced configuration (`MI_REDUCED`: one
stage, 16 containers, 4 operations, small tables) with the RAM wrappers on
the platform's macros. The reduced top keeps the 1,024-bit data path and is
far past 40,000 cells, so units are laid out alone, starting with mi_csr and
mi_tmd. `syn/pnr/check_pnr.py` passes only with every net routed, no
router DRC violation, and no negative setup or hold slack at the WC and BC
corners, and fails on a missing report or an unparsed line.

Every port but the clock has its own minimum and maximum delay at 360 MHz,
taken from the clock arrival at one register of the unit, because the
partner flop of a port sits on the same clock tree. Inputs arrive at most
556 ps (a fifth of the period) and at least 30 ps after that edge, and
outputs must be stable 556 ps before the next edge and hold for 0 ps.

`make gate` takes the flow's synthesized netlist from unknown state through
reset in Icarus and requires every control output known. It then runs the
unit testbench on the netlist in Verilator and, for mi_csr, compares the
netlist with the RTL cycle by cycle under random inputs. The Verilator runs
take their flops from `dv/gate/gate_cells.sv`, because Verilator compiles
the table primitive of the platform's flops into a level-sensitive blocking
assignment, with which one flop could take the new value of another at the
same edge.

The second layout attempts of `make pnr` (pnr-mi_csr, pnr-mi_tmd) reached
the state of the following table. Slack is the worst path over the WC and BC
corners after detailed routing, with the corner that sets it. Run time is
summed over the flow steps, on a machine shared with other builds. The
mi_csr run was resumed at detailed routing from the global route of its
own earlier run on the same RTL, configuration and SDC.

| Design | Cells | Area (um2) | Worst setup slack (ps) | Worst hold slack (ps) | Router DRC | Unrouted nets | Run time | Peak memory | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| mi_csr, reduced | 17,783 synthesized, 18,548 placed | 2,600 | +1,307.1 (WC) | +33.2 (BC) | 0 | 0 | 202.9 min | 5.7 GB | Pass |
| mi_tmd, reduced | 40,384 placed | 6,831 | +909.7 (WC) after global routing | +4.7 (WC) after global routing | not measured | not measured | 108 min to global routing, then detailed routing from 00:25 UTC | 10.9 GB (detailed routing) | Not finished, in the first detailed-routing iteration |

The gate-level checks gave the following results.

| Netlist | Check | Result | Make target |
| --- | --- | --- | --- |
| mi_csr, mi_tmd | Control outputs after reset from unknown state | Known from the first reset edge | make gate (gate-reset-mi_csr, gate-reset-mi_tmd) |
| mi_csr | csr_directed_reduced | Passes | make gate (gate-test-mi_csr) |
| mi_csr | Outputs against the RTL over 200,000 cycles of random inputs (seed 11), with 38,336 register-bus requests and 514 maintenance slots | Equal in every cycle | make gate (gate-compare-mi_csr) |
| mi_tmd | tmd_all_reduced | Passes | make gate (gate-test-mi_tmd) |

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
| Error injection at the top level | top_ecc_frames and top_ecc_scrub corrupt table words only while no frame or table command is in flight, so an error that lands during a table write is tested in the unit testbenches only. The walk reaches the flow records after about two million cycles, so their scrub under back-to-back frames is also tested in the unit testbench only. The double-bit flow record of top_ecc_frames is met by indirect access only, because no later frame of seed 51 reaches it. |
| make synth, mi_dep | Not finished. The kernel killed its Yosys run for lack of machine memory after 23:20 at 5.5 GB, at the end of the coarse passes, while other jobs shared the machine. It has no figures. |
| make synth, mi_prs | Not finished. Its Yosys run was stopped after 14:12 at 2.1 GB, just past flattening, to leave the remaining time to mi_stage, whose RTL had changed. It has no figures. |
| make synth, top total | The top total leaves out mi_dep and mi_prs, so it is short by their cells, flops, area and slack. |
| make synth, mi_stage before buffering | Before buffering the stage misses by -1,503.7 ps on one net of fan-out 91, from the slot register (slot_r) into exact-match bank 0 (its row register and macro inputs). Buffering closes it with +743.5 ps, and the RTL was not changed for it. Placement has not been run to confirm. |
| make synth, flow-record read | The flow record now decodes and compares the RAM word in one cycle, after the row select across 128 tile rows, with +378.4 ps before placement. Wire delay across the 640 tiles will take part of that margin. |
| make synth, glue timing | The glue was synthesized, but its OpenROAD timing run was stopped after 18:35 at 1.3 GB without having reached its first report, as in the first attempt. A stack sample showed it seeding the input-delay arrivals of its 33,982 input port bits (the box pins become ports). The glue and the top total have no slack of their own. |
| make synth, figures before placement | Every figure of the synthesis table is before placement and without wire load. |
| make pnr, mi_tmd not finished | The second attempt of mi_tmd (40,384 placed cells) was still in its first detailed-routing iteration when this release was cut, with +909.7 ps setup and +4.7 ps hold after global routing. mi_csr passes. The other units were not laid out, and the reduced top's cell count is unknown. |
| mi_tmd hold margin | Clock tree synthesis repairs hold to zero margin (+0.06 ps for mi_tmd), so the +4.7 ps after global routing can turn negative with routed parasitics. |
| Port delay model | Port delays are taken from the clock arrival at the first register that the flow lists, so they assume that every partner flop at the top level sees that arrival. With ideal port clocks instead, mi_csr missed hold at clock tree synthesis (-74.7 ps after 3,914 buffers). The 556 ps budget on each side of a unit boundary is not yet confirmed by a top-level layout. |
| Proof scope | The credit proof covers mi_rx and the three FIFOs of mi_top with a 40-cycle delay line in place of the header path, in the reduced configuration only, and takes that path as fixed-length and drop-free. The flow-record proof covers mi_fw_rec at 8 records of 11 bits on an error-free array. The hash, buckets and output register of mi_fw are covered by simulation only. |
| top_fw_ageing | Written but not in `dv/tests.txt` and not run to completion. It waits for one whole scrub walk, about 2.3 million cycles or an hour of simulation, so ageing by the walk across the report-time wrap is tested in the unit testbench only. |
| Refusals while a command is pending | The reference model completes table commands and bank switches at once, so the SLVERR refusals while TBL_STATUS.busy or STATUS.switch_pending is high are not checked at the top level. |
| top_race_hyst fails | Hysteresis entry writes racing frames (`make test`, top_race_hyst). The first write, which disables the entry, is placed among the frames. For each later write no place among the frames of its command window gives the reports the design sent, although the design reports alternating crossings as the entries ask. Not diagnosed. |
| Unit references | The unit testbenches of mi_rx, mi_prs, mi_tmd, mi_csr, mi_em, mi_sal, mi_fw and mi_rpt check against references written by the same engineer as the unit. The top-level tests and the deparser and stage tests use the C reference model. |
| Coverage exclusions | Three lines that choose the sweep or the encoded write data in mi_tcm, mi_act and mi_em_bank are excluded, because the coverage build reports a false combinational loop through them. Moving each into its own assignment would remove the exclusions. |
| Long scrub slots | A three-cycle scrub slot holds the input ready low for two cycles. |
| Waived mutant | Row 15 of the mutant table survives its tests and is waived as equivalent, with the bounded proof named in the table. |
| Model frame size | The reference model takes frames of at most 10,240 bytes. |
| Receive slot width | mi_rx still carries the maintenance request beside the header window in its own slot. |
| CI time | The preflight `.ci/run` took 43.4 minutes on 8 cores against the 30-minute aim, on a machine that also ran a layout. The critical path is the top-level testbench build (about 23 minutes under that load) and its longest tests, and the elaboration pass (15.9 CPU minutes for one Yosys check of the flattened design). |
| CI on two cores | The run takes 189.9 CPU minutes, so on two cores it needs at least 95 minutes, and more where memory keeps checks apart. It has not been run on a two-core machine, so whether it stays inside the 120-minute limit is not measured. |
