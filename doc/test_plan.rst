.. ============================================================================
.. test_plan.rst : Cover points of the top-level testbench
.. ============================================================================

==========================
Marshal-INT Test Plan
==========================

1. Method
=========

The top-level testbench drives mi_top with frames built by scapy and checks
every output frame and report against the C reference model, which it calls
over DPI-C. The cover points of this plan sample only what the testbench
already holds: the transfers on the ports, the frames it built and the
model's result for each frame. The model keeps a record of its decisions
for each frame (receive errors, parse-graph entries taken, lookups, executed
operations, stateful ALU outcome, telemetry case) for this purpose, so no
point reads the RTL, except the FIFO point of section 5, which the ports
cannot give.

The points are covergroups of the class ``tb_cover`` (``dv/tb/tb_cover.svh``),
which the environment calls after each model run, after each completed
register write, and once per clock edge for the port transfers. Every test
build carries ``--coverage-user``, so each run of ``make test`` writes the
bins to its coverage file. ``make coverage`` merges the files and counts
every bin as one cover point. A bin that no test hits fails the target and
is listed by name.

The table race tests run some frames through the model several times to
try each order of a frame and a table write. Those trial runs are not
sampled.

2. Frames and Insertion
=======================

2.1 Insertion point
-------------------

A frame is sampled here when the model inserts its words. The insertion
offset is the byte behind the telemetry header, and its position is taken
within the 128-byte beat that holds it. The points are listed in the
following table.

=============================  ==============================  ==================================  ==============================
Point                          Samples                         Bins                                Hit by
=============================  ==============================  ==================================  ==============================
``cg_insertion.cp_position``   Offset modulo 128               0, 1 to 63, 64 to 123, 124 to 127   stage_ops, parse_paths, parser
                                                                                                   and others
``cg_insertion.cp_beat``       Offset divided by 128           First beat, second beat             stage_ops, parse_paths, parser
                                                                                                   and others
``cg_insertion.cp_span``       Offset modulo 128 plus 4n       No word, ends within the beat,      stage_ops, parse_paths, parser
                                                               ends on the beat end, crosses it    and others
``cg_words.cp_words``          Hop word count n                0 to 12, one bin each               stage_ops, parse_paths, parser
                                                                                                   and others
``cg_telemetry.cp_case``       Telemetry case of section 6.4   Word count mismatch, hop count      stage_ops, parse_paths, parser
                               of the specification            exceeded, MTU exceeded, inserted    and others
=============================  ==============================  ==================================  ==============================

2.2 Frame length
----------------

Every frame the model receives is sampled by its received length, computed
from the accepted beats as the specification's receive rule gives it. The
growth points are sampled from the model's output length. The points are
listed in the following table.

=============================  ==============================  ==================================  ==============================
Point                          Samples                         Bins                                Hit by
=============================  ==============================  ==================================  ==============================
``cg_length.cp_length``        Received length                 1 to 59, 60 to 63, 64, 65 to 127,   stage_ops, parse_paths, parser
                                                               128, 129 to 255, 256, 257 to        and others
                                                               1,518, 1,519 to 9,215, 9,216,
                                                               9,217 and above
``cg_growth.cp_out_128``       Output of 128 bytes after       Hit                                 stage_ops, parse_paths, sweep
                               insertion                                                           and others
``cg_growth.cp_out_129``       Output of 129 bytes from an     Hit                                 stage_ops, parse_paths, sweep
                               input of at most 128                                                and others
``cg_growth.cp_extra_beat``    Output needs more beats than    Hit                                 stage_ops, parse_paths, parser
                               the input                                                           and others
``cg_growth.cp_truncated``     Frame ends inside its headers   Hit                                 parser
=============================  ==============================  ==================================  ==============================

3. Header Processing
====================

3.1 Parse paths
---------------

The default parse program of the reference driver has 51 graph entries, and
every path through it is a chain of these entries. A path is covered entry
by entry: each step of each parsed frame is mapped back to its position in
the default graph, and each position is one bin. Whole paths are not
enumerated, so two paths that differ only in the order of entries already
covered count as covered. Steps of another parse program map to no
position and are not counted. Each way in which parsing can end is a
second point. A thirteenth step cannot occur with the default program,
whose longest stack takes twelve steps, and it shares the parse error bin.
An entry miss cannot occur either, because every state has a catch-all
entry, and it has no bin. The class point takes the header class of every
parse step, whatever the program. The points are listed in the following
table.

=============================  ==============================  ==================================  ==============================
Point                          Samples                         Bins                                Hit by
=============================  ==============================  ==================================  ==============================
``cg_parse_edge.cp_edge``      Default-graph position of each  0 to 50, one bin each               stage_ops, parse_paths, parser
                               parse step                                                          and others
``cg_parse_end.cp_end``        How parsing ended               Accepted, truncated, parse error    stage_ops, parse_paths, parser
                                                                                                   and others
``cg_parse_class.cp_class``    Header class of each parse      Other, IPv4, IPv6, UDP, TCP,        smoke_reduced
                               step                            shim, telemetry
=============================  ==============================  ==================================  ==============================

The reduced build's graph of 16 entries cannot hold the default program,
so the testbench loads the driver's reduced program there. It has 15
entries: Ethernet to IPv4 or IPv6, IPv4 or IPv6 to UDP or TCP, UDP to the
shim on PRS_SHIM_PORT, TCP to the shim on the DSCP match, the shim to the
telemetry header, and a catch-all that accepts in each of the Ethernet,
IP, UDP and TCP states. It therefore parses every header class in at most
five of the six steps, with IPv4 options and TCP options, and records every
header it passes, so that no entry misses. VLAN tags, IPv6 extension
headers and tunnels end the parse at the header in front of them, so a
shim behind them is not found and the frame leaves unchanged. Its entries
are those of the default graph with the same states and keys, so its steps
map to default-graph positions. The shim and telemetry header take
instances 4 and 5, and the 16 containers hold Ethernet words 0 to 3, words 0
and 1 of UDP or TCP, and IP words 0 to 9.

The parser and deparser unit testbenches, which sample none of these
points, check the telemetry block rule of the Datasheet, section 4.3. The
parser's own SystemVerilog reference takes the block from the list of
recorded headers after the walk. The directed tests load a program of coded
headers and send a shim with the telemetry header 4 bytes behind it, a shim
parsed at 8 bytes, a lone shim ahead of a pair, two shims ahead of a
telemetry header, two pairs, a telemetry header ahead of the shim, another
header between the two, and headers recorded after the block in the
instance of the shim or of the telemetry header, then 300 frames of random
header codes. The deparser tests ``dep_block`` and ``dep_block_reduced``
place a lone shim in front of the block in half of the frames and record a
header behind the block in the instance of its shim or telemetry header in
half of them, and check each frame against the model's edit, which takes
the block from the metadata.

3.2 Lookups and actions
-----------------------

Each enabled stage of each frame that reaches the stages is sampled once.
The exact-match point takes the bank and way of the hit, and the ternary
point the number of entries that hit, so that a bin of two or more shows
the priority at work. The operation point is sampled once for every
operation code that executed in the stage. The predicate points are
sampled for every predicate field that enabled an operation or held it.
The points are listed in the following table.

=============================  ==============================  ==================================  ==============================
Point                          Samples                         Bins                                Hit by
=============================  ==============================  ==================================  ==============================
``cg_lookup.cp_em``            Exact-match bank and way        Bank 0 ways 0 to 4, bank 1 ways 0   stage_ops, fw_reasons,
                                                               to 4, miss                          report_stall and others
``cg_lookup.cp_tcm``           Ternary entries that hit        None, one, two or more              stage_ops, fw_reasons,
                                                                                                   report_stall and others
``cg_lookup.cp_source``        Source of the action            Exact match, ternary, default       stage_ops, fw_reasons,
                                                                                                   report_stall and others
``cg_operation.cp_code``       Executed operation code         NOP, SET, COPY, ADD, SUB, SHL,      stage_ops, fw_reasons,
                                                               SHR, MIN, MAX, CTRL, codes 10 to    report_stall and others
                                                               15
``cg_predicate.cp_enabled``    Predicate that enabled an       Always, hit, miss, predicate bit    stage_ops, fw_reasons,
                               operation                                                           report_stall and others
``cg_predicate.cp_held``       Predicate that held an          Hit, miss, never, predicate bit     stage_ops, reset_mid_report
                               operation
=============================  ==============================  ==================================  ==============================

3.3 Stateful ALU
----------------

A stage is sampled here when its program enables the stateful ALU. The
outcome point joins the compare code and the predicate in one value, so
that only the outcomes a compare can give are bins (true is never false,
and false never true). Update code 7 keeps the value, as code 0 does, and
shares its bin. The forwarding point takes, for each frame, the number of
header-slot cycles since the last frame on the same register of the same
stage, up to the stage length of 8 cycles that bounds the read-to-write
distance. A frame's header slot is the cycle in which the beat that issues
it is accepted, which the testbench records. The points are listed in the
following table.

=============================  ==============================  ==================================  ==============================
Point                          Samples                         Bins                                Hit by
=============================  ==============================  ==================================  ==============================
``cg_sal.cp_instr``            Instruction number              0 to 7, one bin each                stage_ops, reset_mid_report
``cg_sal.cp_outcome``          Compare code and predicate      True; equal, not equal, lower,      stage_ops, reset_mid_report
                                                               greater or equal, greater, lower
                                                               or equal, each true and false;
                                                               false
``cg_sal.cp_lo_update``        Update applied to lo            Keep, set, add, subtract, minimum,  stage_ops, reset_mid_report
                                                               maximum, zero
``cg_sal.cp_hi_update``        Update applied to hi            As lo                               stage_ops, reset_mid_report
``cg_sal.cp_output``           Output select                   Old lo, new lo, old hi, new hi      stage_ops, reset_mid_report
``cg_forward.cp_distance``     Slot cycles since the last      1 to 8 (bins cycles[0] to           stage_ops, reset_mid_report
                               frame on the register           cycles[7]), 9 and more
=============================  ==============================  ==================================  ==============================

4. Reports and Errors
=====================

The reason point is sampled for every reason bit of the model's result.
Drop causes cannot be told per frame at the ports, so they are sampled from
reads of the drop counters (RPT_DROP_TOKEN, RPT_DROP_FULL, RPT_DROP_OFF)
that return a nonzero count. Every test reads them when it ends. Receive
errors, truncation and parse errors come from the model's result for each
frame. A malformed keep is early when the model bypasses the frame and late
otherwise. ECC errors are sampled from register reads of IRQ_STATUS,
TBL_STATUS and ECC_UNCORR that show a corrected or an uncorrected error.
The points are listed in the following table.

=============================  ==============================  ==================================  ==============================
Point                          Samples                         Bins                                Hit by
=============================  ==============================  ==================================  ==============================
``cg_reason.cp_reason``        Report reason bits              Latency bucket, depth bucket, new   fw_reasons, report_stall,
                                                               flow, eviction, refresh, upward     reset_mid_report
                                                               and downward crossing
``cg_drop.cp_cause``           Nonzero drop counter read       Token, report FIFO full, reports    fw_reasons, report_stall,
                                                               disabled                            report_rate (token)
``cg_error.cp_kind``           Error of a frame or an ECC      Runt, giant, sideband error,        parse_paths, parser,
                               register read                   malformed keep early and late,      rx_errors, ecc_frames,
                                                               abort, truncated, parse error, ECC  ecc_scrub (ECC)
                                                               single and double
=============================  ==============================  ==================================  ==============================

The report generator also has a unit testbench (``tb_rpt``), which samples
none of these points. It checks every request's outcome (sent, or dropped
for a token, a full FIFO or reports off), every report frame with its keep,
collector and order, and every register read against the C reference
model, which takes one request at a time at the ``i_time_ns`` of its cycle,
with the bucket capped up to the cycle before.
The model holds the token bucket of each collector and takes a full FIFO
from the unit only where the datasheet leaves it open: past RPT_FIFO_BEATS
beats held, or with eight reports held, and up to RPT_FIFO_BEATS + 2 beats
held. The testbench drives the clone beats of every request whose clone
passes the window, in order and at random delays after the request, so
they arrive after later requests. After a wrong outcome the model goes on
from the unit's, so each difference is reported once. The unit's outcome
pulses must add up to the model's counters, and the testbench's own report
reference checks every frame a second time. The tests are listed in the
following table.

================  ========================================================================
Test              Stimulus and checks
================  ========================================================================
rpt_exact         Requests below every limit with clone beats at once, then with clone
                  beats late, reports of every length from one to eleven beats, each
                  matched byte for byte, then a register read of every collector
rpt_backpressure  Random request rates, collectors, clone beat delays and output ready,
                  with buckets of 11 to 63 tokens at 0.03 to 0.25 tokens per ns
rpt_drops         Reports off, a bucket of 12 tokens with no refill taken by two reports
                  of five beats and two of one, a request in every cycle with the output
                  held, and reports 16 cycles apart with the output held, whose first
                  drop must follow exactly (RPT_FIFO_BEATS + 2) / b reports of b beats for
                  b of 1, 2, 3, 5 and 11
rpt_rate          A request in every cycle over four collectors for 100,000 requests of
                  one to six beats, each collector's beats within 1% of its setting
rpt_rate_single   A request in every cycle to one collector for 100,000 requests of one
                  beat with a bucket of one token, then 100,000 of one to eleven beats
                  with a bucket of eleven, its beats within 1% of the setting
rpt_rate_burst    A request in every cycle to one collector at 0.07 tokens per ns for
                  100,000 one-beat requests with a bucket of one token, then 100,000
                  two-beat requests with a bucket of two, its beats within 1% of the
                  setting, then requests of one to three beats to a bucket of one token
rpt_reset         A reset in the middle of a report, and a request and register reads in
                  the first cycles after it
================  ========================================================================

The top-level tests ``report_rate_burst1`` and ``report_rate_burst2`` send
100,000 frames, one a cycle, each raising a report of one beat (60-byte
frames, REPORT_BITMAP 0) or of two beats (128-byte frames, REPORT_BITMAP
0xFFC0) to buckets of exactly that many tokens at 0.07 tokens per ns. Every
frame must raise a report of that length, and the report beats that leave
must be within 1% of the burst plus the beats earned between the first and
last egress time. ``report_rate`` does the same for reports of two beats to
a bucket of eight tokens at 0.05 tokens per ns.

At full size rpt_drops meets the first drop after 21 reports of 118 bytes
(one beat), and after 20 reports of 129 and of 234 bytes (two beats). The
top-level test ``fill_reduced`` meets only the two-beat case (section 7).

The receive unit testbench (``tb_rx``) and the telemetry unit testbench
(``tb_tmd``) check their units against references of their own. The
directed run of ``tb_rx`` ends with GIANT_LIMIT at 16,383 and frames of
16,383 to 20,000 bytes, ended by their last beat, by an empty last beat and
by an abort, and one frame of 129 full beats ended by a beat with no kept
byte. Every frame past 16,383 bytes must be counted as a giant with a late
error (section 3.1 of the datasheet). ``tb_tmd`` sends frames of unknown
header-path length, with length 0 and other lengths, on every port at an
MTU of 16,383 and at smaller ones, with a bitmap that gives no word, and
behind a hop count of 0 and a hop_ml mismatch. Each must take the first
case of the datasheet's table that applies (section 6.4), which is the MTU
case unless an earlier one does.

Sink frames and the reports of one to eleven beats are sampled from the
model's report for each frame. A report with the sink reason is the export
of a stripped frame, and the clone length in its header gives the end of the
telemetry block (section 9.1 of the datasheet). The outcome of a sink frame,
stripped or sink error, is the telemetry case of the model's record. The
points are listed in the following table.

=================================  ==============================  ==================================  ==============================
Point                              Samples                         Bins                                Hit by
=================================  ==============================  ==================================  ==============================
``cg_report_beats.cp_beats``       Beats of every report           1 to 11, one bin each               sink_exports
``cg_sink_export.cp_block_end``    Block end of an export          First beat, 129 to 256, 257 to      sink_exports, sink_latency
                                                                   1,152, tenth beat (1,153 to
                                                                   1,264)
``cg_sink_export.cp_watch``        Flow watch reasons with the     Export alone, with reasons          sink_exports
                                   export
``cg_sink_outcome.cp_outcome``     Telemetry case of a sink frame  Stripped, sink error                sink_exports
=================================  ==============================  ==================================  ==============================

The export and report-rate tests of sink mode are listed in the following
table. Each sink frame is on an egress port set in SINK_PORTS, every output
frame and report is checked against the model and dissected by tshark, and
every test ends with the sink counters read against the model.

==================  ========================================================================
Test                Stimulus and checks
==================  ========================================================================
sink_exports        Five exports of each length from one to eleven beats behind IPv4 and
                    IPv6 with UDP and TCP carriers, the longest behind IPv6 extension
                    headers with the shim at byte 174, 16 cycles apart to collector 0, with
                    transit frames and two sink errors among them. Every export must leave
                    byte for byte and in sequence, with the beats the generator computes
                    from the datasheet. Then sink frames on frozen time that raise every
                    flow watch reason, alone and several together, each sending one
                    report with the sink reason and the reasons the generator expects.
sink_report_rate    100,000 back-to-back sink frames of 16 flows whose exports take 1, 2,
                    3 and 6 beats, to collector 1 at 0.05 beats per ns with a burst of 16.
                    The report beats that leave must be within 1% of the burst plus the
                    beats earned between the first and last egress time, every report a
                    model report in order with the next sequence number.
sink_report_stall   3,000 sink frames of two to five beats, each at least a beat longer
                    than its export, sent with the report port ready and again with it
                    held low for 2,500 cycles in every 3,000. Each frame's latency and
                    the output rate must be the same both times, and the exports dropped
                    for a full FIFO must be counted.
sink_sweep          Sink frames of 60 to 300 bytes, byte by byte, each with the deepest
                    block that fits the received frame. The rate on received bytes must
                    reach 200 Gb/s with every frame checked. Exports go to collector 0 at
                    0.9 beats per cycle with a burst of 16, so they are dropped for
                    tokens alone.
sink_latency        Isolated frames of 64 to 1,500 bytes whose blocks end in the first
                    beat, around byte 256 and in the tenth beat, first with SINK_PORTS
                    clear and then set. Every sink frame must leave within 96 cycles and
                    within 2 cycles of the same frame as a transit frame.
==================  ========================================================================

The edit, error and reset tests of sink mode are listed in the following
table, with the same checks.

==================  ========================================================================
Test                Stimulus and checks
==================  ========================================================================
sink_round_trip     Frames as a source receives them (IPv4 and IPv6, UDP and TCP
                    carriers, plain and inside VXLAN and GENEVE, UDP checksum zero and
                    nonzero), instrumented as a source sends them, passed through one to
                    six transit hops of the model with varied bitmaps (as many as the MTU
                    allows on port 3), then sent into the block as sink frames. Every
                    output must equal the frame the source received, byte for byte.
sink_blocks         Blocks ending in the first beat, before, at and past byte 256, in the
                    tenth beat and at the frame's last byte, behind IPv4 and IPv6, UDP
                    and TCP carriers and VXLAN and GENEVE tunnels.
sink_errors         Shim lengths 0 to 2, blocks past the header-path length and past a
                    received frame shorter than its IP length, shim type or telemetry
                    version other than 1. SINK_ERR and SINK_STRIP must match the model.
sink_mixed          Transit and sink frames interleaved on one port, the sink bit set and
                    cleared by CTRL operations, SINK_PORTS on some ports only, and a table
                    write racing the frames.
sink_late           Sink frames with a giant or late keep error: stripped, ``o_m_err`` on
                    the last beat, and the export sent.
sink_reset          A reset in mid sink frame on s_axis, on m_axis and on r_axis, each
                    followed by a frame and a register access in the first cycle that the
                    port accepts.
==================  ========================================================================

5. Ports and Reset
==================

The backpressure point is sampled in every cycle in which an output holds
its valid against a low ready. The reset point is sampled in the first
cycle of each reset after the first, once for every kind of slot in flight.
The testbench sees slots only through the ports, so a kind is taken as in
flight as follows:

* Frame, when a frame has issued its header slot and not yet reached its
  egress time sample.
* Table command, when a TBL_CMD write completed after the reset sweep
  within the last 160 cycles and no later TBL_STATUS read showed it done.
* Scrub, when CTRL.scrub_enable is set with a SCRUB_INTERVAL of 64 cycles
  or less, so that the header path always holds a scrub slot.
* Bank switch, when a BANK_SWITCH write completed within the last 160
  cycles and no later STATUS read showed it done.
* Empty, when none of these holds, the sweep has ended and no frame or
  report is in flight.

The points are listed in the following table.

=============================  ==============================  ==================================  ==============================
Point                          Samples                         Bins                                Hit by
=============================  ==============================  ==================================  ==============================
``cg_backpressure.cp_m_axis``  Frame output stalled            Hit                                 stage_ops, parse_paths, parser
                                                                                                   and others
``cg_backpressure.cp_r_axis``  Report output stalled           Hit                                 report_stall, reset_mid_report
``cg_backpressure.cp_axil_b``  Write response stalled          Hit                                 axil
``cg_backpressure.cp_axil_r``  Read data stalled               Hit                                 axil
``cg_reset.cp_slot``           Slot kind at a reset            Frame, table command, scrub, bank   stage_ops, reset_mid_report,
                                                               switch, empty                       reset_mid
=============================  ==============================  ==================================  ==============================

The reset tests check every port around each reset against the Datasheet,
section 12. A port monitor of the testbench takes the ready of each input
port (s_axis, AW, W, AR), the valid of each output port (B, R, m_axis,
r_axis) and ``o_irq`` in every cycle. It fails the test when one of them is
high from the first cycle in which ``i_rst_n`` is low (cycle *A*) up to and
including the cycle in which the units leave reset (cycle *R* + 2, where
*R* is the first cycle with ``i_rst_n`` high), or for ``o_s_tready`` up to
the end of the reset sweep (cycle *R* + 16,386). A second reset that falls
before the ports open keeps them closed until RST_LAT cycles after its own
release. The monitor also counts, for each port, the resets at which its
partner drove its valid or ready in cycle *A* - 1 or *A*, and those at
which the block offered a transfer in cycle *A* - 1. In these tests the
AXI4-Lite master presents a write and a read in cycle *A*, as a master
that shares the reset can, and every transfer of a lost access is ignored.
The tests are listed in the following table.

=================  ==============================  ===========================================
Test               Builds and seeds                Stimulus and checks
=================  ==============================  ===========================================
reset_mid          tb (14), tb_reduced (81)        Two resets of 4 and 3 cycles with the input
                                                   and the output in mid-frame, the input
                                                   held valid through the first. A register
                                                   write and a frame are presented in cycle
                                                   *R*, the sweep must end within 16 cycles
                                                   of 16,384 and the frame must be accepted
                                                   as it ends.
reset_mid_report   tb (20, 1, 41 to 44),           Resets of 2 to 8 cycles (two, or four with
                   tb_reduced (82, and 83 with     ``+RESETS=4``) under frames, reports, table
                   four resets)                    commands, a bank switch and register
                                                   accesses. In the first round the output,
                                                   the report stream and both AXI4-Lite
                                                   response channels are held with ready low
                                                   into the reset, each offering a transfer.
                                                   Every port must meet its partner's traffic
                                                   at some reset, and every output port must
                                                   offer a transfer at some reset.
reset_first        tb (26), tb_reduced (84)        Power-on, then resets of 1, 2, 3 and 7
                                                   cycles under traffic, and a pulse of one
                                                   cycle followed one cycle later by a pulse
                                                   of two. Odd rounds hold the output, report
                                                   and response channels into the reset. From
                                                   cycle *R* a frame and a register write, a
                                                   read or both are presented. AW, W and AR
                                                   must be accepted in *R* + 3, B offered in
                                                   *R* + 9, R in *R* + 9, or *R* + 13 behind a
                                                   write ready in the same cycle, and the
                                                   frame accepted in *R* + 16,387. Its first
                                                   beat must be the first ``o_m_tvalid`` after
                                                   the release, at most 96 cycles after it was
                                                   accepted. The first report must follow the
                                                   first frame sent after the programs are
                                                   loaded. The frames, the reports and the
                                                   register values are checked against the
                                                   model, including a register read in cycle
                                                   *R* that must return its reset value.
=================  ==============================  ===========================================

On the RTL before the reset tree (commit dbd0281) all four reduced runs
fail as they should: the ready and valid outputs are still high in cycle
*A*, AW, W and AR are accepted in *R* + 1, B is offered in *R* + 7, R in
*R* + 11 and the input opens in *R* + 16,385. With the reset tree,
``reset_first`` and ``reset_mid`` pass on both builds. Every run of
``reset_mid_report``, the six full-size seeds and both reduced runs, stops
at its first reset, where the RTL assertion ``a_awvalid_held`` or
``a_arvalid_held`` of mi_csr_axil fails at the end of cycle *A*. That
reset holds both response channels with ready low, so register accesses
wait at AW or AR when it falls. The runs stand in the known failures.

The maintenance point is sampled once for each table command that finds a
frame presented at the input before its TBL_STATUS read shows it done, and
once for each run of input traffic that lasts a whole SCRUB_INTERVAL at its
reset value (4,096 cycles) with CTRL.scrub_enable set, so that a scrub slot
must have met the frames. It is listed in the following table.

=============================  ==============================  ==================================  ==============================
Point                          Samples                         Bins                                Hit by
=============================  ==============================  ==================================  ==============================
``cg_maintenance.cp_kind``     Maintenance met by frames at    Table command, scrub at the reset   sweep_maint
                               the input                       interval
=============================  ==============================  ==================================  ==============================

The ports show a full report FIFO through RPT_DROP_FULL, and a full delay
line when ``o_s_tready`` holds the input off with fewer than HRF_DEPTH
frames started and no maintenance pending. They cannot show a full
header-result FIFO in the reduced configuration, because DL_BEATS equals
HRF_DEPTH there and every frame takes at least one beat, so the two limits
are reached together. The FIFO point
is therefore the one point that reads the RTL. It takes the used count of
the report FIFO (``u_rpt.u_queue``), the delay line (``u_delay_line``) and
the header-result FIFO (``u_hrf``) in every cycle outside reset and is
sampled once each time a count reaches the configured depth. The test
``fill_reduced`` also takes the latest counts from it to check the input
hold-off rule (section 7). The netlist build of ``make gate`` has no such
paths and does not sample it. The point
is listed in the following table.

=============================  ==============================  ==================================  ==============================
Point                          Samples                         Bins                                Hit by
=============================  ==============================  ==================================  ==============================
``cg_fifo_full.cp_fifo``       FIFO whose used count reached   Report FIFO, delay line,            fill_reduced
                               its depth                       header-result FIFO
=============================  ==============================  ==================================  ==============================

6. Pending Commands and Bit Flips
=================================

The refusal point is sampled by ``refuse`` for each write that lands in the
earliest cycle in which a write can meet TBL_STATUS.busy or
STATUS.switch_pending, or in the last cycle in which a read sees the bit
high. Every such write is refused, except a TBL_CMD write during a bank
switch, which is accepted, and each response is checked against that rule
and against the model. The test times each command from the bit it reads
and repeats the command for every access. A read performed two cycles after
the command's write must see the bit (datasheet, section 14.1), so the test
fails when its reads first see it later. A write is performed no earlier
than seven cycles after the write before it (same section), and the test
checks this with two writes presented in one cycle. The earliest cycle a
write can meet is therefore seven cycles after the command, or the first
cycle in which the bit reads high if that is later, and the test fails when
a write aimed at it or at the last cycle does not land there. No write can
be performed in the cycles before, where the test only checks with reads
that the bit is high from two cycles after the command. The mi_csr unit
testbench also compares ``o_switch_pending`` with its model in every cycle,
and its accesses pass the same slave, so no testbench performs a write in
cycles 2 to 6 after a command.
The flip point is sampled by ``ecc_race`` once the logs have been checked
after a flip that met a table write of its word (in the cycle at whose end
the write stores the word, and in the cycle after) or frame reads of it.
``ecc_race`` writes a stateful ALU word. ``ecc_race_tables`` does the same
for an exact-match way, a ternary result, an action program and a flow
record, each of which the race frames read after every write, and samples
the table point once both flips of a count have been checked. It then
places a flip in another record of the flow-record word, and in the record
itself, before a write of that record, which must log it. After each step
the ECC log, ECC_UNCORR, IRQ_STATUS and ``o_irq`` are compared with the
model, and IRQ_STATUS and ECC_UNCORR are cleared. On the reduced build,
``fw_word_errors`` sends one flow-watched frame after each set of flips in
the records of its word (one other record, two records with one kind of
error, both kinds, and the frame's own record among them) and checks the
same registers, the frame's report and an indirect read of all four
records. Two more sets of flips are met first by an indirect read of one
record, which must log the word and leave it, and then by that record's
frame. It samples no cover point.

``ecc_em_row`` holds the race key in ways 1 and 3 of one exact-match row,
each copy with its own action data, so the way that hits shows in the
frames. It flips both ways (single and single, single and double, double
and double, and a double below a single), sends frames that look the row
up and reads each of the five ways of the row indirectly. The frames, the
stage's hit and miss counters and the registers above are compared with
the model after the frames and after each read, and the pair of flip
counts is then sampled. On the reduced build, ``ecc_em_scrub`` holds the
race key in ways 1 and 3 of its bank 1 row, with its bank 0 row empty,
flips both ways (each pair of single and double flips), and between frames
that look the row up it lets the scrub walk pass every table once. A scrub
slot reads one way, so each bad way is its own event, and the later
lookups log only an uncorrectable way that the scrub left in place. The
walk reads the ways of a row from way 0 up (datasheet, section 11), so the
model scrubs way 1 before way 3, and the test fails unless ECC_ADDR and
ECC_INFO then match the model and name way 3. The frames, the hit and miss counters and the registers above are
compared with the model after the frames, after the walk and after an
indirect read of each way, and the pair of flip counts is then sampled.
No full-size test puts the walk on a row with two bad ways, because at full
size the walk comes back to a row only after 2,335,744 cycles at the
shortest interval, so the way order of the walk is checked for bank 1 of
the reduced build only.
Also on the reduced build, ``fw_word_race`` flips record 2 of flow-record
word 0 in the cycle at whose end a flow-watched
frame of record 1, or a table write of record 1, stores the word, and in
the cycle after, while double flips wait in records 0 and 3. The ports do
not show the store cycle, so the test measures it from the table RAM word
with no flip, as ``ecc_race`` does for a table write. The datasheet does
not give the cycle in which a frame or a table write reads a flow-record
word, so no test places a flip in the read cycle or between it and the
store cycle. The access, the
records of the word read indirectly and a frame that writes the word back
are each followed by the same checks, and the point is sampled at the end
of the step. The points are listed in the following table.

=================================  ==========================  ==================================  ==============================
Point                              Samples                     Bins                                Hit by
=================================  ==========================  ==================================  ==============================
``cg_refuse.cx_access_cycle``      Access and cycle            TBL_CMD, TBL_INDEX and TBL_WDATA    refuse
                                                               while busy, BANK_SWITCH, TBL_CMD
                                                               and a bank write while a switch
                                                               is pending, each in the earliest
                                                               reachable cycle (seven cycles
                                                               after the command) and the last
                                                               cycle
``cg_ecc_race.cx_meeting_flips``   Flip and what met it        Single and double flip, each        ecc_race
                                                               against a table write and against
                                                               frame reads
``cg_ecc_table.cx_table_flips``    Table and flip met by a     Exact-match way, ternary result,    ecc_race_tables
                                   table write                 action program and flow record,
                                                               each with a single and a double
                                                               flip
``cg_ecc_flow_word.cp_flips``      Flip in another record of   Single, double                      ecc_race_tables
                                   a flow-record write's word
``cg_ecc_em_row.cx_low_high``      Flips in two ways of one    Single and double flip in the       ecc_em_row
                                   exact-match row             lower way, each with a single and
                                                               a double flip in the upper way
``cg_ecc_em_scrub.cx_low_high``    Flips in two ways of a      As ``cg_ecc_em_row``                ecc_em_scrub_reduced
                                   bank 1 row, met by the
                                   scrub walk
``cg_ecc_flow_race.cx_meeting``    Flip in another record of   Frame and table write, each in the  fw_word_race_reduced
                                   a flow-record word, and     store cycle and the cycle after,
                                   the access that met it      with a single and a double flip
=================================  ==========================  ==================================  ==============================

The flow watch also has a unit testbench (``tb_fw``), which samples none of
these points. Its tests (fw_directed, fw_random, fw_random_seed2, fw_b2b,
fw_ecc and fw_reset, and the directed, random, b2b and ecc tests of the
reduced build) place a frame, a table slot, a scrub slot or an empty slot
on the unit's input in every cycle. Each slot is run through the C
reference model in input order, and the testbench checks against it every
report decision (report, reasons and collector), every table read of a
flow record or a hysteresis entry with its ECC flags, the ECC flags of
every scrub slot, and every error event in order. The collector is the one
named by the frame's control word. The ecc tests flip one or two code bits
in records of a word that no access has in flight and give the model each
flip with its syndrome from the testbench's SECDED reference. The datasheet
does not give the data of a table read of a flow record with an
uncorrectable error (section 11), so that data is not checked. The unit's
own SystemVerilog reference runs beside the model as a second check, and
the two agree on every other slot of the ten tests.

7. Tests Added for the Plan
===========================

Three top-level tests exist to reach bins that the feature tests leave
open. They are listed in the following table.

===============  ======================================================================
Test             Stimulus
===============  ======================================================================
parse_paths      Frames for every entry of the default parse graph (no, one and two
                 VLAN tags, 802.1ad, IPv4 and IPv6 with other protocols, every
                 extension header order, TCP with and without the DSCP shim, VXLAN and
                 GENEVE with every inner header), VXLAN frames whose insertion point
                 moves from byte 104 to 144 in steps of 4, a frame for every hop word
                 count, and an IPv6 extension header that runs past byte 256
stage_ops        Stage 0 holds one key in every exact-match bank and way, two
                 overlapping ternary entries and programs with every operation code
                 under every predicate kind. Stage 1 runs one of the eight ALU
                 instructions, chosen by queue ID, on register 0 for every frame, with
                 runs of one-beat frames for the short distances. The test ends with a
                 reset while the header path is empty.
sweep_maint      The frames of sweep, 60 to 300 bytes with 12 words inserted, sent 30
                 times back to back with the scrub on at its reset interval and a
                 stateful register write after every 1,000 frames. Every frame is
                 checked against the model, and the output must carry at least
                 200 Gb/s with no frame lost. The writes go to stages that no
                 frame uses, so the test covers throughput with maintenance
                 slots, not ordering. The output is the bottleneck, so the input
                 cycles that maintenance takes do not show in its figure.
===============  ======================================================================

The walk reaches the flow records after the scrub slots of every stage, so
at full size, with six stages, it needs 129,600 slots or 2,073,600 cycles
at the shortest SCRUB_INTERVAL of 16 cycles, and no register shortens the
walk. The walk tests therefore run in ``make test`` on the reduced build
(``tb_reduced``, one stage), where the walk reaches the flow records after
240 slots. The full-size versions take 15 to 22 CPU minutes each, past
the 900-second limit of a test in ``make test``, so they are run by name
and are not counted by ``make coverage``. Both passed at full size (1,346
and 1,338 CPU seconds), and fw_ageing measured the walk's arrival at the
flow records 2,073,688 cycles after the scrub was enabled. After fw_ageing
was changed to enable the walk once its flows are in, both passed again by
name on the tree of commit 518e725, in 1,142 and 1,134 CPU seconds. The
RTL, the testbench and the model changed after that. On the tree of
commit a7d3d6b, whose RTL, testbench and model are those of release 1.0,
both passed by name again, in 928 CPU seconds each, and fw_ageing
measured the walk's arrival 2,073,704 cycles after the scrub was enabled.
After ``make tb``, each is started from the top of the tree as
``build/tb/Vtb +verilator+rand+reset+2 +TEST=<test> +SEED=<seed>
+verilator+seed+<seed>`` and passes with a line ``TEST PASSED``. The
programs and record indices of both tests follow from the configured stage
and record counts. The tests are listed in the following table.

===========================  =====  =============================================================
Test                         Seed   Stimulus and checks
===========================  =====  =============================================================
fw_ageing (by name)          803    Six flows are created, and time is then held in the second
fw_ageing_reduced            61     half of the report-time wrap (FW_TIME_SHIFT 3, FW_REFRESH
                                    2^29) while the walk passes flow-record words 0 to 2. Two of
                                    the flows are aged exactly 2^29 time units and one unit less
                                    when the walk passes. The records are read against the
                                    model. After the wrap the four idle flows, at an apparent age
                                    of 12 units, must raise a refresh by the refresh_due mark
                                    alone, and a flow new in the window raises none.
fw_scrub_frames (by name)    804    One-beat frames run back to back on eight flows of
fw_scrub_frames_reduced      62     flow-record words 0 and 1, each refreshed about every 32
                                    cycles (FW_REFRESH 96 ns), while the walk scrubs words 0 to
                                    4. A single-bit error waits in word 3 and a double-bit error
                                    in word 4. Every frame, report, record and ECC log register
                                    is checked against the model's serial execution.
===========================  =====  =============================================================

The register map of a build with fewer stages is tested by
``stage_map_reduced`` (seed 63) on the reduced build. It writes and reads
the register page, the four ECC_LOG registers of each of the five RAMs and
the hit and miss counters of all six stage slots, the ECC_LOG registers of
RAM 30 and ECC_UNCORR. The present stage is written first and read again
after every access to an absent stage, so an absent page that aliased a
present one would show. Every response and read value is checked against
the model, and the model itself must refuse every access to an absent
stage.

The test ``smoke_reduced`` (seed 65) runs on the reduced build and is the
test that ``make gate`` runs on the reduced top's netlist, where its build
does not fit in memory here (Implementation, section 5.4), and on the
reduced top with one unit at a time as its netlist. Its frames carry
the telemetry block behind UDP and TCP over IPv4 and IPv6, with IPv4 and
TCP options, take every accepting path of the reduced program without a
block (UDP and TCP without the shim, ICMP over IPv4 and IPv6, ARP), bring
a shim behind a VLAN tag, an IPv6 extension header and VXLAN, which the
reduced program does not reach, insert every hop word count from 0 to 12
on UDP and TCP over IPv4 and IPv6 in turn, grow a frame from 125 to 129
bytes, and end two frames inside their headers. The test then writes and
reads the inactive parse bank at the edges of the map: PG_NEXT of the last
entry and CMAP of the last container with every bit set, the first entry
and container past them, and the last word in front of CMAP. It loads a
program that takes one step for each VLAN tag and sends stacks of four,
five and six tags, so that the last needs a seventh step. The driver's
reduced program takes five of the six steps, so only this program reaches
the sixth step and the step limit. The three-bit instance fields are
checked by reading them back, not by their effect on the header-valid
metadata. Every frame and
register access is checked against the model, whose responses must also be
the ones the specification gives for the build. Because a netlist run
keeps no coverage, the test itself fails unless a header of every class
was parsed and an insertion of every word count from 0 to 12 was made.

The test ``fill_reduced`` (seed 66) fills the report FIFO, the delay line
and the header-result FIFO of the reduced build. With the report port held
not ready, sixteen frames that each raise a report arrive one at a time,
and RPT_SENT and the three drop counters are read after each. Tokens are
plentiful, reports are enabled and the reports are placed far more than 16
cycles apart, so a report of b beats must be placed exactly when the beats
placed before it and b are at most RPT_FIFO_BEATS + 2, and dropped and
counted in RPT_DROP_FULL otherwise (datasheet, section 9.2). The reports
that leave once the port is released must be the placed ones, in order and
with consecutive sequence numbers. The model is then told of the drops, and the counters and sequence
numbers are compared with it. The output is then held not ready while
frames of one kind arrive back to back with no maintenance pending:
nine-beat frames (1,025 to 1,100 bytes), then two-beat frames, then
one-beat frames. ``o_s_tready`` must stay high until DL_BEATS beats or
HRF_DEPTH frames have been taken, no output beat may leave, and the input
must then hold the frames off with no more than DL_BEATS + 54 beats and
HRF_DEPTH + 11 frames taken (datasheet, section 3.5). Once the input is
held off, the delay line must hold DL_BEATS - 1 beats when a frame is open
at the input, because its newest beat waits in the receive unit, and
DL_BEATS otherwise, unless the header-result FIFO holds HRF_DEPTH results.
The nine-beat and two-beat frames are held off with fewer than HRF_DEPTH
frames started, which only a full delay line explains, and the test fails
unless the nine-beat frames are held off inside a frame and the two-beat
frames between frames, so that both cases of the rule are met. The one-beat
frames are held off only once HRF_DEPTH have started. After the output is
released, the frames that had fully arrived must leave with no idle output
cycle between their beats, as the specification's section 3.3 gives for
waiting frames, and every frame is checked against the model. The used
counts of the delay line and the header-result FIFO must reach their depths
in the two-beat and one-beat phases. The datasheet gives only upper bounds
for the beats and header results that the deparser takes ahead of a held
output, so the test cannot predict from the ports the cycle in which
``o_s_tready`` falls. It checks the rule through the used counts once the
input is held off, and prints the beats and frames taken. The model holds
none of the three FIFOs, so the test checks them through the drop counters,
``o_s_tready``, the order of the reports that leave and the used counts.
The test fails unless the FIFO point of section 5 saw each FIFO reach its
depth. Run by name through ``dv/run_tests.py --only``, the input took 24
and 28 beats beyond DL_BEATS and 11 frames beyond HRF_DEPTH in its three
phases. Its reports all have two beats, so the five-report case of the
report FIFO is not met at the top level, and neither is the full-size
figure of 20 reports, because the test raises 16 reports. Its frame counts
and its two-beat phase suit the reduced sizes. Run by name on the full-size
build, the test fails its own checks, because sixteen reports do not fill
the report FIFO there and two-beat frames reach HRF_DEPTH frames together
with DL_BEATS beats.

The test ``ecc_em_scrub_reduced`` (seed 67) is described in section 6. On
the reduced build the walk passes every table in 304 slots (4,864 cycles at
the shortest interval), so each of its four steps lets the walk pass once,
from a place halfway between the end of the exact-match words and the end
of the walk.

The test ``fw_spacing_reduced`` (seed 68) sends one-beat frames of flows
whose records share one flow-record word, with every gap of 0 to 6 idle
header slots between consecutive frames. The generator gives four flows on
records 4 to 7 and four elsewhere, and the test takes the four flows of one
word from the model's hash of their IPv4 destination and source. Each flow
runs a cycle of seven bucket steps (FW_LAT_SHIFT 10, FW_DEPTH_SHIFT 6, a
delta of 2 for both) that reports on four of them. Every step behind a
report raises something other than what it would raise had it missed the
record rewritten by that report, and the test fails unless the model
raises exactly what each step intends. The steps run on one flow (28
frames at each gap) and on two, three and four flows in turn (16 frames at
each gap). At each gap, and once for each delay of 0 to gap cycles of the
first command, a stream of flow 0 stepping and flow 1 holding its stored
buckets then meets four table commands, each issued as soon as the one
before has completed: a write of flow 1's record with its depth bucket
raised by 3, a read of flow 0's record, a write of flow 3's record and a
read of flow 1's record. The frames of a flow differ only in their queue
ID, which the report header carries, so every report names its frame. The
place of each command among the frames is found as in the table race
tests, and a read fits only a place at which the model reads the data the
block returned. Exactly one frame of flow 1 must report behind the write,
and every record of the word is then read. Last, the scrub walk runs at
the shortest interval, and at each gap, in one pass of the walk for each
delay of 0 to gap cycles, the four flows run in turn from before the walk
reaches the flow records until a single-bit error placed in the next word
has been logged, so the scrub of the shared word falls among the frames. Every frame, report, read, counter and ECC log register is
checked against the model, and the test fails unless every gap from 0 to 6
was met both by a frame behind a rewrite of its own record and by a frame
behind a rewrite of another record of the word. The ports do not show
where a command or a scrub falls within its gap. A read that misses the
rewrite of the frame just ahead of it therefore fits an earlier place and
passes, as does a frame that misses a table write and whose own write-back
keeps it, and the write of flow 3, which has no frames in the stream, is
checked only by the read that follows the stream.

The test ``tbl_index`` (seed 71 at full size, 72 as ``tbl_index_reduced``)
first writes valid entries into every exact-match way that a refused
index could reach, then sends, as a write and as a read, every
exact-match command that the specification refuses: index bits 6:3 set, a
way above 4 and a row at or past the rows of the bank. TBL_STATUS,
TBL_RDATA and every way that the refused commands could alias are read
back and compared with the model.

The test ``sal_range_reduced`` (seed 73) sends a stateful ALU output to a
container past the 16 of the reduced build and then to the last container,
each used as the User word and as the flow hash word, and checks that the
first writes nothing. At full size the six-bit field always names a
container that exists.

Three tests rewrite the shim, telemetry header and free entries of the
reduced parse program, and check every frame and, after each program, every
counter against the model, which takes the telemetry block as the first
shim whose next recorded header is a telemetry header 4 bytes behind it
(section 4.3). ``shim_reuse_reduced`` (seed 74) records a header behind
the telemetry header first in the instance of the telemetry header and then
in that of the shim. Both leave the block where the parse found it, so the
frames are edited and counted as without the later header.
``shim_length_reduced`` (seed 80) sends every frame under five programs:
the shim parsed at 4 bytes, at 8 bytes, at 8 bytes followed by a shim of 4
bytes in a spare instance and the telemetry header, at 4 bytes followed by
a header of no bytes in a spare instance and the telemetry header, and at
4 bytes followed by a telemetry header parsed at 4 bytes, too short for a
block. Eight of its frames carry a shim word and one other word in front
of the block, laid out so that a telemetry header taken 8 bytes behind the
front shim would be processed. Only the first and third programs give a
block. ``shim_unknown_reduced`` (seed 81) takes the local
Ethernet type (0x88B5) to the shim, and sends such frames and IPv4 frames
of 150 to 9,000 bytes around MTUs of 200 and 2,000. Frames of more than
two beats behind the local type have no known header-path length and must
take the MTU case whatever their length (sections 3.4 and 6.4), with rhc
0, a hop_ml mismatch, a bitmap of no word and a shim length of 243 beside
them. The three tests fail on the RTL before the shim offset was carried
in the frame metadata and the unknown length was checked.

Four tests check register access rules and table commands against the
model, and also hold the model's own responses to the ones the datasheet
gives. ``tbl_errors_reduced`` (seed 69) writes live data to one entry of
every table and then issues every kind of command that the datasheet
refuses (section 10.1): operations 2 and 3, table codes 7 to 15, stages
beyond the last for codes 0 to 4, exact-match ways 5 to 7, each of index
bits 6:3, rows beyond the reduced bank, and indices beyond every other
table. Each one is placed so that it would alias a live entry if upper bits
were dropped. Every refused command must show the error in the first
TBL_STATUS read after its write response and leave TBL_RDATA and every
entry unchanged, and the flow-record and hysteresis commands must be
accepted with any stage number. ``reg_rules_reduced`` (seed 70) sends the
stray beats of ``rx_errors`` alone, which must be counted in RX_DISCARD
and leave IRQ_STATUS clear, and then its receive-error frames (without the
frame longer than the reduced delay line). It then writes and reads every address 1 to 3 bytes past
eleven registers, writes every kind of read-only register, reads the three
write-only registers, writes TBL_CMD, COUNTER_CLEAR, BANK_SWITCH,
IRQ_STATUS and ECC_UNCORR with partial strobes, and writes zero to
COUNTER_CLEAR, BANK_SWITCH and IRQ_STATUS. The counters, STATUS,
TBL_STATUS, TBL_RDATA and IRQ_STATUS are read against the model after each
group, so an access that was refused in its response but acted on shows.
``reg_meet_reduced`` (seed 76) presents a write and a read of one register
with the read from three cycles before to three cycles after the write, on
nine read-write registers, three times. The read must return the value
before the write when the slave performed it first, and the written value
otherwise, including when both complete in one cycle (section 14.1). The
test fails unless at least one pair completed in one cycle and one read
was performed first. ``sweep_command`` (seed 25, full size) and
``sweep_command_reduced`` (seed 77) write a table command during the reset
sweep, from the first cycle after reset: a stateful ALU write of the last
word of the last stage after power-on, and a flow-record write of the last
record after a second reset. TBL_STATUS must read busy alone, and STATUS
the sweep and the table busy, in every read performed before the sweep
ends, and the entry must then read back as written (section 12).
``oversize_reduced`` (seed 78) sends frames with no IP header of 16,256 to
17,000 bytes, around the limit at which the received length saturates,
first under the reset GIANT_LIMIT and then under a limit of 16,383. The
model takes frames of up to 144 beats, and every byte of each frame must
leave. A frame whose received length saturates is a giant under both
limits, so it leaves with ``o_m_err`` and is counted in RX_GIANT (sections
3.1 and 3.3). The same run sends frames of 400 and 600 bytes whose IPv4
total length or IPv6 payload length gives a header-path length of 1,014,
exactly 16,383, and past 16,383, one of them with a telemetry block. A
program copies MD_LENGTH and MD_STATUS over the destination address, so
the saturated MD_LENGTH of 16,383 and the length flags leave in the frame
(section 3.4), and the telemetry frame takes the MTU case. No frame past
16,383 bytes with an IP header or a telemetry block is sent. ``out_fields_reduced`` (seed 79)
sends the frames of ``rx_errors`` twice, first with input gaps and output
backpressure, and checks on every output beat that the data bytes outside
``o_m_tkeep``, ``o_m_eg_port`` and ``o_m_qid`` after the first beat and
``o_m_err`` before the last beat are zero (section 3.3). The output sink of
every test makes the same checks, and this test adds input gaps and output
backpressure on frames with receive errors. ``util_zero_reduced`` (seed 75)
runs the frames of ``util_qavg`` with UTIL_INTERVAL 0, which acts as an
interval of one cycle (section 14.4), so the utilization average is
updated in every cycle. These seven tests sample no cover point of their
own. Run by name on the full-size build (``build/tb/Vtb`` with the test's
plusargs), tbl_errors, reg_rules, reg_meet, out_fields and util_zero
passed before the datasheet change above.

The points that the reduced tests check are listed in the following table.

====================================================  =================================
Point                                                 Test
====================================================  =================================
Record marked refresh_due by the walk at an age of    fw_ageing_reduced
exactly 2^29 time units, none at 2^29 - 1
Refresh after the report-time wrap by the mark alone  fw_ageing_reduced
Flow-record scrub with a single and a double-bit      fw_scrub_frames_reduced
error, frames back to back on the words scrubbed
Page, ECC_LOG and counters of an absent stage         stage_map_reduced
refused with read data zero
The same registers of the present stage and RAM 30    stage_map_reduced
accepted, and unchanged by absent-stage writes
A header of every class parsed by the reduced         smoke_reduced
program
An insertion of every hop word count from 0 to 12     smoke_reduced
on the reduced build
Graph entries and containers past 16 refused, and     smoke_reduced
the three-bit instance fields of PG_NEXT and CMAP
A frame of six steps parsed, and one that needs a     smoke_reduced
seventh step counted as a parse error
Report FIFO full: a report placed exactly while the   fill_reduced
placed beats fit RPT_FIFO_BEATS + 2, and the placed
reports leave
Delay line full: input held off with fewer than       fill_reduced
HRF_DEPTH frames started, in and between frames,
with DL_BEATS - 1 and DL_BEATS beats in the line
Header-result FIFO full with one-beat frames, input   fill_reduced
ready until HRF_DEPTH frames have started
Scrub of two bad ways of a bank 1 row, one event a    ecc_em_scrub_reduced
way, and the row's later lookups
Frames of one flow, and of two to four flows of one   fw_spacing_reduced
flow-record word, behind a rewrite of the word at
every gap of 0 to 6 slots
Flow-record writes, reads and scrubs of that word     fw_spacing_reduced
among such frames at every gap of 0 to 6 slots
Exact-match commands with index bits 6:3, a way       tbl_index_reduced, tbl_index
above 4 or a row past the bank refused, and no way
changed
Stateful ALU output past the container count          sal_range_reduced
writing nothing
Shim or telemetry header instance reused by a         shim_reuse_reduced
later header: block kept, frame edited at the block
Shim parsed at 8 bytes: no block, and a later shim    shim_length_reduced
of 4 bytes with its telemetry header is the block
A header of no bytes between the shim and the         shim_length_reduced
telemetry header: no block
Telemetry header parsed at 4 bytes: no block          shim_length_reduced
Unknown header-path length: MTU case below and past   shim_unknown_reduced
the MTU, no insertion
Every refused table command, with no access, and      tbl_errors_reduced
TBL_RDATA kept
Unaligned addresses, read-only writes, write-only     reg_rules_reduced
reads and partial strobes on command registers
A read and a write of one register completing in      reg_meet_reduced
one cycle, the write performed first
A table write during the reset sweep, busy until      sweep_command_reduced
the sweep ends and not wiped by it
Frames past 16,383 bytes leaving whole, giant at      oversize_reduced
GIANT_LIMIT 9,216 and 16,383
IP length past 16,383 saturated in MD_LENGTH          oversize_reduced
Output bytes outside the keep, and the egress port,   out_fields_reduced
queue and error flag outside their beat, zero
Discarded beats alone set no receive error bit        reg_rules_reduced
Utilization intervals of one cycle from               util_zero_reduced
UTIL_INTERVAL 0
====================================================  =================================

8. Status
=========

The cover points were measured by ``make coverage`` over the 150 tests of
``make test`` that write coverage data, all of which passed, and all 296
cover-point bins are hit (``.ci/run`` of commit 7e47e1e). The first-cycle
bins of ``cg_refuse.cx_access_cycle`` are now those of the earliest
reachable cycle (writes that land seven cycles after the command). The "Hit
by" column names the tests of an earlier measurement over 17 top-level
tests (``axil``, ``backpressure``, ``bitmap``, ``fw_reasons``, ``hops``,
``insert_128_129``, ``jumbo``, ``mtu``, ``parse_paths``, ``parser``,
``report_stall``, ``reset_mid``, ``reset_mid_report``, ``rx_errors``,
``smoke``, ``stage_ops`` and ``sweep``), and for the three bins that those
left unhit, the test whose coverage file of the full run holds the hit. The
bins of ``cg_maintenance``, ``cg_refuse``, ``cg_ecc_race``,
``cg_ecc_table``, ``cg_ecc_flow_word``, ``cg_ecc_em_row``,
``cg_ecc_flow_race`` and ``cg_parse_class`` were added after that
measurement, and the column names the one test that samples each. The walk
and stage-map tests of section 7 sample no bin. ``cg_ecc_em_scrub`` (eight
bins) and ``cg_fifo_full`` (three bins) are sampled by ``ecc_em_scrub_reduced``
and ``fill_reduced``. The deparser unit build of the reduced configuration
(``unit_dep_reduced``) compiles the reference model at full size.
