.. ============================================================================
.. microarchitecture.rst : Marshal-INT units and their interfaces
.. ============================================================================

=====================================
Marshal-INT Microarchitecture
=====================================

1. Structure
============

The block is split into a header path and a payload path. mi_rx writes
every accepted beat into the delay line and issues one header slot per
frame. The header path (mi_prs, six mi_stage, mi_tmd with mi_fw beside it)
takes one slot per cycle and returns it a fixed number of cycles later. Its
result for each frame is pushed into the header-result FIFO. mi_dep pairs
the head entry with the head frame of the delay line, rewrites the headers,
inserts the metadata and sends the frame. mi_rpt builds reports from the
requests mi_dep hands it. mi_csr terminates AXI4-Lite and owns the
register bus, table commands, the reset sweep, the scrubber and the
counters.

::

    s_axis --> mi_rx --+--> delay line (mi_fifo_dw) ---------------------+
    sideband           |                                                 v
                       +--> mi_prs --> mi_stage x6 --> mi_tmd --> HRF --> mi_dep --> m_axis
                                                       mi_fw              |
                                                                          v
    AXI4-Lite <--> mi_csr <-- register bus, maintenance slots -->       mi_rpt --> r_axis

The units and their files are listed in the following table.

=========  ================================  =================================================
Unit       Files                             Role
=========  ================================  =================================================
mi_top     rtl/mi_top.sv                     Ports, delay line, header-result FIFO, wiring
mi_rx      rtl/rx/                           Input register, sideband, errors, slots, credits
mi_prs     rtl/prs/                          Parse graph, twelve steps, container extraction
mi_stage   rtl/stage/                        mi_em, mi_tcm, mi_act and mi_sal of one stage
mi_tmd     rtl/tmd/                          Latency, averages, metadata words, insertion
mi_fw      rtl/fw/                           Flow records and report reasons
mi_dep     rtl/dep/                          Writeback, insertion, lengths, checksums
mi_rpt     rtl/rpt/                          Report build, token buckets, report FIFO
mi_csr     rtl/csr/                          AXI4-Lite, registers, table commands, sweep
common     rtl/common/                       RAM wrappers, FIFO, SECDED
=========  ================================  =================================================

2. Header Path Timing
=====================

Every header-path unit takes a slot on its input in every cycle and
presents it on its output a fixed number of cycles later, whatever the
slot holds. The latencies are package parameters and are listed in the
following table.

==================  =====  ==========================================================
Parameter           Value  Span
==================  =====  ==========================================================
RX_LAT              2      Deciding beat accepted in cycle *A* to slot at mi_prs
                           input in cycle *A* + 2
PRS_LAT             27     mi_prs input to output
STAGE_LAT           8      mi_stage input to output
TMD_LAT             5      mi_tmd and mi_fw input to output
TIME_SAMPLE_LAT     77     *A* to the cycle in which mi_tmd and mi_fw sample time
DEP_LAT             8      Header-result entry at mi_dep to first output beat
==================  =====  ==========================================================

"A slot is on the input in cycle *c*" means it is on the input port during
cycle *c* and is captured at the edge that ends it. mi_tmd and mi_fw sample
``i_time_ns`` at the edge that captures their input slot.

Slots of kind SLOT_EMPTY carry fields of no meaning and no unit acts on
them. A unit acts on a frame slot unless the frame is skipped, which is
the case when ``meta.rx`` is nonzero or the parser marked it truncated or
parse-errored. A SLOT_MAINT slot names a table and, for stage tables, a
stage. The unit that owns it performs the access at the point where a frame
would, places read data in ``maint.data``, sets ``maint.done`` and the ECC
flags, and passes the slot on. Every other unit passes it unchanged.

3. Internal Interfaces
======================

3.1 Register bus
----------------

mi_csr drives one registered request (``rb_req_t``) to every unit. The
unit that owns the address answers with ``ack`` high, and ``err`` high for
a refused access, in the next cycle exactly, from a register. Every other
unit answers all zero. mi_csr ORs the answers and gives SLVERR when none
acknowledges. A write takes effect at the edge that ends the response
cycle.

The receive, telemetry, flow watch and report registers answer through
mi_rb_slave. It matches the request against a list of register addresses,
holds a write for one cycle with its register number, and registers the
answer. The unit gives it the read value of the addressed register as it
will be after the held write, so a read right behind a write returns the
written value.

3.2 Reset sweep
---------------

After reset mi_csr raises ``sweep_active`` for 16,384 cycles and counts
``sweep_addr`` from 0 to 16,383. Every unit writes the all-zero code word
into each of its table RAMs at ``sweep_addr`` while it is below the RAM's
depth. The header path carries no frame and no maintenance slot meanwhile.

3.3 Maintenance requests
------------------------

mi_csr offers one maintenance slot at a time to mi_rx (``maint_valid``,
``maint``, ``maint_long`` for a three-cycle scrub slot). mi_rx raises
``maint_ready`` in the cycle it takes the request, and the slot enters
mi_prs RX_LAT cycles later. The slot comes back to mi_csr from the end of
the header path with ``done`` set. A bank switch is a slot with table
TBL_BANK, which mi_prs acts on at its input.

3.4 Header-result FIFO and credits
----------------------------------

Every frame slot, skipped or not, pushes one ``hrf_entry_t`` at the end of
the header path. mi_rx counts frames that have started (first beat
accepted) and not yet been popped by mi_dep, and accepts a first beat only
while that count is below HRF_DEPTH, so the FIFO never overflows. The
delay line is written once per accepted beat that belongs to a frame.
mi_rx accepts a beat only while the delay line, with the beats mi_rx holds
in its own registers, has room.

3.5 Report requests
-------------------

mi_dep hands mi_rpt one ``rpt_req_t`` per frame whose result has
``tel.report`` set, with a one-cycle valid and no ready. mi_rpt never
refuses the handshake. It drops reports itself when it has no room.

4. Unit Ports
=============

Types come from ``mi_pkg``. Every unit has ``i_clk`` and ``i_rst_n``.

4.1 mi_rx
---------

The ports of mi_rx are listed in the following table.

==================  ===  ==============  =================================================
Port                Dir  Type            Meaning
==================  ===  ==============  =================================================
i_s_tvalid          in   logic           Input stream
o_s_tready          out  logic
i_s_tdata           in   [DATA_W-1:0]
i_s_tkeep           in   [KEEP_W-1:0]
i_s_tlast           in   logic
i_s_sof             in   logic
i_s_sb              in   sideband_t      Sideband, valid with i_s_sof
i_rb_req            in   rb_req_t        RUNT_LIMIT and GIANT_LIMIT
o_rb_rsp            out  rb_rsp_t
i_sweep_active      in   logic           Hold o_s_tready low
i_maint_valid       in   logic           Maintenance request
i_maint             in   maint_t
i_maint_long        in   logic           Three header-path cycles
o_maint_ready       out  logic
o_slot              out  rx_slot_t       To mi_prs
o_dl_push           out  logic           Delay line write
o_dl_beat           out  dl_beat_t
i_dl_used           in   [8:0]           Delay line entries held
i_hrf_pop           in   logic           mi_dep took a header result
o_events            out  frame_events_t  rx_* fields
==================  ===  ==============  =================================================

4.2 mi_prs
----------

mi_prs has ``i_slot`` (``rx_slot_t``), ``o_slot`` (``hp_slot_t``,
PRS_LAT later), ``i_rb_req`` and ``o_rb_rsp`` for the parse banks,
``i_switch_pending`` and ``o_active_bank``. It fills every field of the
header-path slot: the header vector, the container locations, ``meta``
(sideband, lengths, rx flags and tag copied from the receive slot),
``ctrl`` zero and ``dirty`` zero.

4.3 mi_stage
------------

mi_stage has the parameter STAGE, ``i_slot`` and ``o_slot``
(``hp_slot_t``, STAGE_LAT later), the register bus, ``i_sweep_active``,
``i_sweep_addr``, ``o_ecc`` (one ``ecc_event_t`` per stage RAM) and the
pulses ``o_em_hit``, ``o_em_miss``, ``o_tcm_hit`` and ``o_tcm_miss``.

4.4 mi_tmd and mi_fw
--------------------

mi_tmd has ``i_time_ns``, ``i_slot`` and ``o_slot`` (TMD_LAT later),
``o_tel`` (``tel_result_t`` beside ``o_slot``, with the report fields
zero), the register bus, ``o_node_id`` for mi_rpt, the output-beat inputs
``i_tx_beat``, ``i_tx_lport`` and ``i_tx_bytes`` for utilization, and
``o_events``.

mi_fw has ``i_time_ns``, ``i_slot`` (the same slot as mi_tmd), the global
``i_fw_enable``, ``o_report``, ``o_reasons``, ``o_collector`` and
``o_maint`` (TMD_LAT later, beside mi_tmd's output), the register bus, the
sweep inputs and ``o_ecc``. mi_top takes the report fields from mi_fw and
the maintenance slot from mi_fw when its table is a flow-watch table.

4.5 mi_dep
----------

mi_dep has the header-result FIFO pop side (``i_hrf_valid``, ``i_hrf``,
``o_hrf_ready``), the delay line pop side (``i_dl_valid``,
``i_dl_beat``, ``o_dl_ready``), the output stream ports of mi_top,
``o_rpt_valid`` and ``o_rpt`` (``rpt_req_t``), and ``o_events``.

4.6 mi_rpt
----------

mi_rpt has ``i_time_ns``, ``i_req_valid`` and ``i_req``, the report stream
ports of mi_top, ``i_rpt_enable``, ``i_node_id``, the register bus and
``o_events``.

4.7 mi_csr
----------

mi_csr has the AXI4-Lite ports of mi_top, ``o_rb_req`` and ``i_rb_rsp``,
``o_sweep_active`` and ``o_sweep_addr``, the maintenance request side
(``o_maint_valid``, ``o_maint``, ``o_maint_long``, ``i_maint_ready``),
the returning slot (``i_maint_done``, ``i_maint_result``),
``o_switch_pending`` and ``i_active_bank``, ``i_events`` (the OR of every
unit's events), the stage pulses, ``i_ecc`` (``NUM_RAMS`` events),
``o_ctrl`` (``global_ctrl_t``) and ``o_irq``.

5. Memories
===========

Every RAM sits behind mi_ram_1p or mi_ram_2p. Arrays over 4,096 bits map to
the ASAP7 fakeram7 (one port) and fakeregfile (one read, one write port)
macros when MI_ASAP7_MACROS is defined, and are behavioural otherwise.
Both wrappers build the macro array in mi_ram_tiles, which takes the shape
of least footprint from the table in mi_ram_pkg, enables one row of tiles
per access and holds the last read word. The
delay line and the header-result FIFO are mi_fifo_dw, a FIFO on one
one-port RAM of twice the entry width that writes two entries on one cycle
and reads two on another. Every table RAM stores SECDED code words from
mi_secded_enc and checks them with mi_secded_dec. The exact-match banks
are one RAM per way, so an entry write never needs a read.
