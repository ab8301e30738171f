# Marshal-INT

Marshal-INT is a 200 Gb/s egress match-action pipeline for an in-band
network telemetry transit node, written in SystemVerilog. It takes one frame
per cycle on a 1,024-bit AXI4-Stream bus at 360 MHz, parses it, runs six
match-action stages with stateful register arrays, inserts up to 48 bytes of
per-hop metadata, updates lengths and checksums, and raises change-triggered
reports for 65,536 flows on a second stream. At the last hop of a telemetry
domain it can instead strip the whole telemetry block, restore the carrier
and export the stack to the collector in reports of up to eleven beats.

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
| doc/implementation.rst | Synthesis, unit boundaries, layout, full-size placements, gate-level checks, simulation builds |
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

The following table gives what each make target does. `.ci/run` installs
tshark and ccache from Debian and scapy from PyPI, runs the first six as the
memory allows, each with its own log in `build/ci`, and ends with `N passed,
N failed`. The build order, the compiler options and the reduced testbench
are described in Implementation, section 6. Verilator 5.052, Yosys with
slang and SymbiYosys are expected on the path.

| Make target | Action |
| --- | --- |
| lint | Verilator `-Wall` and slang on the full-size build and on the reduced configuration (`MI_REDUCED`), four independent targets |
| test | Builds every testbench once and runs the tests of `dv/tests.txt`, each on a fixed seed with assertions on and random initial state, and ends with `N passed, N failed`. Tests listed in `dv/known_failures.txt` still run but do not fail the run. Every test leaves its Verilator line and user coverage in `build/coverage` |
| coverage | Runs the tests (or takes the run of `make test` in the same command), merges their data with `verilator_coverage`, and fails if the statement blocks or the branches under `rtl/` fall below 90%, or if a cover point of the testbench or RTL was never hit, which it lists. `make coverage-report` checks the data already there. The merged data and annotated sources are left in `build/coverage_report`, and every exclusion is in `dv/coverage_exclusions.vlt` with its reason |
| elab | Reads the whole full-size design in Yosys and fails on any latch, combinational loop, undriven or multiply driven net, with behavioural RAMs and with the ASAP7 macros (Implementation, section 6.4) |
| formal | Runs the SymbiYosys proofs (section Formal) |
| mutants | Applies each row of `dv/mutants/mutants.tsv` to a copy of the tree and requires its tests to fail |
| synth, synth-reduced | Synthesis and timing at full size, and synthesis of the reduced configuration, outside CI (Implementation, section 1) |
| pnr, pnr-budgets, pnr-place-full-mi_fw, pnr-place-full-mi_sal | Layouts, block budgets and full-size placements, outside CI (Implementation, sections 2 to 4) |
| gate | Gate-level checks, outside CI (Implementation, section 5) |

## Features

The following features are in the RTL and run at the top level.

| Unit | Feature |
| --- | --- |
| mi_rx | Sideband capture, runt, giant, keep and abort errors, early and late errors, delay line, header-result credits, maintenance slots |
| mi_prs | 64-entry ternary parse graph in two banks, twelve steps, container extraction, header-path length, sink bit of the control word from SINK_PORTS |
| mi_stage | Exact match of 4,096 keys in two cuckoo banks, 64-entry ternary match, 32 action programs of 16 operations, stateful ALU with forwarding |
| mi_tmd | Hop latency across the 2^48 wrap, queue and port averages, 1 to 12 metadata words, hop count and MTU decisions, sink decision and sink errors |
| mi_fw | 65,536 flow records, bucket, new, eviction, refresh and hysteresis reasons, sink export reason joined to them |
| mi_dep | Container write-back, word-granular insertion and deletion across beats, lengths and incremental checksums, sink strip of blocks up to 1,020 bytes ending up to the tenth beat (carrier restore, block sums taken in the read-ahead, block queue), export clone stream, output register slice |
| mi_rpt | Report frames of one to eleven beats from four collector templates, report header version 2, sequence numbers, token buckets counted in beats, report FIFO of beats, output register slice |
| mi_csr | AXI4-Lite slave, indirect table access, reset sweep, scrubber, counters (sink frames stripped and sink errors among them), ECC log, interrupt |

## Results

Release 1.0, the transit node, ends at commit 876ff35. Its RTL was last changed
in commit d64c237. Since then sink mode (Datasheet, section 6.5) and
beat-granular reports (Datasheet, section 9) have been added, and the RTL
duplication that release 1.0 listed has been removed. Every unit has
changed since release 1.0, as the following table gives.

| Unit | Changed since release 1.0 |
| --- | --- |
| mi_rx | Keep helpers taken from mi_pkg, register file on the shared register slave |
| mi_prs | Sink bit of the control word, parse bank registers on the shared register slave |
| mi_stage | CTRL operation over 13 control bits, stateful ALU write port shared with mi_fw_rec, register file on the shared register slave |
| mi_tmd | Sink decision, SINK_PORTS register |
| mi_fw | Sink export reason, flow-record write port shared with mi_sal |
| mi_dep | Span edit in place of the inserter, sink strip, block sums, block queue, clone stream |
| mi_rpt | Beat-granular report path, report header version 2, shared carry-save checksum adder, reports decided on the token bucket with the gain of their own cycle |
| mi_csr | Sink counters, global and table registers on the shared register slave |
| mi_top | Block FIFO, one register-bus request register per unit |

The simulation figures below are of this tree. The synthesis figures of
release 1.0, its layouts and its gate-level checks are of the release RTL
and are kept as the release's record. They do not describe this tree. On
this tree `make synth` has been run for mi_rx, mi_prs, mi_stage, mi_tmd,
mi_fw, mi_rpt and mi_csr, and for mi_dep up to its repaired timing, which
misses on `o_dl_ready` (section Synthesis). The top has not been
synthesized on this tree (Known issues). Layouts and gate-level checks wait for the release
after the later work.

The layouts and the gate-level checks are of the reduced configuration
(`MI_REDUCED`, Datasheet, section 1): one match-action stage in place of
six, 16 header vector containers, 4 operations per action program, 16
exact-match rows per bank, 8 ternary entries and 8 action programs per
stage, 64 stateful ALU words per stage, 256 flow records, 16 parse graph
entries per bank, 6 parse steps, 8 header instances, 16 report FIFO beats,
64 delay-line beats, 64 header-result FIFO entries and 16 header-location
entries. The 1,024-bit streams, the 256-byte header window, the twelve
metadata words and the latency of each unit are those of the full size.

The following table gives each target of the specification, the figure
measured and the make target that measured it. Simulation figures are from
the top-level tests named in parentheses, on the full-size design with six
stages, in the `.ci/run` of commit 885e423 on a clean clone, whose RTL is
that of this tree.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Latency, first beat in to first beat out, isolated frames | at most 96 cycles | 93 to 94 cycles | make test (top_latency) |
| Latency spread across three programs | at most 2 cycles | 0 cycles | make test (top_latency_programs) |
| Latency of isolated sink frames, blocks ending in the first beat, around byte 256 and in the tenth beat | at most 96 cycles, within 2 cycles of the same frames as transit frames | 94 to 96 cycles against 93 to 94, spread 2 | make test (top_sink_latency) |
| Throughput, 60 to 300 bytes, every frame a sink frame with the deepest block that fits | at least 200 Gb/s, counted on received bytes (Datasheet, section 13.2) | 303.1 Gb/s received, 110.6 Gb/s sent, 241 frames, latency 94 to 98 cycles | make test (top_sink_sweep) |
| Latency of isolated stripped sink frames | at most 96 cycles, within 2 cycles of transit frames | 94 to 96 cycles, 2 cycles above transit at most | make test (top_sink_latency) |
| Throughput with 12-word insertion, 60 to 300 bytes | at least 200 Gb/s | 311.3 Gb/s | make test (top_sweep) |
| Throughput with 12-word insertion, 60 to 300 bytes sent 30 times, scrub at its reset interval and a table write every 1,000 frames | at least 200 Gb/s | 311.3 Gb/s, 7,230 frames, none lost | make test (top_sweep_maint) |
| Throughput with 12-word insertion, 2,000 frames of random length from 60 to 9,216 bytes | at least 200 Gb/s | 365.2 Gb/s, no frame lost | make test (top_throughput_random) |
| Throughput, stream paced to the output rate | at least 200 Gb/s | 241.9 Gb/s, latency 93 cycles | make test (top_latency) |
| Overdriven stream (measured apart) | none | latency up to 132 cycles | make test (top_latency) |
| Reset sweep | 16,384 cycles | 16,387 cycles from the release of `i_rst_n` to ready, two of them in the reset tree | make test (top_reset_mid) |
| Report rate above the limit, 100,000 frames each raising a two-beat report, RPT_BURST 8 at 0.05 tokens per ns | within 1%, in beats | 7,504 reports, 15,008 beats against 15,007.9 earned at the setting, +0.001% | make test (top_report_rate) |
| Report rate above the limit, RPT_BURST equal to the report length, a frame raising a report in every cycle at 0.07 tokens per ns, 100,000 frames for each length | within 1%, in beats | One-beat reports, RPT_BURST 1: 20,955 beats against 20,955.5 earned, -0.003%. Two-beat reports, RPT_BURST 2: 10,478 reports, 20,956 beats against 20,956.5, -0.003% | make test (top_report_rate_burst1, top_report_rate_burst2) |
| Report rate above the limit, 100,000 sink frames with exports of 1, 2, 3 and 6 beats, RPT_BURST 16 at 0.05 tokens per ns | within 1%, in beats | 33,598 exports, 42,202 beats against 42,202.8 earned at the setting, -0.002% | make test (top_sink_report_rate) |
| Report rate above the limit, mi_rpt alone, one collector offered a report in every cycle, 100,000 requests for each setting | within 1%, in beats | At 0.01 tokens per ns: one-beat reports with RPT_BURST 1, 2,779 beats against 2,779.0 earned, 0.00%, and one to eleven beats with RPT_BURST 11, 2,788 against 2,789.0, -0.04%. At 0.07 tokens per ns: one-beat reports with RPT_BURST 1, 19,405 against 19,405.1, and two-beat reports with RPT_BURST 2, 19,406 against 19,406.1, each -0.001% | make test (rpt_rate_single, rpt_rate_burst) |
| Report port held not ready, against the same frames with it ready | main path unchanged | identical throughput (331.7 Gb/s) and per-frame latency, 2,524 reports dropped and counted as FIFO full | make test (top_report_stall) |
| Report port held not ready, sink frames of two to five beats | main path unchanged | identical throughput (272.8 Gb/s) and per-frame latency (95 to 96 cycles), 2,488 exports dropped and counted as FIFO full | make test (top_sink_report_stall) |
| Sink exports below the limit | match the model, none missed or duplicated | 55 exports of one to eleven beats (five of each) and 14 exports carrying flow watch reasons, byte for byte and in sequence | make test (top_sink_exports) |
| Round trip through a source, 1 to 6 transit hops and the sink | every frame leaves as the source received it | 36 frames (IPv4 and IPv6, UDP and TCP, plain and in VXLAN and GENEVE) over 215 hops, byte for byte | make test (top_sink_round_trip) |
| Reports below the limit | match the model, none missed or duplicated | every reason and edge, 84 reports byte for byte and in sequence | make test (top_fw_reasons, top_reports) |
| Line and branch coverage under rtl/ | at least 90% each | 94.49% of lines (1,440 of 1,524), 94.66% of branches (3,773 of 3,986), over the data of the 190 tests of that run that write it | make test, then make coverage-report (check_coverage.py on the merged data) |
| Test plan cover points | every point hit | 315 of 315 hit, in the same run | make coverage-report |
| Mutants | 30 rows, at most two waived, and rows drawn on the lines changed since release 1.0 | Release rows: 29 killed, row 15 waived as equivalent. Rows 34 to 40, drawn on the changed lines of mi_rpt, mi_prs, mi_tmd, mi_fw and mi_dep: each killed in a run of its row alone, row 39 by top_sink_blocks after it survived its unit tests. Row 41, drawn on the changed lines of the token bucket: killed by rpt_rate_burst in a run of its row alone | make mutants |
| Proofs | forwarding, byte conservation, ordering, nothing lost | seven proofs pass, section Formal | make formal |
| Timing at 360 MHz, slow corner, full size, this tree | no negative slack | mi_rx, mi_prs, mi_stage, mi_tmd, mi_fw, mi_rpt and mi_csr: no negative slack, worst +176.2 ps (mi_csr, scrub table register to o_maint), before placement (section Synthesis). mi_dep missed: -244.8 ps, read-ahead count register to `o_dl_ready`, its only failing endpoint. The top not run (Known issues) | make synth |
| Timing at 360 MHz, slow corner, full size, release 1.0 | no negative slack | +25.9 ps worst over every unit and the whole top timed with the unit models (mi_dep o_dl_ready), before placement, with every reset path timed (+113.6 ps from `i_rst_n` at 278 ps) and every unit boundary within the 556 ps rule, on RTL commit d64c237 (section Synthesis); after placement the full-size mi_fw of RTL commit 2364e76, whose rtl/fw is that of d64c237, has +250.9 ps (access decode to a hysteresis entry) and its flow-record read +480.8 ps | make synth, make pnr-place-full-mi_fw |
| Layout, reduced configuration | every net routed, no DRC, no negative slack at WC and BC | mi_csr (setup +95.3 ps, hold +32.2 ps) and mi_tmd (setup +397.7 ps, hold +19.2 ps) pass on RTL commit d64c237 with no DRC and every net routed. mi_fw missed: its detailed routing stopped out of memory at the 18 GB cap, after global routing had +396.9 ps setup and +20.3 ps hold at WC. mi_rx and the hierarchical mi_stage and mi_rpt have not been laid out on it, and mi_prs and mi_dep are not laid out (Known issues) | make pnr (pnr-mi_csr, pnr-mi_tmd, pnr-mi_fw) |
| Gate-level netlist | one top-level test passes, known outputs after reset from X | On RTL commit d64c237, with one unit as its netlist of `make synth-reduced` and the others as RTL, every control output is known after reset from X and every test of the unit's list passes (top_smoke_reduced and two to four reduced tests of tables, actions, flow records, reports, FIFO fill and the shim, section Gate-level checks), for each of mi_csr, mi_rx, mi_prs, mi_tmd, mi_fw, mi_stage and mi_rpt. With mi_dep as its netlist and with the whole reduced top (1,601,942 cells) as one netlist, every control output is known after reset from X. top_smoke_reduced has not run with mi_dep or the whole top as netlist, because their Verilator builds did not finish or did not fit (Known issues) | make gate (`gate-unit-<unit>`, `gate-unit-reset-<unit>`, gate-reset-mi_top) |

### CI

A `.ci/run` of commit 885e423 on a clean clone, on this 8-core machine
with nothing else running, ended `194 passed, 0 failed` in 38.4 minutes
and 236.1 CPU minutes (lint 5.3, test 26.6, coverage 0.1, elab 16.8,
formal 29.0 and mutants 21.7 minutes, the checks running side by side).
The tests gave 189 passed and the 2 known failures dep_sink and
dep_sink_reduced, and the mutant check killed every row but row 15, which
is waived. The figures of release 1.0 follow.

A `.ci/run` of commit 1666ed6 on a clean clone, on this 8-core machine
with nothing else running, ended `176 passed, 0 failed` (171 tests and the
five other checks) in 24.3 minutes and 184.9 CPU minutes. A `.ci/run` of
commit 0d3a12a, whose later commits change only documents and Makefile
comments, on a clean clone held to two cores (`taskset -c 0,1`, so that
`nproc` gives 2) with nothing else running, ended `176 passed, 0 failed`
in 47.7 minutes and 95.2 CPU minutes, with both cores busy to the end
(Implementation, section 6.5). The following table gives the minutes of
each check in the two runs, as `.ci/run` prints them.

| Check | Make target | Minutes, 8 cores, 1666ed6 | Minutes, 2 cores, 0d3a12a | CPU minutes, 2 cores, 0d3a12a |
| --- | --- | --- | --- | --- |
| Lint, four linters at once | lint | 1.5 (1.7 CPU minutes) | 3.2 | 1.0 |
| Tests of `dv/tests.txt` (171) | test | 23.1 (143.5 CPU minutes) | 47.6 | 71.4 |
| Coverage check | coverage-report | 0.1 (0.1 CPU minutes) | 0.1 | 0.0 |
| Elaboration, both builds | elab | 11.2 (4.7 CPU minutes) | 10.8 | 3.0 |
| Proofs | formal | 11.0 (11.1 CPU minutes) | 17.0 | 6.0 |
| Mutants, 30 rows | mutants | 13.0 (23.7 CPU minutes) | 45.5 | 13.7 |
| Whole run, with the installs | .ci/run | 24.3 (184.9 CPU minutes) | 47.7 | 95.2 |

### Synthesis

The following table gives the units synthesized on this tree, each run
alone with `make build/synth/<unit>/timing.txt` (the targets of `make
synth`) from an empty build folder beside test runs, mi_rpt on the tree of
commit 2a627ea, mi_dep on the tree of commit ee95ed1 and the others on the
tree of commit 63ddf08. The RTL of each unit in those trees is that of this
tree. The mi_dep timing run was stopped after 69 minutes at about 7.9 GB,
once its reports after repair were written and before its boundary model
was, so its row is read from those reports by hand and its timing time and
peak are not measured.
Every figure is read from the reports by `syn/synth/report.py`. The columns
are those of the release table below.

| Unit | Cells | Flops | RAM macros | Area (um2) | Worst setup slack (ps) | Before buffering (ps) | Worst path | Yosys time | Yosys peak (MB) | Timing run | Timing peak (MB) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| mi_rx | 23,981 | 7,072 | none | 4,172.1 | +453.8 | +453.8 | o_slot register to o_slot, 2 cells | 0:13 | 170 | 0:25 | 331 |
| mi_prs, by parts | 937,694 | 89,929 | none | 117,012.4 | +453.7 | +444.5 | active bank register to o_active_bank, 2 cells | 7:34 over 3 runs | 3,724 | 13:49 | 4,613 |
| mi_stage | 421,176 | 55,891 | 12 fakeram7_128x64, 180 fakeram7_256x32, 256 fakeregfile_128x64 | 194,492.0 | +262.8 | +296.9 | route register to o_ecc, 8 cells | 8:44 | 1,774 | 11:44 | 2,380 |
| mi_tmd | 45,488 | 17,436 | none | 9,098.1 | +453.9 | +453.9 | o_node_id register to o_node_id, 2 cells | 0:22 | 224 | 1:01 | 420 |
| mi_fw | 162,716 | 12,874 | 640 fakeregfile_128x64 | 194,976.4 | +456.6 | +456.6 | o_collector register to o_collector, 2 cells | 1:58 | 651 | 5:18 | 1,170 |
| mi_dep, by parts | 1,590,993 | 109,816 | 68 fakeram7_128x64, 20 fakeram7_64x256 | 237,532.5 | -244.8 | -110.3 | read-ahead count register (fetch_remain_r) to o_dl_ready, 22 cells, arrival 800.8 ps | 1:11:54 for the link run | 9,150 | stopped at 69 min | about 7,900 |
| mi_rpt | 279,368 | 49,520 | 38 fakeram7_64x256 | 97,527.7 | +455.2 | +455.2 | o_r_tkeep register to o_r_tkeep, 2 cells | 4:25 | 1,011 | 8:00 | 1,507 |
| mi_csr | 34,875 | 6,826 | none | 5,263.9 | +176.2 | +236.4 | scrub table register to o_maint, 10 cells | 0:33 | 285 | 0:30 | 364 |

The worst input of each of these units but mi_dep reaches its first
register with more than 900 ps of slack (mi_stage +937.9 ps,
`i_sweep_active` to a ternary-result macro, the least). mi_dep's worst
input path, `i_hrf` to the write-back select, has +209.0 ps (61 cells,
arrival 2,549.7 ps), against +134.5 ps on the release RTL. The boundary report of the top run, which needs every
unit, was not made on this tree.

The release 1.0 figures follow.

The following table gives the results of one `make -j2 synth` invocation on
the tree of commit e7d9e93, whose RTL is that of release 1.0 (last RTL
commit d64c237), started from an empty build folder and run to its end in 1
hour 32 minutes on this machine (8 cores, 23 GB), beside the mi_csr layout
and the one-unit gate-level checks below (method in Implementation, section
1). Every figure is read from the reports by `syn/synth/report.py`, which
found every unit and part built from RTL commit d64c237. Yosys times and
peaks are over the runs of a unit built by parts. The worst path is the one
after buffering, with the cells on it. The top row is the glue of mi_top
timed with the unit models, with `i_rst_n` at its input delay of 278 ps,
and the total counts the six stages.

| Unit | Cells | Flops | RAM macros | Area (um2) | Worst setup slack (ps) | Before buffering (ps) | Worst path | Yosys time | Yosys peak (MB) | Timing run | Timing peak (MB) |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| mi_rx | 24,219 | 7,072 | none | 4,115.1 | +453.8 | +453.8 | o_slot register to o_slot, 2 cells | 0:11 | 187 | 0:18 | 326 |
| mi_prs, by parts | 936,754 | 89,930 | none | 116,970.5 | +453.7 | +443.8 | active bank register to o_active_bank, 2 cells | 6:09 over 3 runs | 3,747 | 10:55 | 4,612 |
| mi_stage | 421,083 | 55,883 | 12 fakeram7_128x64, 180 fakeram7_256x32, 256 fakeregfile_128x64 | 194,505.0 | +201.1 | +242.2 | route register to o_ecc, 10 cells | 7:25 | 1,726 | 7:28 | 2,375 |
| mi_tmd | 45,553 | 17,415 | none | 9,107.7 | +453.9 | +453.9 | o_node_id register to o_node_id, 2 cells | 0:16 | 220 | 0:43 | 419 |
| mi_fw | 162,649 | 12,873 | 640 fakeregfile_128x64 | 195,019.4 | +456.6 | +456.6 | o_collector register to o_collector, 2 cells | 1:23 | 668 | 4:15 | 1,172 |
| mi_dep, by parts | 1,487,431 | 94,779 | 34 fakeram7_128x64, 20 fakeram7_64x256 | 211,772.9 | +25.9 | +72.6 | body FIFO push data to o_dl_ready, 15 cells | 20:51 over 5 runs | 8,452 | 58:58 | 7,056 |
| mi_rpt | 134,149 | 23,321 | 12 fakeram7_64x256 | 37,242.0 | +455.2 | +450.4 | o_r_tlast register to o_r_tlast, 2 cells | 1:14 | 517 | 1:40 | 833 |
| mi_csr | 35,015 | 6,756 | none | 5,225.4 | +175.1 | +236.4 | scrub table register to o_maint, 10 cells | 0:21 | 286 | 0:25 | 362 |
| mi_top glue, with the unit models | 267,263 | 50,819 | 37 fakeram7_128x64, 38 fakeram7_64x256 | 108,987.1 | +113.6 | +145.5 | `i_rst_n` through the reset gate to o_axil_arready, 6 cells | 2:12 | 1,237 | 3:29 | 1,838 |
| Whole top | 5,619,531 | 638,263 | 3,469 | 1,855,469.8 | +25.9 | +72.6 | mi_dep o_dl_ready | | | | |

No unit and no path of the top has negative setup slack. mi_dep has the
least margin, on its delay line ready, an exception of the boundary rule
(Microarchitecture, section 8.2) that leaves at 530.1 ps against the 556 ps
allowed. The reset paths are timed, and the worst of them, from `i_rst_n`
through the reset gate of the handshake outputs, has +113.6 ps. The largest
runs were the link of mi_dep (8,452 MB) and its timing run (7,056 MB). The
largest process of the invocation peaked at 8.66 GB, and the machine peaked
at 18.3 GB used, when the mi_dep timing run met the detailed routing of the
mi_csr layout and a gate-level testbench build.

The following table gives the worst path of each unit from an input port to
a register and to an output port, with its arrival. Inputs arrive at 556 ps
and outputs are required by 556 ps, except `i_rst_n`, which arrives at 278
ps.

| Unit | Input to register (ps) | Arrival (ps) | Path | To output (ps) | Arrival (ps) | Path |
| --- | --- | --- | --- | --- | --- | --- |
| mi_rx | +1,688.1 | 1,070.6 | i_hrf_pop to the o_s_tready register, 15 cells | +453.8 | 102.2 | o_slot register, 2 cells |
| mi_prs | +1,155.8 | 1,601.9 | i_slot to the step 0 port flag, 28 cells | +453.7 | 102.3 | active bank register, 2 cells |
| mi_stage | +969.9 | 1,758.1 | i_sweep_active to a ternary-match macro, 31 cells | +201.1 | 354.9 | route register to o_ecc, 10 cells |
| mi_tmd | +1,556.4 | 1,213.2 | i_rb_req to the register-bus answer, 17 cells | +453.9 | 102.1 | o_node_id register, 2 cells |
| mi_fw | +1,257.1 | 1,501.2 | i_slot to the record index register, 25 cells | +456.6 | 99.4 | o_collector register, 2 cells |
| mi_dep | +134.5 | 2,635.1 | i_hrf to the write-back select, 60 cells | +25.9 | 530.1 | body FIFO push data to o_dl_ready, 15 cells |
| mi_rpt | +1,079.1 | 1,680.4 | i_req to the sequence register, 29 cells | +455.2 | 100.8 | o_r_tlast register, 2 cells |
| mi_csr | +1,724.7 | 1,034.4 | i_maint_result to the table read data register, 16 cells | +175.1 | 380.9 | scrub table register to o_maint, 10 cells |
| mi_top glue | +1,664.8 | 590.1 | i_s_tvalid to mi_rx, 2 cells | +113.6 | 442.4 | `i_rst_n` to o_axil_arready, 6 cells |

The following table gives, for each unit instance of the top run
(`syn/synth/boundary.tcl`), the latest arrival at its inputs and the
earliest required time at its outputs over the paths between units and glue
registers, against inputs by 556 ps and outputs free from 556 ps. The six
stages are given by their worst.

| Instance | Latest input arrival (ps) | Pin | Earliest output required (ps) | Pin |
| --- | --- | --- | --- | --- |
| u_rx | 465.6 | i_hrf_pop | 1,720.3 | o_slot |
| u_prs | 204.2 | i_rb_req | 1,789.8 | o_slot |
| g_stage[0..5].u_stage | 205.4 | i_rb_req | 1,789.8 | o_slot |
| u_tmd | 236.8 | i_tx_beat | 2,525.8 | o_node_id |
| u_fw | 204.2 | i_rb_req | 2,540.8 | o_reasons |
| u_dep | 233.4 | i_hrf_valid | 1,635.1 | o_rpt |
| u_rpt | 204.2 | i_rb_req | 2,676.7 | o_rb_rsp |
| u_csr | 354.6 | i_ecc | 1,525.9 | o_sweep_active |

No unit pin between units and glue is past the rule. Over every path, 1,552
input pins arrive after 556 ps and nine output pins are required before it
(the earliest o_m_tvalid of mi_dep, at 516.0 ps), all on paths from or to a
top-level port. The earliest of each instance is a handshake output that
passes the reset gate of mi_top (o_axil_rvalid of mi_csr, o_s_tready of
mi_rx, o_m_tvalid of mi_dep and o_r_tvalid of mi_rpt), and the top run
times those paths whole with positive slack. Of the unit pins, 24 have no
net, 828 no arc in their unit's model, 292 no timed start point before them
and 133 no check after them, and none is untimed for another reason
(Implementation, section 1.3).

### Layout

The layouts of `make pnr` gave the following results (method in
Implementation, section 3). Slack is after detailed routing at each corner.
Run time is summed over the flow steps by check_pnr.py, and peak memory is
that of the largest step. The rows of the first table are of RTL and SDC of
release 1.0, each run from an empty build folder in the background: mi_csr
and mi_tmd on the tree of commit a7d3d6b beside other runs, and mi_fw on
the tree of commit 71f209b, alone in its detailed routing, whose figures
are read from the flow's logs because check_pnr.py needs a finished
layout.

| Design | Cells, synthesized and placed | Area (um2) | Setup WC (ps) | Setup BC (ps) | Hold WC (ps) | Hold BC (ps) | Router DRC | Unrouted nets | Run time | Peak memory | Result | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| mi_csr, reduced | 17,781 and 18,602 | 2,653.6 | +95.3 | +328.9 | +45.8 | +32.2 | 0 | 0 | 18.8 min | 6.4 GB (detailed routing, 4 threads) | Pass | make pnr-mi_csr PNR_CORES=4 |
| mi_tmd, reduced | 40,667 and 40,050 | 6,620.6 | +397.7 | +486.3 | +19.7 | +19.2 | 0 | 0 | 49.9 min | 14.3 GB (detailed routing, 4 threads) | Pass | make pnr-mi_tmd PNR_CORES=4 |
| mi_fw, reduced | 57,022 synthesized, 59,539 after global routing | 9,170.3 after global routing | +396.9 after global routing | not reached | +20.3 after global routing | not reached | not reached | not reached | 21.9 min to the end of global routing, then 36.2 min of detailed routing | 17.34 GB (detailed routing, 2 threads) | Missed: detailed routing stopped out of memory at the 18 GB cap, with 10,357 violations left at 90% of its first iteration | make pnr-mi_fw PNR_CORES=2 |

mi_rx and the hierarchical layouts of mi_stage and mi_rpt have not been
made on the RTL of release 1.0, and mi_fw missed on it (Known issues). The
following table gives the earlier layouts of mi_fw and mi_rx, on RTL before
the fixes of Design Review, section 4, and under the SDC before them. The
mi_rx row is of still earlier RTL and SDC.

| Design | RTL | Cells, synthesized and placed | Area (um2) | Setup WC (ps) | Setup BC (ps) | Hold WC (ps) | Hold BC (ps) | Router DRC | Unrouted nets | Run time | Peak memory | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| mi_fw, reduced | 1c0ba12 | 50,164 synthesized | not read | +247.8 after global routing | not reached | not reached | not reached | not reached | not reached | 18 min to global routing, then 10 and 20 min of detailed routing | 17.2 GB (detailed routing, 4 threads) | Missed: detailed routing stopped at the 18 GB cap twice (6 and 4 threads) |
| mi_rx, reduced | earlier | 22,634 and 27,568 | 4,603 | +978.3 | not kept | +16.1 | not kept | 0 | 0 | 162.5 min | 14.1 GB (detailed routing, 3 threads) | Pass on earlier RTL and SDC |

### Full-size placements

`make pnr-place-full-mi_fw` and `make pnr-place-full-mi_sal` take the
full-size mi_fw and mi_sal through the flow's floorplan and placement only,
with their register-file tiles on a grid, so that the array reads are timed
with wire delay (Implementation, section 4). Each mi_fw run before 2364e76
went end to end from an empty folder. The run of 2364e76, whose rtl/fw is
that of release 1.0 and whose RAM wrappers and SECDED decoder predate their
last changes here (the reset gates at the macro pins), was stopped by the system after its
global placement and resumed from that result, and ran under the SDC
before the reset fixes, whose port delays for mi_fw are the same but for
`i_rst_n`. The following table gives the figures at WC.

| RTL commit | Flow's synthesis (cells) | Stage | Worst setup slack (ps) | Total negative slack (ps) | Read from the row register (ps) | Read from a tile output (ps) | Run time, peak |
| --- | --- | --- | --- | --- | --- | --- | --- |
| 1c0ba12 | 160,932 | after global placement | -689.9 | -22,033.9 | -689.9 | -104.8 | |
| 1c0ba12 | | after detailed placement | -690.4 | -21,076.5 | -690.4 | -90.8 | 44:38 from floorplan, 3.5 GB |
| ca05109 | 172,715 | after global placement | -335.4 | -73,466.3 | +572.9 | +1,376.8 | |
| ca05109 | | after detailed placement | -330.8 | -71,395.6 | +575.4 (22 cells, 15% wire) | +1,397.2 (14 cells) | 1:23:15, 3.5 GB |
| 7d9253b | 189,149 | after global placement | -74.7 | -7,257.9 | +580.7 | +1,319.2 | |
| 7d9253b | | after detailed placement | -65.9 | -5,973.0 | +603.3 (20 cells, 17% wire) | +1,342.8 (14 cells) | 1:05:42, 3.6 GB |
| 2364e76 | 188,690 | after global placement | +244.7 | 0.0 | +479.1 (25 cells, 17% wire) | +1,485.2 (15 cells) | |
| 2364e76 | | after detailed placement | +250.9 | 0.0 | +480.8 (25 cells, 17% wire) | +1,494.7 (15 cells) | 2:05:50 in two parts beside other builds, 3.6 GB |

On 2364e76 the worst path after detailed placement runs from the access
decode register to a hysteresis entry register (39 cells, 8% wire), and
the flow hash ends at the record index register with more slack than that.

The mi_sal run, on RTL commit ca05109, gave the timing at WC of the
following table (run times in Implementation, section 4.3). The figures
after the floorplan are from place_timing.tcl run on the floorplan result
by hand, before any cell is placed, so they carry no wire delay. The worst
path between flops is the read from the row register in both placements.

| Stage | Worst setup slack, with the port paths (ps) | Total negative slack (ps) | Read path from the row register | Read path from a tile output | Worst path between flops |
| --- | --- | --- | --- | --- | --- |
| After floorplan | -449.9 | -12,834.8 | +1,507.1 ps, 27 cells, 1,262.2 ps arrival | +1,637.7 ps, 22 cells | +1,442.7 ps (execute register through the ALU to a write-data register of the RAM input stage) |
| After global placement | -719.6 | -26,971.6 | +412.6 ps, 28 cells, 224.7 ps of wire in a 2,338.6 ps arrival (10%) | +910.8 ps, 24 cells, 89.8 ps of wire (5%) | the read from the row register |
| After detailed placement | -718.3 | -26,969.2 | +416.4 ps, 29 cells, 250.9 ps of wire in a 2,334.7 ps arrival (11%) | +917.0 ps, 24 cells, 97.4 ps of wire (5%) | the read from the row register |

The register read therefore meets the clock once placed, with 416.4 ps to
spare after detailed placement. Every negative slack of the run ends at an
output port, which faces unregistered logic of mi_stage and is timed
against the unit port budget only in this run (Implementation, section
4.3).

### Gate-level checks

The gate-level checks of `make gate` gave the following results on the
RTL of release 1.0 (method in Implementation, section 5). The mi_csr and
mi_tmd checks ran on the netlists of their layouts above, and the other
rows on the netlists of one `make synth-reduced` run of the tree of commit
e7d9e93 (15 minutes, 1.56 GB), in which the reduced top has 1,601,942
cells.

| Netlist | Check | Result | Make target |
| --- | --- | --- | --- |
| mi_csr | Control outputs after reset from unknown state | Known from the first reset edge | make gate (gate-reset-mi_csr) |
| mi_csr | csr_directed_reduced | Passes | make gate (gate-test-mi_csr) |
| mi_csr | Outputs against the RTL over 199,976 cycles of random inputs (seed 11), with 29,758 register-bus requests and 575 maintenance slots | Equal in every cycle | make gate (gate-compare-mi_csr) |
| mi_tmd | Control outputs after reset from unknown state | Known from the first reset edge | make gate (gate-reset-mi_tmd) |
| mi_tmd | tmd_all_reduced | Passes | make gate (gate-test-mi_tmd) |
| mi_top, reduced | Control outputs after reset from unknown state | Known from the first reset edge, with RAM macro enables unknown in 282 macro cycles, the last at edge 2 (7.5 min, of which the Icarus compile took about 4.5 min and peaked at 15.97 GB) | make gate (gate-reset-mi_top) |
| mi_top, reduced | top_smoke_reduced | Not run: the Verilator build needs more than the 18 GB that runs may take here (Known issues) | make gate (gate-test-mi_top) |
| mi_top, reduced, with one unit of `GATE_UNITS` as its netlist and the others as RTL | Control outputs after reset from unknown state | Known from the first reset edge, for each unit in the next table | make gate (`gate-unit-reset-<unit>`) |
| mi_top, reduced, with one unit of `GATE_UNITS` as its netlist and the others as RTL | Tests of the unit's list (`GATE_UNIT_TESTS_<unit>`) | Every test passes, for each unit but mi_dep (second table below) | make gate (`gate-unit-<unit>`) |

The one-unit checks gave the following figures. Cells are counted by `make
synth-reduced`, whose run also gives the netlist synthesis figures (over
the unit and its parts for mi_prs). The build column is of `make
gate-unit-<unit>` and the reset check of `make gate-unit-reset-<unit>`
(Implementation, section 5.2). The check fails on a RAM macro enable still
unknown at edge 3, the first reset edge of the units, and the last column
gives the macro cycles with an unknown enable before that edge. The
Verilator build of mi_dep was started twice, alone but for the full-size
walk tests the first time and alone the second, and was stopped unfinished
both times to leave time for the other runs, so its list has not run (Known
issues).

| Unit as netlist | Cells | Netlist synthesis | Verilator build | Reset check: elaboration, compile, run | Control outputs after reset | Unknown RAM macro enables |
| --- | --- | --- | --- | --- | --- | --- |
| mi_csr | 16,006 | 8 s, 0.14 GB | 1.5 min, 1.16 GB | 21 s, 1.31 GB; 4.1 min, 0.95 GB; 8 s, 0.28 GB | Known from the first reset edge | none |
| mi_rx | 24,228 | 10 s, 0.19 GB | 1.6 min, 1.23 GB | 19 s, 1.26 GB; 4.6 min, 1.02 GB; 9 s, 0.30 GB | Known from the first reset edge | none |
| mi_prs | 257,810 | 1.4 min over 3 runs, 1.17 GB | 7.8 min, 4.02 GB | 16 s, 1.09 GB; 7.6 min, 3.30 GB; 33 s, 1.20 GB | Known from the first reset edge | none |
| mi_tmd | 34,932 | 13 s, 0.20 GB | 1.7 min, 0.97 GB | 22 s, 1.31 GB; 4.5 min, 1.15 GB; 9 s, 0.35 GB | Known from the first reset edge | none |
| mi_fw | 47,855 | 31 s, 0.24 GB | 2.2 min, 1.21 GB | 18 s, 1.31 GB; 4.4 min, 1.26 GB; 11 s, 0.39 GB | Known from the first reset edge | 20 cycles, the last at edge 2 |
| mi_stage | 129,310 | 2.3 min, 0.62 GB | 5.3 min, 2.63 GB | 14 s, 1.16 GB; 4.5 min, 2.02 GB; 18 s, 0.69 GB | Known from the first reset edge | 108 cycles, the last at edge 2 |
| mi_rpt | 157,955 | 1.4 min, 0.59 GB | 7.8 min, 3.10 GB | 19 s, 1.23 GB; 6.1 min, 2.31 GB; 22 s, 0.78 GB | Known from the first reset edge | none |
| mi_dep | 775,909 | 8.0 min over 5 runs, 1.56 GB | Stopped twice, after 38 and 32 min, single-threaded at 7.0 GB resident, before Verilator wrote any C++ | 12 s, 0.79 GB; 7.1 min, 8.03 GB; 1.1 min, 2.94 GB | Known from the first reset edge | 108 cycles, the last at edge 2 |

The tests of each list gave the following results in `make
gate-unit-<unit>`, with the frames and reports that the testbench checked
against the reference model. Each time and peak is that of the test alone
(`<test>.time`). The first run of the mi_csr list failed in every test,
because the frame generator's Python package was not yet installed on the
machine, and passed once it was.

| Unit as netlist | Tests of its list (run time, peak memory, frames and reports checked) | Result |
| --- | --- | --- |
| mi_csr | top_smoke_reduced (29 s, 0.19 GB, 40 and 0), top_stage_map_reduced (33 s, 0.15 GB, 0 and 0), top_fw_scrub_frames_reduced (45 s, 0.19 GB, 896 and 224), top_ecc_em_scrub_reduced (2.7 min, 0.19 GB, 39 and 0) | Every test passes |
| mi_rx | top_smoke_reduced (32 s, 0.19 GB, 40 and 0), top_fw_ageing_reduced (52 s, 0.19 GB, 14 and 13), top_fill_reduced (45 s, 0.19 GB, 161 and 8) | Every test passes |
| mi_prs | top_smoke_reduced (50 s, 0.21 GB, 40 and 0), top_shim_reuse_reduced (59 s, 0.21 GB, 28 and 0), top_shim_length_reduced (1.1 min, 0.21 GB, 110 and 0), top_shim_unknown_reduced (1.2 min, 0.21 GB, 21 and 0) | Every test passes |
| mi_tmd | top_smoke_reduced (30 s, 0.19 GB, 40 and 0), top_fw_ageing_reduced (44 s, 0.19 GB, 14 and 13), top_fw_scrub_frames_reduced (45 s, 0.19 GB, 896 and 224), top_fw_word_errors_reduced (1.2 min, 0.19 GB, 25 and 25) | Every test passes |
| mi_fw | top_smoke_reduced (28 s, 0.19 GB, 40 and 0), top_fw_ageing_reduced (43 s, 0.19 GB, 14 and 13), top_fill_reduced (40 s, 0.19 GB, 161 and 8) | Every test passes |
| mi_stage | top_smoke_reduced (26 s, 0.19 GB, 40 and 0), top_stage_map_reduced (29 s, 0.15 GB, 0 and 0), top_fw_word_errors_reduced (1.1 min, 0.19 GB, 25 and 25), top_fw_word_race_reduced (1.4 min, 0.19 GB, 29 and 29), top_fill_reduced (39 s, 0.19 GB, 161 and 8) | Every test passes |
| mi_rpt | top_smoke_reduced (32 s, 0.20 GB, 40 and 0), top_fw_ageing_reduced (58 s, 0.20 GB, 14 and 13), top_fw_scrub_frames_reduced (51 s, 0.20 GB, 896 and 224), top_fw_word_errors_reduced (1.4 min, 0.20 GB, 25 and 25), top_fw_word_race_reduced (1.7 min, 0.20 GB, 29 and 29) | Every test passes |

## Formal

`make formal` runs the proofs of the following table, each property also
written as concurrent SVA that runs in Verilator under `make test`.

| Proof | Size | Kind |
| --- | --- | --- |
| Span edit byte conservation, insertion and deletion (mi_dep_span) | 8-byte beats, up to 3 inserted or 15 deleted 2-byte words | Bounded, depth 12 |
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
| Drop reports not built | Reports of the frames that the traffic manager drops, taken from a third input stream, have no RTL, model or test. The later features are built one at a time, and this one follows sink mode, whose open items are below. |
| Ingress-pipe source with flow sampling not built | The source, which inserts the shim and telemetry header into sampled flows at the first switch, has no RTL, model or test. It follows drop reports. |
| Per-hop postcard mode not built | Postcard reports, raised at each hop for sampled flows that leave unmodified, have no RTL, model or test. They follow the source. |
| Bloom-filter flow watchlist not built | The watchlist that gates flow watch tracking, postcards and source sampling has no RTL, model or test. It follows postcard mode. |
| mi_dep misses timing on `o_dl_ready`, and the top is not synthesized on this tree (make synth) | On the sink RTL, `o_dl_ready` arrives at 800.8 ps after repair against the 556 ps that the boundary rule allows it as an exception (Microarchitecture, section 8.2), -244.8 ps, from the read-ahead count register (fetch_remain_r) through 21 gates (-110.3 ps before buffering). On the release RTL it had +25.9 ps. Every other path of mi_dep meets timing with +209.0 ps or more. The ready now also depends on the read-ahead, the block queue and the close of a held window, and the fix, a ready decided from registers a cycle ahead, is RTL work that has not been done. The top run needs the boundary model of every unit, which the stopped mi_dep timing run did not write, so the top has not been synthesized on this tree. |
| Stripped sink frames one or two cycles slower than DEP_LAT in mi_dep (dep_sink, dep_sink_reduced) | The span edit takes one beat a cycle, and output beat 0 of a stripped frame needs the bytes from the block end on, which can lie in two body beats, so a stripped frame's first beat leaves one or two cycles after a transit frame's. At the top level isolated sink frames measure 94 to 96 cycles against 93 to 94 for transit frames, within the 96-cycle target and the 2-cycle spread with no cycle to spare. The unit tests require exactly DEP_LAT and stay in the known failures. Taking the two beats in one cycle needs a prefetch register in front of the body queue and a wider first take of the span edit. |
| Report requests waiting for clone beats | mi_rpt holds at most eight admitted reports ahead of its builder. While m_axis is held, the clone beats of an export come late, and further requests that find eight waiting are dropped as RPT_DROP_FULL even when tokens and FIFO beats are free (Datasheet, section 9.2). |
| Report path area | The clone queue and the request queue make mi_rpt 279,368 cells and 38 RAM macros (release 1.0: 134,149 cells and 12 macros, make synth). |
| Source instrumentation in the round-trip test | The model's source helper instruments the first UDP or TCP header behind Ethernet, so top_sink_round_trip instruments its VXLAN and GENEVE frames with scapy instead and checks only the plain frames against the helper. A TCP or IPv4 checksum of 0xFFFF comes back as 0x0000 after a round trip, as RFC 1624 equation 3 gives, so the test avoids that value. |
| Sink frames in a stream | top_sink_sweep sends frames back to back, so its latency (up to 99 cycles) includes queueing and is not held to the 96-cycle target, which top_sink_latency measures on isolated frames. |
| Release evidence not complete on the RTL of release 1.0 (make pnr, make gate) | make synth, the layouts of mi_csr and mi_tmd, the gate-level reset checks of the whole reduced top and of each unit as its netlist, the one-unit test lists of seven units and the full-size walk tests have been made on this RTL. The layout of mi_fw missed, and the layouts of mi_rx, mi_stage and mi_rpt, the test list of mi_dep as a netlist and top_smoke_reduced on the whole reduced top have not been made, each in a row below with its reason. Each of these runs needs 13 GB to 17 GB of the 18 GB that runs may take here, or more, for one to several hours, so they ran one at a time and not all fitted in the time given to the release runs. |
| Reset gate of the handshake outputs (make synth) | `i_rst_n` closes every handshake output within its first low cycle, without a register, so the integration must drive it from a register and within 278 ps of the clock edge (Datasheet, section 2.2), the input delay both SDC files give it. The top run of make synth times these paths with that delay, with +113.6 ps to o_axil_arready at the slow corner. |
| AXI4-Lite master rules checked at the port only | mi_csr takes the reset two cycles after the master, whose valids can fall in the first reset cycle, so the rules that a master holds its valid and address until ready are asserted in mi_top against `i_rst_n`. The mi_csr unit testbench no longer checks them for its own master. |
| Shim tests on the reduced build only | top_shim_reuse_reduced, top_shim_length_reduced and top_shim_unknown_reduced rewrite entries of the reduced parse program, so they run only on the reduced testbench. |
| Pending-bit margin of top_refuse | top_refuse measures the first cycle in which a read sees STATUS.switch_pending at 2, exactly the limit it checks. |
| mi_fw not laid out (make pnr-mi_fw) | Missed after three attempts at the whole unit. Its detailed routing stopped out of memory at the 18 GB address-space cap (`PNR_MEMORY_mi_fw`) on RTL commit 1c0ba12 with six and four threads, and on the RTL of release 1.0 with two threads (17.34 GB resident, 10,357 violations left at 90% of the first iteration), so fewer threads do not lower the need. Its best figures on this RTL are those after global routing: 59,539 instances, +396.9 ps setup and +20.3 ps hold at WC. The flow's hierarchical mode with mi_fw_rec and its tiles as the block has not been run, and no configuration for it exists (Implementation, section 3.2). |
| mi_rx not laid out on the RTL of release 1.0 (make pnr-mi_rx) | mi_rx passed on earlier RTL under an earlier SDC, in 162.5 minutes at 14.1 GB. Its run needs the machine for close to three hours with no other large run beside it, and did not fit in the time left beside the other release runs (Implementation, section 3.2). |
| mi_prs and mi_dep not laid out (make pnr) | Their submodules alone (mi_dep_wb has 164,126 cells reduced, `make synth-reduced`) are past the 60,000 cells that one layout routes here in 18 GB. No RTL is split only to fit a layout, so their timing rests on `make synth` before placement (Implementation, section 3.1). |
| Hierarchical layouts of mi_stage and mi_rpt not run (make pnr-hier-mi_stage, make pnr-hier-mi_rpt) | Neither has been run, on the RTL of release 1.0 or before. Each lays out two or three blocks of 18,000 to 48,000 cells (flow's synthesis) and then the unit, one after another, which by the 49.9 minutes of the 40,667-cell mi_tmd would hold the machine for two to three hours a unit, and they did not fit in the time left beside the other release runs. Only the five block floorplans have run, each with positive setup slack under its own port budget, in runs at commit 36b4113 of a target since removed (pnr-hier-block). The unit floorplans around their abstracts passed the power-grid check in runs at commit 612229a. The budgets carry no wire delay, and hold across a block boundary rests on the unit run (Implementation, sections 2.2, 3.4 and 3.6). |
| top_smoke_reduced not run on the whole reduced top's netlist (make gate-test-mi_top) | The reset check passes on the netlist of the whole reduced top (1,601,942 cells), but its Verilator build for top_smoke_reduced does not fit in the 18 GB that runs may take here. Verilator's first run read the whole netlist, after which the memory in use stood at 14.3 GB, and it stays resident while the hierarchical block runs proceed, each of which is given the file list of the whole build and reads the whole netlist again, and the machine passed 19 GB with two block runs started, where the run was stopped. The glue of mi_top has therefore run as a netlist only in the reset check, and mi_dep only in its one-unit reset check (Implementation, sections 5.2 and 5.4). |
| mi_dep one-unit test list not run (make gate-unit-mi_dep) | The reset check with mi_dep as its netlist passes, but the Verilator build of the testbench around the mi_dep netlist (775,909 cells) was stopped twice unfinished, after 38 and 32 minutes, single-threaded at 7.0 GB resident with no C++ written. In the second run the memory in use stood still from the second minute on, which suggests that the time goes into one of Verilator's passes over the netlist. How long it needs has not been found. The insertion, length and checksum logic of mi_dep has therefore run as a netlist only through reset (Implementation, section 5.2). |
| One-unit gate-level test scope (make gate, `gate-unit-<unit>`) | A unit's list leaves out the tests that flip bits in its RAMs, so exact-match hits, cuckoo moves, the stateful ALU, flow-record correction and scrub, the bucket, eviction and hysteresis reasons and report drops have not run on a netlist. Two of those tests, run by hand on the netlist builds, failed on their refused bit flips while every frame and report matched the model (Implementation, section 5.3). |
| OpenSTA start on wide ports (make synth) | The start grows with the square of the port count (297 s for the 22,780 port bits of mi_prs_step, 10 s without input delays). A unit's ports are timed as they are, so the fix belongs in OpenSTA (Implementation, section 1.2). |
| Synthesis figures before placement (make synth) | Every figure of the synthesis tables is before placement and without wire load. Wire delay is seen only in the layouts and the full-size placements. |
| Hold across unit boundaries not proven (make pnr) | Port delays are taken from one register's clock arrival, and the skew of the top-level clock tree is not known. With ideal port clocks instead, mi_csr missed hold at clock tree synthesis by 74.7 ps after 3,914 buffers (Implementation, section 2.1). |
| Full-size walk tests run by name only (make tb, then `build/tb/Vtb`) | top_fw_ageing and top_fw_scrub_frames take 15 to 22 CPU minutes each at full size, past the limit of a test in `make test`, so only their reduced versions run there and count for make coverage. Both passed by name on the tree of commit a7d3d6b, whose RTL, testbench and model are those of release 1.0, in 928 CPU seconds and 0.23 GB each, with 14 frames and 13 reports checked (fw_ageing, seed 803, the walk at the flow records 2,073,704 cycles after the scrub was enabled) and 960 frames and 240 reports checked (fw_scrub_frames, seed 804) (Test Plan, section 7). |
| Table command accepted during a bank switch | The specification accepts it, because the two change different state, and top_refuse checks that. Only BANK_SWITCH and bank writes are refused during a switch. |
| Flip in the read cycle of a flow-record word not tested | The specification does not give the cycle in which a frame or a table write reads a flow-record word, so the tests place flips only in and after the store cycle, which they find from the RAM word. The mi_fw unit testbench places its flips only where no access of the word is in flight (Test Plan, section 6). |
| No write in the first cycles of a pending command | A write is performed no earlier than 7 cycles after the write before it (Datasheet, section 14.1), so no testbench performs a write in cycles 2 to 6, where a read already sees STATUS.switch_pending or TBL_STATUS.busy. top_refuse meets each command with writes at 7 and in the last pending cycle (Test Plan, section 6). |
| Scrub walk over two bad exact-match ways at full size not tested | At full size the walk comes back to a row only after 2,335,744 cycles at the shortest interval, so only top_ecc_em_scrub_reduced meets two bad ways with the walk, and the way order is checked for bank 1 of the reduced build only. top_ecc_em_row flips two ways of a bank 0 row at full size and meets them with lookups (Test Plan, section 6). |
| Reduced build coverage | Only the VLAN-tag program of top_smoke_reduced reaches the sixth parse step and the step limit, because the reduced parse program takes five of the six steps. The model does not hold the report FIFO, the delay line or the header-result FIFO, so top_fill_reduced checks them through counters, ready, report order and used counts (Test Plan, sections 5 and 7). |
| Report FIFO fill of one report length at the top level | The reports of top_fill_reduced all have two beats, so the top level checks the fill rule of the report FIFO (Datasheet, section 9.2) for two-beat reports in the reduced build only. The mi_rpt unit test rpt_drops runs reports of one, two, three, five and eleven beats at full size (Test Plan, section 4). |
| Input hold-off cycle not predicted from the ports | The specification gives only upper bounds (54 beats, 11 header results) for what the deparser takes ahead of a held output (Datasheet, section 3.5). top_fill_reduced checks the bounds and, once the input is held off, the used counts (Test Plan, section 7). |
| Reset test stimulus | The last reset of top_reset_mid_report waits, for up to 96 cycles, for an open table command when no earlier reset met one, because register writes now take longer and two random resets no longer always met one. The check that every kind of activity met a reset is unchanged. |
| Window FIFO at full size built from flops | The bit slices of the window FIFO of mi_dep fall below the 4,096-bit macro threshold at both sizes, so its RAM is built from flops. The behaviour is the same, and the area and flop counts of the full-size design have not been measured since. |
| Sweep with maintenance tests throughput, not ordering | top_sweep_maint sends its table writes to stages that no frame uses. The output is the bottleneck, so the input cycles that maintenance takes do not show in its figure. |
| Proof scope (make formal) | The credit proof covers mi_rx and the three FIFOs of mi_top in the reduced configuration only, with a fixed-length, drop-free 40-cycle delay line in place of the header path. The flow-record proof covers mi_fw_rec at 8 records of 11 bits on an error-free array, and the hash, buckets and output register of mi_fw are covered by simulation only. |
| Unit references | The unit testbenches of mi_rx, mi_prs, mi_tmd, mi_csr, mi_em and mi_sal check against references written by the same engineer as the unit. The top-level tests and the deparser, stage, flow watch and report generator tests use the C reference model, and the mi_rpt and mi_fw testbenches also keep their own references, which agree with the model on every report and on every slot of their tests. |
| Long scrub slots | A three-cycle scrub slot holds the input ready low for two to four cycles. |
| Waived mutant (make mutants) | Row 15 of the mutant table survives its tests and is waived as equivalent, with the bounded proof named in the table. |
| Model frame size | The reference model takes frames of at most 144 beats (18,432 bytes). |
| Token buckets of the model on a large step of `i_time_ns` | A bucket gains at most the tokens of 65,535 ns in one cycle (Datasheet, section 9.2). The model sees the times of requests, not cycles, so it gains the whole step between two requests and can hold more tokens than the block after a step of more than 65,535 ns. The mi_rpt unit tests, the only ones that compare bucket outcomes with the model, step the time by one cycle. |
| Bucket size in the cycle of a RPT_BURST write | The Datasheet does not give which RPT_BURST caps a bucket in the cycle of its write. The model takes the old size up to the cycle before the write's time and the new size after it. No test writes RPT_RATE or RPT_BURST while requests are offered, so this and the rate change under traffic have run only in the model's self-test. |
| Receive slot width | mi_rx still carries the maintenance request beside the header window in its own slot. |
| Elaboration time (make elab-rtl) | Yosys's `check` pass still takes 148 of the 236 CPU seconds of the behavioural read. `mi_prs_bank` accounts for 4 seconds of it when read alone, and the modules that take the rest have not been found (Implementation, section 6.4). |
| Hysteresis placement check | top_race_hyst finds where each table write fell among the frames from the reports, with a margin of eight frames on the output timing, so the placement it finds is not exact. |
| CI time on other machines (.ci/run) | Held to two cores on this machine, the run of commit 0d3a12a took 47.7 minutes for 95.2 CPU minutes, within the 90-minute aim. The checks of commit 1666ed6 took 184.9 CPU minutes on 8 cores, about twice as many, and CPU minutes have differed by more than half from one machine to another, so a 2-core machine much slower than this one can still pass 90 minutes (Implementation, section 6.5). |
