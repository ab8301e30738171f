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
