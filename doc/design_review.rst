.. ============================================================================
.. design_review.rst : Findings against the plan and their fixes
.. ============================================================================

=======================
Design Review Record
=======================

1. Method
=========

The plan was reviewed against the requirements by reviewers who had no part
in writing it. Each finding below was shown with a concrete failing case
worked through the plan, and the plan was changed before design work
started. A second reading of the plan added the cases of section 3. The
last column names the test or run that covers each finding, as it stands
in the repository now. A test named there that is still in the known
issues list of the README does not yet cover its finding.

2. Findings
===========

The findings are listed in the following table.

====  ==========================================  ========  ==========================================  ==============================
No.   Failing case                                Severity  Fix                                         Covered by
====  ==========================================  ========  ==========================================  ==============================
1     A correcting scrub of a read-modify-write   High      Scrubs of the stateful arrays are            Unit tests ``sal_ecc``,
      array reads entry X, a frame updates X                one-cycle identity updates at the frames'    ``sal_b2b``, ``fw_ecc``,
      first, and the scrub writes back the old              own read and write points, through the       top-level tests ``ecc_scrub``
      value or adds a second write in a cycle               same forwarding. Three-cycle scrubs only     (stateful arrays) and
                                                            on lookup-only tables.                       ``fw_scrub_frames_reduced``
                                                                                                         (flow records, reduced build,
                                                                                                         and ``fw_scrub_frames`` at
                                                                                                         full size, run by name)
2     A giant frame with a shim is processed as   High      Errors found after the slot only flag the    Top-level tests ``rx_errors``
      good and flagged only at its last beat,               last output beat. The header-path length     and ``late_giant``
      and a 1,500-byte frame has no length on               is the received length within the window,
      the header path for the MTU check                     else the outer IP length, flagged.
3     An incremental UDP checksum comes out as    High      A UDP result of 0x0000 is sent as 0xFFFF.    Top-level test ``udp_zero``,
      0x0000, which means no checksum                                                                    unit test ``dep_directed``
4     A 60-byte TCP ACK is below a 64-byte runt   High      Lengths are bus bytes without FCS and the    Top-level tests ``rx_errors``
      limit and is marked errored                           runt limit resets to 60.                     and ``sweep``
5     IPv6 hop-by-hop with length 0 and GENEVE    High      Header length is base plus a masked,         Unit test ``prs_directed``,
      option length 2 get wrong lengths, and                shifted and scaled field. Twelve parse       top-level test ``parser``
      a deep stack needs more than ten steps                steps, stage budget 8 cycles.
6     2,500 random keys do not fit two banks of   High      Each bank has 512 rows of five ways, so      Unit tests ``em_cuckoo``,
      one-entry buckets                                     4,096 entries sit at 80% load.               ``em_race``, top-level test
                                                                                                         ``race_cuckoo`` (moves in all
                                                                                                         six stages racing lookups)
7     A reset of the block alone in mid-frame     High      Start-of-frame bits on all streams. mi_rx    Top-level tests ``reset_mid``
      makes the rest of the frame look like a               discards beats until a start-of-frame        and ``reset_mid_report`` (six
      new frame with stale sideband                         beat. Partners drop a cut frame.             seeds), unit test ``rx_reset``
8     Back-to-back 81-byte frames that grow to    Medium    No design change. The latency target is      Top-level test ``latency``
      129 bytes queue and wait far beyond 96                stated for frames that do not queue, and
      cycles                                                queueing is specified.
9     The stateful arrays need a read and a       High      The two-port wrapper maps to tiles of the    make synth of mi_stage and
      write of arbitrary indexes every cycle,               two-port register-file macros.               mi_fw on the register-file
      which one-port macros cannot serve                                                                 tiles, before placement
10    A 2^32 ns threshold is never crossed by a   Medium    33-bit thresholds against latency            Unit tests ``fw_directed``,
      latency saturated at 2^32 - 1, and an idle            saturated at 2^32. The scrub walk marks      ``fw_random``, top-level tests
      flow misses its refresh at the time wrap              old records refresh-due.                     ``fw_reasons`` (thresholds)
                                                                                                         and ``fw_ageing_reduced``
                                                                                                         (ageing by the walk, reduced
                                                                                                         build, and ``fw_ageing`` at
                                                                                                         full size, run by name)
11    A reset sweep of 65,536 cycles would take   Medium    All RAMs are swept together in 16,384        Top-level test ``reset_mid``
      much of a CI run                                      cycles, flow records four to a word.         (measures the sweep)
12    Layout at reduced table depths barely       Medium    Sizes are package parameters, and a          make pnr, unit by unit at the
      shrinks the cell count                                reduced configuration is laid out.           reduced sizes (not yet passed)
====  ==========================================  ========  ==========================================  ==============================

3. Second Reading
=================

The cases of a second reading of the plan are listed in the following
table.

====  ==========================================  ========  ==========================================  ==============================
No.   Failing case                                Severity  Fix                                         Covered by
====  ==========================================  ========  ==========================================  ==============================
13    A container map or parse graph change       High      Two parse banks switched by a maintenance    Unit test ``prs_random_prog``
      under traffic makes a waiting frame                   slot. Each frame carries the container       (bank switches under traffic),
      write a dirty container back through the              locations it was parsed with to the          top-level tests ``race_bank``
      new map, or be parsed with a half-written             deparser. Writes to the active bank, or      and ``refuse`` (writes in the
      entry                                                 during a switch, are refused.                earliest reachable and the
                                                                                                         last pending cycle)
14    Whether a late-errored frame is reported    Medium    A report is never cancelled for an error     Top-level tests ``rx_errors``
      depends on gaps and backpressure, and a               found after the slot. Such frames are        and ``late_giant``
      dropped first report loses the new-flow               reported like good ones.
      event for good
15    Port utilization counts the header-path     Medium    Utilization counts the bytes accepted on     Top-level test ``util_qavg``,
      length before insertion and has no length             the output stream per local port, in         unit test ``tmd_random``
      for long non-IP frames                                intervals fixed in cycles.
====  ==========================================  ========  ==========================================  ==============================

4. Reading of the RTL
=====================

The RTL of the release candidate was read in full against the house rules
and the Microarchitecture document, with the two SDC files. No case was
found in which a result differs from the Datasheet. The findings of the
following table were fixed in the RTL before the release evidence was made
again, with the last two, which came from the full-size placement of mi_fw
and from the saturation of the received length. The last column names the
test or run that covers each fix, and what has not been run on it yet.

====  ==========================================  ==========================================  ==============================
No.   Finding                                     Fix                                         Covered by
====  ==========================================  ==========================================  ==============================
16    The parser marks the shim found without     The parser decides the telemetry block as   Unit tests ``prs_directed``,
      checking that the telemetry header          it parses: a shim whose next recorded       ``dep_block``, top-level tests
      follows it 4 bytes on, and the deparser     header is a telemetry header of at least    ``shim_reuse_reduced`` and
      finds the shim again in the header          8 bytes, 4 bytes behind it, the first       ``shim_length_reduced``, which
      instances. A shim parsed at another         such pair counting. Its offset travels in   fail on the RTL before the fix
      length, or a later header recorded in       the frame metadata, and the deparser
      the shim's instance, gives frames           edits there. A telemetry header parsed
      counted as inserted and edited wrongly      shorter than 8 bytes, which could put the
      or not at all.                              insertion point past the window, gives no
                                                  block.
17    A frame of unknown header-path length       Such a frame takes the MTU case: M set,     Unit test ``tmd_directed``,
      passes the MTU check as length 0.           no insertion, MTU_EXCEEDED.                 top-level test
                                                                                              ``shim_unknown_reduced``
18    ``i_rst_n`` reaches every flop directly,    mi_top registers ``i_rst_n`` at a root      Top-level tests
      gates ``o_s_tready`` and some logic, and    and once per unit instance (RST_LAT 2),     ``reset_first`` and
      make synth takes it as a false path.        with ``keep`` so the copies stay apart.     ``reset_mid_report`` on both
                                                  The raw reset gates every handshake         builds, ``reset_mid`` on both
                                                  output and ``o_irq``, and a register        builds. make synth has not
                                                  keeps the ports closed until the units      been run on this RTL
                                                  leave reset. The false path is gone, and
                                                  ``i_rst_n`` arrives within a tenth of
                                                  the period.
19    The enables of the RAM input stage are      The wrappers take ``i_rst_n``, reset the    Unit tests ``ram_1p_*`` and
      not reset, so a write to an unknown         enables of the input stage and gate every   ``ram_2p_*`` (flop and macro
      address can take place in the first         access at the array or macro pins in        builds) with writes offered in
      cycle of reset.                             reset.                                      reset, make gate
                                                                                              (``gate-unit-reset-mi_fw``)
20    The two SDC files give different output     One output load, the BUFx2 pin              make synth and make pnr, not
      loads and clock names without a reason.     capacitance of the platform Liberty, and    yet run on these files
                                                  one clock name.
21    The hysteresis entries of mi_fw (4,416      None needed for function. Stated in the     Not applicable
      bits) are registers, past the 4,096-bit     Microarchitecture document, section 7.
      macro threshold.
22    The same function is written twice: two     One CRC module for mi_em and the flow       Unit tests of mi_em, mi_fw and
      CRC implementations, two keep-count         hash, one keep count in mi_pkg, one         mi_sal, make formal (stateful
      helpers, the write-history forwarding of    write-history module for mi_sal and         ALU and flow records), and the
      mi_sal and mi_fw_rec, and mi_stage_regs     mi_fw_rec, mi_stage_regs on mi_rb_slave,    register tests
      beside mi_rb_slave.                         and the SECDED decoder on the encoder.
23    Register writes take effect at the end of   mi_prs_bank, mi_csr_global and              Top-level tests ``refuse``,
      the request cycle in some blocks and of     mi_csr_table hold a write for the           ``reg_rules_reduced`` and
      the response cycle in others.               response cycle, as the units on             ``reg_meet_reduced``, unchanged
                                                  mi_rb_slave do.
24    Widths and fields written as literals.      SWEEP_ADDR_W, TAG_W, COLL_W, RSN_W and      make lint
                                                  KEEP_CNT_W in mi_pkg, register fields
                                                  from the packages, and mi_tmd_pkg.
25    Reset and assertion style differ between    One reset form, and every assertion         make lint and make test
      units.                                      labelled, with a message, and disabled
                                                  in reset. The AXI4-Lite master rules are
                                                  checked at the port in mi_top, because
                                                  mi_csr takes the reset two cycles after
                                                  the master.
26    Dead fields and comments that hold at one   ``rx_slot_t.bank`` is gone, the             make lint, unit test
                                                  saturation of the Util word is gone         ``tmd_random``
                                                  because no register setting reaches it,
                                                  and the parser comments hold at both
                                                  sizes.
27    Placed at full size, mi_fw misses by        The record index is registered before       Unit and top-level tests of
      65.9 ps from the flow hash through the      the group select of the register-file       mi_fw, make formal (flow
      record index to the group select of its     tiles, so mi_fw takes one cycle more than   records), make
      register-file tiles.                        mi_tmd, and mi_top holds the mi_tmd         pnr-place-full-mi_fw
                                                  result for it.
28    A frame longer than 16,383 bytes leaves     Such a frame is a giant at every            Unit test ``rx_directed``,
      without ``o_m_err`` at GIANT_LIMIT          GIANT_LIMIT, and a header-path length       top-level test
      16,383, and the MD_LENGTH of a longer IP    from the IP header saturates at 16,383.     ``oversize_reduced``
      length is not given.
====  ==========================================  ==========================================  ==============================

5. Sink Mode
============

The plan for sink mode (Architecture, section 10.1) and for reports of any
length (section 10.0) was reviewed in the same way before its design work.
The findings are listed in the following table. A covering test that is not
yet in the test list, or that is in the known issues list of the README,
does not yet cover its finding.

====  ==========================================  ========  ==========================================  ==============================
No.   Failing case                                Severity  Fix                                         Covered by
====  ==========================================  ========  ==========================================  ==============================
S1    An IPv6 and UDP carrier with the shim at    High      The sink strips any legal block, up to      Top-level tests ``sink_*``:
      byte 62 and four hops of twelve words has             byte 1,264. The deparser learns each        round trip, blocks ending
      a block of 204 bytes that ends at byte                frame's block end from the parser output,   before, at and past byte 256
      266, past the window. Leaving such a frame            sums the block's words in each beat it      and in the tenth beat, sink
      unchanged would never deliver it to the               reads ahead past the window, and edits      latency and the sink sweep
      host or export its stack, though the stack            the frame only once it has read the beat
      is legal.                                             that holds the block end. The body queue
                                                            holds the eight beats past the window that
                                                            the longest block spans.
S2    IPv6 and UDP sink frames with two full      High      Reports are beat-granular: the report       Top-level tests
      hops at 200 Gb/s are 130.2 Mpps with an               FIFO holds beats, a report needs one        ``sink_exports``,
      export of three beats each. With a report             token per beat and room for all of its      ``sink_report_rate`` and
      FIFO of whole reports and one token per               beats, RPT_RATE and RPT_BURST count beats,  ``sink_report_stall``
      report, 7.8% of the exports that hold a               and the rates together are capped at one
      token are dropped for a full FIFO, so                 beat per cycle.
      reports are missed below the limit.
S3    A frame whose IP length promises more       Medium    The deparser, which reads the frame up to   Top-level test
      bytes than arrive can carry a block that              the block end before the edit, finds the    ``sink_errors``
      the header-path length says is complete,              short frame and treats it as a sink
      while its received frame ends inside the              error: no edit, no export, counted in
      block.                                                SINK_ERR.
====  ==========================================  ========  ==========================================  ==============================
