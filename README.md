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
| sw/mi_regs.h | Register header for software |

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | RTL, one folder per unit, file list rtl/mi_top.f |
| dv/model/ | C reference model, driver (default parse program, cuckoo insert) and self-test |
| dv/tb/ | Top-level testbench (traffic manager, MAC, collector, AXI4-Lite, scoreboard) |
| dv/unit/ | Unit testbenches |
| dv/formal/ | SymbiYosys proofs and their Verilator harnesses |
| dv/gate/ | Gate-level reset check and netlist wrappers |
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
line `N passed, N failed`. The builds with the most tests start first, and a
test starts as soon as its own build is done, so the unit tests run while
the top-level testbench compiles. Every top-level test shares the one `tb`
build. Tests listed in `dv/known_failures.txt` still run but do not fail the
run.

Every test build carries Verilator line and user coverage, so `make test`
also leaves one coverage file per test in `build/coverage`. `make coverage`
runs the tests (or takes the run of `make test` in the same command), merges
their data with `verilator_coverage`, and fails if the statement blocks or
the branches under `rtl/` fall below 90%, or if a cover point of the
testbench or RTL was never hit, which it lists. `make coverage-report`
checks the data already there. The merged data and annotated sources are
left in `build/coverage_report`, and every exclusion is in
`dv/coverage_exclusions.vlt` with its reason.

`make elab` reads the whole full-size design in Yosys, once with
behavioural RAMs and once with the ASAP7 macros as black boxes, and fails
on any latch, combinational loop, undriven or multiply driven net.
`make formal` runs the SymbiYosys proofs. `make mutants` applies each row of
`dv/mutants/mutants.tsv` to a copy of the tree and requires its tests to
fail. The tests of a row run in the listed order and stop at the first
failure. C++ compiles go through ccache, with the cache in `build/ccache`,
so rebuilds and the mutant copies reuse the objects of the main build.

`.ci/run` installs tshark and ccache from Debian and scapy from PyPI, then
runs the checks in two phases that keep the memory within the machine's.
First the tests run beside the formal proofs and the linters, and coverage
reads the data of the test run. Then the two elaboration passes (about 5 GB
each) run one after the other beside the mutants, whose copies compile from
the cache that the test builds filled. Each check has its own log in
`build/ci`. The run prints each check's result, minutes and CPU minutes,
and ends with `N passed, N failed`.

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

## Measured results

The following figures were measured by `make test` through the top-level
tests named in the last column, on the full-size design with six stages.

| Target | Requirement | Measured | Test |
| --- | --- | --- | --- |
| Latency, first beat in to first beat out, isolated frames | at most 96 cycles | 92 to 93 cycles | top_latency |
| Latency spread across three programs | at most 2 cycles | 0 cycles | top_latency_programs |
| Throughput with 12-word insertion, 60 to 300 bytes | at least 200 Gb/s | 311.3 Gb/s | top_sweep |
| Throughput with 12-word insertion, 2,000 frames of random length from 60 to 9,216 bytes | at least 200 Gb/s | 365.2 Gb/s, no frame lost | top_throughput_random |
| Throughput, stream paced to the output rate | at least 200 Gb/s | 241.9 Gb/s, latency 92 cycles | top_latency |
| Overdriven stream (measured apart) | none | latency up to 131 cycles | top_latency |
| Reset sweep | 16,384 cycles | 16,385 cycles to ready | top_reset_mid |
| Report rate above the limit, 100,000 frames each raising a report | within 1% | 15,007 reports against 15,007.9 earned at the setting, -0.006% | top_report_rate |
| Report port held not ready, against the same frames with it ready | main path unchanged | identical throughput (331.7 Gb/s) and per-frame latency, 2,514 reports dropped and counted as FIFO full | top_report_stall |
| Reports below the limit | match the model, none missed or duplicated | every reason and edge, 84 reports byte for byte and in sequence | top_fw_reasons, top_reports |

`make coverage` merged the data of 125 tests of `make test` and measured
94.0% of the statement blocks (1,009 of 1,073) and 94.7% of the branches
(2,417 of 2,553) under `rtl/`, against the 90% target. The testbench has
no cover points yet, so the test plan's part of the target is not met
(known issues). `make mutants` killed 29 of the 30 rows of
`dv/mutants/mutants.tsv`, and row 15 survives as the one waiver, proved
equivalent by a bounded check (section Formal).

## Synthesis

`make synth` synthesizes each unit at full size with Yosys (read_slang)
onto the ASAP7 RVT cells, with the RAM wrappers on the platform's macros,
and times it with OpenROAD at 360 MHz (2,778 ps) at the slow corner. Timing
is before placement and without wire load, after buffering of high fan-out
nets for slew and capacitance only. The one timing exception is a false
path from `i_rst_n`, because the reset is not buffered before placement.
Unit ports are timed with zero external delay. One stage stands for the
six. The figures of the following table are from the first attempt, on the
RTL before the output slices and the narrower header slot.

| Unit | Cells | Flops | RAM macros | Area (um2) | Worst setup slack (ps) |
| --- | --- | --- | --- | --- | --- |
| mi_rx | 24,145 | 7,071 | none | 4,110 | +1,044.7 |
| mi_prs | not finished | | | | |
| mi_stage | 434,160 | 64,122 | 12 fakeram7_128x64, 180 fakeram7_256x32, 256 fakeregfile_128x64 | 211,006 | +746.6 |
| mi_tmd | 52,750 | 24,406 | none | 11,670 | +1,165.6 |
| mi_fw | 119,923 | 7,892 | 640 fakeregfile_128x64 | 200,092 | +1,137.1 |
| mi_dep | not finished | | | | |
| mi_rpt | 125,980 | 20,966 | 12 fakeram7_64x256 | 35,680 | +1,278.4 |
| mi_csr | 34,747 | 6,628 | none | 5,171 | +1,668.4 |
| mi_top glue (units as black boxes) | 230,179 | 40,331 | 37 fakeram7_128x64, 31 fakeram7_64x256 | 91,958 | not timed |

## Place and route

`make pnr` lays out each design of `PNR_DESIGNS` unit by unit with the
stock OpenROAD flow on ASAP7, from `syn/pnr/config.mk` and
`syn/pnr/constraint.sdc`, in the reduced configuration (`MI_REDUCED`: one
stage, 16 containers, 4 operations, small tables) with the RAM wrappers on
the platform's macros. The reduced top keeps the 1,024-bit data path and is
far past 40,000 cells, so units are laid out alone, starting with mi_csr and
mi_tmd. `syn/pnr/check_pnr.py` passes only with every net routed, no
router DRC violation, and no negative setup or hold slack at the WC and BC
corners, and fails on a missing report or an unparsed line. `make gate`
takes the flow's synthesized netlist from unknown state through reset in
Icarus and requires every control output known, then runs the unit
testbench on the netlist. The results so far are given in the following
table.

| Design | Check | Result | Make target |
| --- | --- | --- | --- |
| mi_csr, reduced, 17,783 cells | Layout | Setup +1,279 ps and hold +30.7 ps after global routing, worst over WC and BC; stopped at detailed routing, so not passed | make pnr (pnr-mi_csr) |
| mi_tmd, reduced, 45,184 cells | Layout | Stopped after floorplanning, not passed | make pnr (pnr-mi_tmd) |
| mi_csr, mi_tmd netlists | Control outputs after reset from unknown state | Known from the first reset edge | make gate (gate-reset-mi_csr, gate-reset-mi_tmd) |
| mi_csr netlist | csr_directed_reduced on the netlist | Fails at cycle 11, see known issues | make gate (gate-test-mi_csr) |

## Formal

`make formal` runs the proofs of the following table, each property also
written as concurrent SVA that runs in Verilator under `make test`.

| Proof | Size | Kind |
| --- | --- | --- |
| Inserter byte conservation (mi_dep) | 8-byte beats | Bounded, depth 16 |
| Stateful ALU forwarding equals serial execution (mi_sal) | Short and stage-length pipelines | Unbounded (k-induction) |
| Double-width FIFO keeps order, loses and duplicates nothing, never collides on its one RAM port (mi_fifo_dw) | DEPTH 8, WIDTH 2 | Unbounded (abc pdr) |
| Mutant row 15 equals the unit (mi_dep_csum) | Full size | Bounded, depth 6, which covers every cycle of the five-stage pipeline without feedback |

## Known issues

Each line gives an open item and its reason.

| Item | Reason |
| --- | --- |
| Test plan and cover points | No test plan document and no covergroup or cover property exist yet, so the cover points the specification asks for (insertion offset, word counts, length classes, parse paths, bank and way hits, operations, SAL outcomes, forwarding distances, report reasons and drops, error kinds, backpressure, reset per slot kind) are not measured. `make coverage` passes on lines and branches only. |
| top_ecc_scrub fails | After the scrub walk has passed a stateful register holding a double-bit error, an indirect read of it gives TBL_STATUS without the uncorrected bit and is not logged, where the specification leaves the word uncorrectable and reports it. Every frame, report and stateful register of the test matches the model. |
| Error injection at the top level | top_ecc_frames and top_ecc_scrub corrupt table words only while no frame or table command is in flight, so an error that lands during a table write is tested in the unit testbenches only. The walk reaches the flow records after about two million cycles, so their scrub under back-to-back frames is also tested in the unit testbench only. The double-bit flow record of top_ecc_frames is met by indirect access only, because no later frame of seed 51 reaches it. |
| make synth, mi_dep and mi_prs | Their synthesis did not finish in the time available on a loaded machine (mi_dep passed 5.6 GB in optimization), so they have no figures. |
| make synth, top total | The glue is synthesized with the units as black boxes, but its timing did not finish, so there is no top total. |
| make synth, RAM address fan-out | The stateful ALU (256 tiles) and flow-record (640 tiles) address nets meet timing only after buffering before placement. Without it their slack is -5,694.7 ps and -18,001.6 ps. Placement will add wire delay across that spread, and duplicating the address registers per group of tiles has not been done. |
| make synth, figures out of date | The table predates the output slices, the narrower header slot, the shared register slave and the RAM tiling module. |
| make pnr not passed | mi_csr (17,783 cells) reached detailed routing and was stopped there for time, so its DRC count and final slack are unmeasured. mi_tmd (45,184 cells) stopped after floorplanning. The other units were not laid out, and the reduced top's cell count is unknown. |
| gate-test-mi_csr fails | csr_directed_reduced on the synthesized netlist fails at cycle 11 (a read of 0x0014 returns SLVERR), while the RTL through the same wrapper passes. Not diagnosed: a synthesis mismatch or a simulation artifact of the cell models. No equivalence check of netlist against RTL has been run. |
| Port delay model | The SDC gives port delays from the clock arrival at a register of the block. With ideal port clocks, mi_csr missed hold at clock tree synthesis (-74.7 ps after 3,914 buffers). |
| Open proofs | The flow-record forwarding proof and the delay-line and header-result credit proof are not written. The record unit has no size parameters to reduce for a proof. |
| top_fw_ageing | Written but not in `dv/tests.txt` and not run to completion. It waits for one whole scrub walk, about 2.3 million cycles or an hour of simulation, so ageing by the walk across the report-time wrap is tested in the unit testbench only. |
| Refusals while a command is pending | The reference model completes table commands and bank switches at once, so the SLVERR refusals while TBL_STATUS.busy or STATUS.switch_pending is high are not checked at the top level. |
| Hysteresis race | No top-level test writes a hysteresis entry while frames use it. |
| Unit references | The unit testbenches of mi_rx, mi_prs, mi_tmd, mi_csr, mi_em, mi_sal, mi_fw and mi_rpt check against references written by the same engineer as the unit. The top-level tests and the deparser and stage tests use the C reference model. |
| Repeated testbench code | tb_em and tb_tcm share their scaffolding, and tb_ram_1p, tb_ram_2p and tb_fifo_dw repeat one checker loop. |
| Tunnel headers in tshark | check_pcap.py decodes port 49999 as data, and older tests use it as the outer source port of VXLAN and GENEVE frames, so tshark does not check their inner headers. The race and checksum-form tests use another port. |
| Specification gaps | The report FIFO depth, the exact walk length per scrub slot (and so the bound of section 8.2), and whether frames with the flow watch off update the hysteresis entries are not stated. Model and design agree on the last. |
| Coverage exclusions | Three lines that choose the sweep or the encoded write data in mi_tcm, mi_act and mi_em_bank are excluded, because the coverage build reports a false combinational loop through them. Moving each into its own assignment would remove the exclusions. |
| Long scrub slots | A three-cycle scrub slot holds the input ready low for two cycles. |
| Waived mutant | Row 15 of the mutant table survives its tests and is waived as equivalent, with the bounded proof named in the table. |
| Model frame size | The reference model takes frames of at most 10,240 bytes. |
| Receive slot width | mi_rx still carries the maintenance request beside the header window in its own slot. |
| CI time | The preflight `.ci/run` took about 62 minutes on 8 cores (test 28, then elaboration 34 beside the mutants' 12), against the 30-minute aim. |
| CI on two cores | `.ci/run` spends about 175 CPU minutes in `make test` alone, so on a two-core machine CI would pass the 120-minute limit. |
