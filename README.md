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
| dv/formal/ | SymbiYosys proofs |
| dv/mutants/ | Mutant table and its runner |
| dv/scripts/ | scapy frame generator and tshark checker |
| syn/ | Elaboration checks |

## Build and test

The test command is

```
make lint test elab formal mutants
```

`make lint` runs Verilator `-Wall` and slang on the full-size build and on
the reduced configuration (`MI_REDUCED`). `make test` builds every
testbench and runs the tests of `dv/tests.txt`, each on a fixed seed with
assertions on and random initial state, and ends with a line `N passed, N
failed`. Tests listed in `dv/known_failures.txt` still run but do not fail
the run. `make elab` reads the whole full-size design in Yosys, once with
behavioural RAMs and once with the ASAP7 macros as black boxes, and fails
on any latch, combinational loop, undriven or multiply driven net.
`make formal` runs the SymbiYosys proofs. `make mutants` applies each row of
`dv/mutants/mutants.tsv` to a copy of the tree and requires its test to
fail. `.ci/run` installs tshark from Debian and scapy from PyPI, both as
named, then runs these targets one after the other.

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
| mi_dep | Container write-back, insertion across beats, lengths and incremental checksums |
| mi_rpt | Report frames from four collector templates, sequence numbers, token buckets, report FIFO |
| mi_csr | AXI4-Lite slave, indirect table access, reset sweep, scrubber, counters, ECC log, interrupt |

## Measured results

The following figures were measured by `make test` through the top-level
tests named in the last column, on the full-size design with six stages.

| Target | Requirement | Measured | Test |
| --- | --- | --- | --- |
| Latency, first beat in to first beat out, isolated frames | at most 96 cycles | 91 to 92 cycles | top_latency |
| Latency spread across three programs | at most 2 cycles | 0 cycles | top_latency_programs |
| Throughput with 12-word insertion, 60 to 300 bytes | at least 200 Gb/s | 311.3 Gb/s | top_sweep |
| Throughput, stream paced to the output rate | at least 200 Gb/s | 241.9 Gb/s, latency 91 cycles | top_latency |
| Overdriven stream (measured apart) | none | latency up to 130 cycles | top_latency |
| Reset sweep | 16,384 cycles | 16,385 cycles to ready | top_reset_mid |
| Report rate above the limit | within 1% | not measured, see known issues | top_report_rate |

## Known issues

Each line gives an open item and its reason.

| Item | Reason |
| --- | --- |
| top_reset_mid_report | Failed with +SEED=1, 3 and 4 (passed with 2 and 20). The collector model kept a report cut by the reset open, and no report follows the reset, so the wait for quiet traffic ran into the watchdog. The output sinks now drop a cut frame at the reset. The test stays in the known failures list until it has been rerun on those seeds. |
| top_report_rate fails | Its frames raise 25,000 reports, fewer than the token rate allows, so the rate limit is never reached and the 1% target is not measured. Whether the test or the flow watch is at fault is not yet known. |
| make synth and make pnr | Not written or run. Timing at 360 MHz is unverified beyond rough per-unit checks outside the project flow. |
| Coverage | No coverage target yet. The 90% line and branch target is unmeasured. |
| Inserter proof | Bounded at depth 16 with 8-byte beats. The stateful ALU forwarding proof is unbounded (k-induction). |
| Error injection at the top level | SECDED errors, scrubbing and cuckoo moves racing lookups are tested in unit testbenches only. The reference model has no ECC. |
| Unit references | The unit testbenches of mi_rx, mi_prs, mi_tmd, mi_csr, mi_em, mi_sal, mi_fw and mi_rpt check against references written by the same engineer as the unit. Only the top-level tests and the deparser and stage tests use the C reference model. |
| Long scrub slots | A three-cycle scrub slot holds the input ready low for two cycles. |
| Output ready fan-out | ``i_m_tready`` reaches about 20,000 flop enables in mi_dep with no skid buffer, a timing risk. |
| Waived mutants | Rows 13 and 15 of the mutant table (deparser checksum masks) survive their tests and are waived with the reasons given in the table. |
| Model frame size | The reference model takes frames of at most 10,240 bytes. |
| CI time | The full testbench build takes 6 to 9 minutes and elaboration about 8 minutes per pass, so CI runs past the ten- and thirty-minute aims. |
