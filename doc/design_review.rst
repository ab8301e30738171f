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

The RTL of the release was read in full against the house rules and the
Microarchitecture document, with the two SDC files. No case was found in
which a result differs from the Datasheet. The findings were
not applied, because the synthesis and the layouts of the release were made
on this RTL. They are listed in the following table, and the first five
also stand in the known issues of the README.

====  ==========================================  ==========================================
No.   Finding                                     Fix left
====  ==========================================  ==========================================
16    The parser marks the shim found without     Set the shim found only when the telemetry
      checking that the telemetry header          header follows at shim + 4, and pass the
      follows it 4 bytes on. A program that       shim offset to the deparser in the
      parses the shim at another length or        metadata.
      records a later header in the shim's
      instance, gets frames counted as
      inserted and edited wrongly or not at
      all. The Datasheet (section 4.3) makes
      both a rule of the program.
17    A frame of unknown header-path length       Skip insertion for a frame of unknown
      passes the MTU check as length 0, so a      length.
      program that finds the shim behind a
      non-IP header can send frames past the
      MTU.
18    ``i_rst_n`` reaches every flop directly,    One registered reset copy per unit in
      and gates ``o_s_tready`` and some logic.    mi_top, with the raw reset kept on the
      make synth takes it as a false path.        output gate only.
19    The enables of the RAM input stage          Reset these registers inside the
      (mi_ram_2p, mi_ram_tiles) are not reset     wrappers.
      and rely on the caller holding its
      enables low in reset, so a write to an
      unknown address can take place in the
      first cycle of reset. The reset sweep
      and the FIFO pointers hide it.
20    The two SDC files give different output     Give one load with its source, and one
      loads (3.898 in make synth, 2.0 in the      clock name.
      layouts) and clock names, without a
      written reason.
21    The hysteresis entries of mi_fw (4,416      None needed for function. Stated in the
      bits) are registers, past the 4,096-bit     Microarchitecture document, section 7.
      macro threshold, because each frame
      reads, compares and writes back one
      entry in a cycle.
22    The same function is written twice: two     One module or package function each.
      CRC implementations (mi_em_crc and the
      mi_fw hash), two keep-count helpers (mi_rx
      and mi_dep), the write-history
      forwarding of mi_sal and mi_fw_rec, and
      mi_stage_regs beside mi_rb_slave.
23    Register writes take effect at the end of   One write point, as the Microarchitecture
      the request cycle in mi_prs_bank,           document gives it (section 5.1).
      mi_csr_global and mi_csr_table, and at
      the end of the response cycle in the
      units on mi_rb_slave.
24    Widths and fields written as literals:      Named widths and fields in the packages,
      the sweep address in nine files (the        and a package for mi_tmd.
      package names SWEEP_ADDR_W), tag,
      collector and reason widths, register
      field positions, and the parameters of
      mi_tmd repeated across its files.
25    Reset and assertion style differ between    One style.
      units (trailing reset branches against
      reset blocks, assertions without labels
      or messages, a missing ``disable iff``
      in mi_dep_wb).
26    Dead fields and comments that hold at one   Remove or correct them.
      size only: ``rx_slot_t.bank`` is always
      0, the saturation of mi_tmd_util never
      fires at the built sizes, and the
      parser comments count its steps at full
      size.
====  ==========================================  ==========================================
