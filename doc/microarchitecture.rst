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
inserts the metadata and sends the frame through its output slice. mi_rpt
builds reports from the requests mi_dep hands it and sends them through a
slice of its own. mi_csr terminates AXI4-Lite and owns the register bus,
table commands, the reset sweep, the scrubber and the counters.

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
mi_top     rtl/mi_top.sv                     Ports, delay line, side FIFO, header-result FIFO
mi_rx      rtl/rx/                           Input register, sideband, errors, slots, credits
mi_prs     rtl/prs/                          Parse graph, twelve steps, container extraction
mi_stage   rtl/stage/                        mi_em, mi_tcm, mi_act with mi_act_op, mi_sal
mi_tmd     rtl/tmd/                          Latency, averages, metadata words, insertion
mi_fw      rtl/fw/                           Flow records and report reasons
mi_dep     rtl/dep/                          Writeback, insertion, lengths, checksums
mi_rpt     rtl/rpt/                          Report build, token buckets, report FIFO
mi_csr     rtl/csr/                          AXI4-Lite, registers, table commands, sweep
common     rtl/common/                       RAM wrappers, FIFO, register slice, SECDED,
                                             CRC, write history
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
TMD_LAT             5      mi_tmd input to output
FW_LAT              6      mi_fw input to output, and mi_tmd input to the end of the
                           header path
TIME_SAMPLE_LAT     77     *A* to the cycle in which mi_tmd and mi_fw sample time
DEP_LAT             9      Header-result entry at mi_dep to first output beat
==================  =====  ==========================================================

"A slot is on the input in cycle *c*" means it is on the input port during
cycle *c* and is captured at the edge that ends it. mi_tmd and mi_fw sample
``i_time_ns`` at the edge that captures their input slot.

Slots of kind SLOT_EMPTY carry fields of no meaning and no unit acts on
them. A unit acts on a frame slot unless the frame is skipped, which is
the case when ``meta.rx`` is nonzero or the parser marked it truncated or
parse-errored. A SLOT_MAINT slot names a table and, for stage tables, a
stage. The unit that owns it performs the access at the point where a frame
would, places read data in ``body.maint.req.data``, sets
``body.maint.req.done`` and the ECC flags, and passes the slot on. Every
other unit passes it unchanged.

3. Header Slot
==============

3.1 Slot layout
---------------

A header-path slot (``hp_slot_t``) is registered in every cycle of every
header-path unit, so it carries only what a stage reads or writes. Its
fields are listed in the following table with their full-size widths.

=========  ==============  =====  ==========================================================
Field      Type            Bits   Contents
=========  ==============  =====  ==========================================================
kind       slot_kind_e     2      Empty, frame or maintenance slot
body       slot_body_t     2048   Header vector of a frame, or the maintenance request
dirty      [NUM_CONT-1:0]  64     Containers written by a stage
meta       meta_t          473    Read-only frame metadata
ctrl       ctrl_t          12     Writable control word
=========  ==============  =====  ==========================================================

The slot is 2,599 bits wide, and a mi_stage holds eight copies (20,792
bits). Fields of their own for the maintenance request (573 bits) and the
container locations (832 bits) would add 1,405 bits to every copy, or
11,240 bits to every stage.

``slot_body_t`` is a packed union. A frame uses ``body.hv``, whose low
NUM_CONT words are the containers, and a maintenance slot uses
``body.maint.req`` (``maint_t``) in the low bits with ``body.maint.spare``
above it. The union has BODY_WORDS words, the larger of NUM_CONT and the
words the request needs, so the reduced configuration (16 containers)
holds 18 words and the full size 64. The spare and unused words are
carried unchanged and mean nothing. A unit reads ``body.hv`` only for
frames and ``body.maint.req`` only for maintenance slots. The write-back of
a stage changes containers only for frames, so a request is never
overwritten.

``meta.tag`` and the header classes in ``meta.hdr`` are not read by any
stage but stay in the slot. The tag checks the side path, and the classes
are 48 bits that the meta_t type shares with the header-result entry.

3.2 Side path
-------------

The container locations (``hp_side_t.loc``) are produced by mi_prs and
used only by mi_dep. mi_prs hands them out on ``o_side`` in the cycle its
frame slot leaves, together with a copy of the tag, and mi_top pushes them
into the side FIFO (``u_side``, mi_fifo_dw of SIDE_DEPTH entries). When the
frame slot leaves the header path, one cycle after it leaves mi_tmd, mi_top
pops the head entry and places its locations in the header-result entry.
The header path has a fixed length and never drops or reorders a slot, so
the head entry always belongs to the frame that leaves. Assertions in mi_top check that the FIFO never
fills, that it is never empty when a frame leaves and that the tags match.

At most NUM_STAGES x STAGE_LAT + FW_LAT frames (54) are between the two
ends, so SIDE_DEPTH is 64 at full size and 16 in the reduced
configuration, and an elaboration check fails below that bound. A reset
empties the FIFO and the header path together. Maintenance slots push
nothing.

4. Output Slices
================

``m_axis`` and ``r_axis`` each leave through mi_skid, a two-entry register
slice. Its upstream ready is the registered empty state of its spare
entry, so ``i_m_tready`` and ``i_r_tready`` reach only the slice: the
output entry's load enable and the two valid bits. The span edit, the
window, body and result queues of mi_dep and the delay line read move on
the slice's ready, as does the report FIFO in mi_rpt. When the output is
not stalled, a beat enters and leaves the slice in every cycle, so the
output still runs one beat per cycle with no idle cycle between frames. The slice adds one cycle to DEP_LAT and to the
report path. Every output stays a register.

TX_FRAMES is counted at the handshake of ``m_axis`` itself, after the
slice, and so are the utilization bytes.

5. Internal Interfaces
======================

5.1 Register bus
----------------

mi_csr drives one registered request (``rb_req_t``), and mi_top registers
it once more for each unit that answers, so that each copy can be placed
with its unit. The copies are equal and carry the ``keep`` attribute, as
the reset copies do, so synthesis does not merge them. The unit that owns
the address answers in the next cycle exactly, from a register, with
``ack`` high, and ``err`` high for a refused access. Every other unit answers all zero.
mi_top ORs the answers and registers the result, so mi_csr receives the
answer RB_LAT (3) cycles after its request. The local blocks of mi_csr
(global registers, table commands, counters, error log) take the request
and give their answer through one register each way as well, so every
register of the block is accessed in the same cycle relative to the
request, and a status bit that refuses a unit's access
(``switch_pending``) is read in the cycle in which the unit uses it. mi_csr
ORs the two answers and gives SLVERR when none acknowledges. It issues a
request only once the previous one is answered, so the bus carries one
request every RB_LAT + 1 cycles at most.

A write takes effect at the edge that ends the response cycle of its unit.
The local blocks of mi_csr hold a write for their response cycle in the
same way, so a global register, a table register and a unit register all
change at the same edge relative to the request. A write refused with
``err`` (a bank switch while one is pending, a table register while a
command is in flight) is decided in the request cycle and has no effect.
With the AXI4-Lite write complete in cycle *h* and the bus free, the
request leaves mi_csr in cycle *h* + 2, the unit answers in cycle *h* + 4,
the register holds the new value from cycle *h* + 5, and
``o_axil_bvalid`` rises in cycle *h* + 6. A read is answered in the same
way, with ``o_axil_rvalid`` rising in cycle *h* + 6 after the read address
is accepted in cycle *h*. The next request leaves mi_csr after the answer,
so a write has taken effect in its unit before the next access reaches
any unit.

The receive, stage, telemetry, flow watch and report registers, the parse
banks and the global and table registers of mi_csr answer through
mi_rb_slave. It matches the request against a list of registers, each one
address or a range of words from a base address (the table data words, the
parse graph entries and the container map), and gives the register number
and the word within the range. It holds a write for one cycle with its
register number, word and data, and registers the answer. The unit gives it
the read value of the addressed register as it will be after the held
write, so a read right behind a write returns the written value. The unit
also gives it the refusal of the access, decided in the request cycle, and
a refused access is answered with ``err`` and holds no write. mi_prs_bank
answers a read of the entry or register that the held write changes with
the value after it.

5.2 Reset sweep
---------------

After reset mi_csr raises ``sweep_active`` for 16,384 cycles and counts
``sweep_addr`` from 0 to 16,383. Every unit writes the all-zero code word
into each of its table RAMs at ``sweep_addr`` while it is below the RAM's
depth. The header path carries no frame and no maintenance slot meanwhile.

5.3 Maintenance requests
------------------------

mi_csr offers one maintenance request at a time to mi_rx (``maint_valid``,
``maint``, ``maint_long`` for a three-cycle scrub slot) and holds it until
it is taken. A request moves in a cycle in which ``maint_valid`` and
``maint_ready`` are both high. mi_rx drives ``maint_ready`` from a register
and never from its inputs of the same cycle. It is high in every cycle in
which mi_rx holds no request, except in the first cycle after reset and in
the cycles that follow a cycle of the reset sweep, whether or not a request
is shown.

mi_rx holds the request it takes and places it in the first cycle with no
frame slot, RX_LAT or more cycles after the take. A long request also needs
the two cycles behind it free of slots, so mi_rx holds ``o_s_tready`` low
from the cycle after the take until the slot, and places the slot once no
accepted beat or deferred slot can claim those two cycles. ``maint_ready``
is high again in the cycle in which the held slot enters mi_prs, so mi_rx
takes at most one request every second cycle. The latency and input cost
of each kind of request are given in the following table.

==============================  ============  ==========================================
Request                         Take to slot  Input held low
==============================  ============  ==========================================
One-cycle slot                  2 to 20       One cycle, or two behind a deferred frame
                                              slot, once the request has been held 16
                                              cycles
Three-cycle scrub slot          2 to 4        From the cycle after the take to the slot
==============================  ============  ==========================================

The slot comes back to mi_csr from the end of the header path with
``done`` set, through a register in mi_top, one cycle after it leaves
mi_tmd and mi_fw. A bank switch is a slot with table TBL_BANK, which mi_prs
acts on at its input.

5.4 Header-result FIFO and credits
----------------------------------

Every frame slot, skipped or not, pushes one ``hrf_entry_t`` at the end of
the header path. mi_rx counts frames that have started (first beat
accepted) and not yet been popped by mi_dep, and accepts a first beat only
while that count is below HRF_DEPTH, so the FIFO never overflows. The
delay line is written once per accepted beat that belongs to a frame.
mi_rx accepts a beat only while the delay line, with the beats mi_rx holds
in its own registers, has room.

5.5 Report requests
-------------------

mi_dep hands mi_rpt one ``rpt_req_t`` per frame whose result has
``tel.report`` set, with a one-cycle valid and no ready. mi_rpt never
refuses the handshake. It drops reports itself when it has no room. The
request carries the window as received and the clone length. A sink export
clones more than the window, and its later bytes follow on the clone beat
stream (``o_rpt_beat_valid``, ``o_rpt_beat``): beats 2 up to
ceil(clone length / 128) - 1 of the frame as received, in order, one per
cycle at most, each after its request. mi_dep sends them from its block
queue (section 6.5) as they reach its head, independent of the output, so
they can follow later requests, and every beat belongs to the oldest
request that still lacks beats. mi_rpt discards the beats of a request that
it dropped. mi_rpt tracks up to eight requests whose clone beats are still
due, so mi_dep must not send a ninth such request before the last beat of
the oldest. Every such request holds at least one entry in the block queue
of eight entries until its last beat is sent, and a frame's request leaves
at least two cycles after its last entry was pushed, so at most eight are
ever due.

5.6 Telemetry blocks
--------------------

mi_top pushes one ``block_info_t`` for every frame slot that leaves mi_prs
into the block FIFO (``u_block``, mi_fifo_dw of HRF_DEPTH entries): the
block flag, the shim offset, the shim length as received and the tag.
mi_dep takes the head entry when it reads the first beat of a frame from
the delay line, so it knows where the frame's block ends before it reads
the frame's later beats, and routes the beats that lie wholly inside the
block away from the span edit (section 6.5). An entry is held from the parser output until that
read, while its frame is counted against the header-result credits, so the
FIFO never overflows. The deparser's read of a frame waits for its entry,
which arrives PRS_LAT cycles after its slot, long before the header result
that the frame needs to leave.

6. Unit Ports
=============

Types come from ``mi_pkg``. Every unit has ``i_clk`` and ``i_rst_n``.

6.1 mi_rx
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
o_maint_ready       out  logic           Registered offer (section 5.3)
o_slot              out  rx_slot_t       To mi_prs
o_dl_push           out  logic           Delay line write
o_dl_beat           out  dl_beat_t
i_dl_used           in   [8:0]           Delay line entries held
i_hrf_pop           in   logic           mi_dep took a header result
o_events            out  frame_events_t  rx_* fields
==================  ===  ==============  =================================================

6.2 mi_prs
----------

mi_prs has ``i_slot`` (``rx_slot_t``), ``o_slot`` (``hp_slot_t``,
PRS_LAT later), ``o_side`` (``hp_side_t``, with ``o_slot``), ``i_rb_req``
and ``o_rb_rsp`` for the parse banks, ``i_switch_pending``,
``o_active_bank`` and ``i_sink_ports``. It fills every field of the
header-path slot: the header vector or the maintenance request, ``meta``
(sideband, lengths, rx flags and tag copied from the receive slot),
``dirty`` zero and ``ctrl`` zero but for ``ctrl.sink``, which is the bit of
``i_sink_ports`` for the frame's local egress port, taken into the output
register. ``o_side`` carries the container locations and the tag of a frame
slot and means nothing for other slots.

The telemetry block is decided during the walk (Datasheet, section 4.3).
Each recorded header of class shim that is not behind a block already
found leaves its offset in the walk state with a flag, and the next
recorded header sets ``meta.prs.shim_found`` when it is of class
telemetry and starts 4 bytes behind that offset. Once set, the flag and
``meta.shim_off`` keep the block, so later headers in the instances of the
shim or the telemetry header do not move it. Extraction reads the shim and
telemetry header words in one 12-byte select at ``meta.shim_off``.
``meta.shim_off`` and the three words are zero without a block.

The walk takes two cycles for each of the PRS_STEPS steps and extraction
takes three. The rest of PRS_LAT is a register pipeline behind extraction,
none at full size and twelve cycles in the reduced configuration, which
has six steps, so PRS_LAT is 27 in both.

6.3 mi_stage
------------

mi_stage has the parameter STAGE, ``i_slot`` and ``o_slot``
(``hp_slot_t``, STAGE_LAT later), the register bus, ``i_sweep_active``,
``i_sweep_addr``, ``o_ecc`` (one ``ecc_event_t`` per stage RAM) and the
pulses ``o_em_hit``, ``o_em_miss``, ``o_tcm_hit`` and ``o_tcm_miss``.

6.4 mi_tmd and mi_fw
--------------------

mi_tmd has ``i_time_ns``, ``i_slot`` and ``o_slot`` (TMD_LAT later),
``o_tel`` (``tel_result_t`` beside ``o_slot``, with the report fields
zero), the register bus, ``o_node_id`` for mi_rpt, ``o_sink_ports`` (the
SINK_PORTS register, for mi_prs), the output-beat inputs ``i_tx_beat``,
``i_tx_lport`` and ``i_tx_bytes`` for utilization, and ``o_events``. It
makes the sink decision of the specification (section 6.5) from the
header-path length and sets ``o_tel.sink`` for a frame to strip and
``o_tel.sink_err`` for a sink error. mi_dep counts both, because only it
sees a frame that ends before its block.

mi_fw has ``i_time_ns``, ``i_slot`` (the same slot as mi_tmd), the global
``i_fw_enable``, ``o_report``, ``o_reasons``, ``o_collector`` and
``o_maint`` (FW_LAT later), the register bus, the sweep inputs,
``o_ecc`` and ``i_sink``. ``i_sink`` is ``o_tel.sink`` of mi_tmd, which
shows the same frame one cycle before mi_fw's output, and mi_fw merges it
into its report as the sink reason. mi_top holds the ``o_slot`` and ``o_tel`` of mi_tmd for one
cycle, so that they meet the mi_fw result of the same slot, then takes the
report fields from mi_fw and the maintenance slot from mi_fw when its table
is a flow-watch table.

6.5 mi_dep
----------

mi_dep has the header-result FIFO pop side (``i_hrf_valid``, ``i_hrf``,
``o_hrf_ready``), the delay line pop side (``i_dl_valid``,
``i_dl_beat``, ``o_dl_ready``), the output stream ports of mi_top, driven
by its output slice, ``o_m_bytes`` (the byte count of the beat on
``o_m_tdata``, for the utilization of mi_tmd), ``o_rpt_valid`` and
``o_rpt`` (``rpt_req_t``), and ``o_events``.

mi_dep takes the telemetry block of a frame from ``meta.prs.shim_found``
and ``meta.shim_off`` and does not search the header instances for it.
The shim and telemetry header edits, the lengths in front of the shim and
the insertion point at ``meta.shim_off`` + 12 follow from that offset.

mi_dep also has the block FIFO pop side (``i_blk_valid``, ``i_blk``,
``o_blk_ready``) and the clone beat stream to mi_rpt (``o_rpt_beat_valid``,
``o_rpt_beat``). Its edit is one word-granular span edit: *I* words
inserted or *D* words deleted at a byte offset, with one shifter across two
beats. A transit frame inserts its hop words at ``meta.shim_off`` + 12, a
stripped sink frame deletes its shim length in words at ``meta.shim_off``,
and input beats that lie wholly inside a deleted span never reach it.
The sink checksum update needs the sum of the removed words, which can
reach the tenth beat, before the first beat leaves. The read-ahead
therefore sums, for each beat past the window, its 16-bit words below the
block end, adds them per frame, and pushes the frame's window into the
window queue only once it has read the beat that holds the block end or the
frame's last beat. The window entry carries that sum and a flag that the
frame ended before its block did. The header pipeline adds the words of the
block that lie in the window, by taking each of them as a word changed to
zero. The tag of the block entry travels with the window and is asserted
equal to the tag of the header result at launch.

The sum of a beat takes three register stages behind the read-ahead
register: the masked halfwords, a carry-save tree of the 64 halfwords
reduced to two words, and the end-around carry add. The per-frame
accumulator adds one 16-bit word per cycle. The stages never stall, so a
window that waited for body beats (a deep window) finds its sum in a small
sum queue three cycles after it entered the window queue, and waits there
for it. A window whose block ends in the window, or which has no block,
carries a zero sum and does not wait, so frames without a deep block see
the release timing.

The read-ahead sorts the beats past the window into two queues. A beat
that lies wholly inside the block (128(*j* + 1) <= *E* for beat *j*, *E*
the block end) and is not the frame's last goes to the block queue (eight
entries). Every other beat goes to the body queue (16 beats), and the
first of them that still holds block bytes is also copied into the block
queue, because a sink export clones it. The window entry carries the
number of block beats and the copy flag. The longest block ends at byte
1,274 at most (shim offset 254), in the tenth beat, so a frame has at most
seven block beats and one copy, and its window waits for nothing else.
Every other entry in the block queue belongs to an earlier frame, whose
window is already in the window queue and whose entries leave without this
frame, so the read-ahead cannot deadlock. An assertion bounds the block
entries of a held window below eight and checks that no body beat enters
while a window is held. With a backlog, a deep window that follows short
frames can leave the output idle for up to 13 cycles (eight beats, three
sum stages and two queue stages), once for each such frame.

One cycle after launch, when the header pipeline has registered whether
the frame is stripped and whether it sends a report, a frame with block
queue entries pushes a command into the command FIFO (eight entries). The
head command owns the head of the block queue. A stripped frame's entries
leave at one per cycle as soon as they reach the head, to the clone beat
stream when the frame sends a report and otherwise dropped, so they never
delay its output. Any other frame's block beats are read by the span edit
after the window and before the body queue, and its copy is dropped behind
them. A command leaves with the last of its entries, so the command FIFO
never holds more commands than the block queue holds entries.

The span edit (``mi_dep_span``) takes the frame as a stream of beats with
the span, the metadata and the first-beat fields on the first beat. A span
of *D* deleted words moves the bytes behind it forward by 4\ *D* = 128\ *q*
+ *r* bytes, so output beat *j* takes them from input beats *j* + *q* and
*j* + *q* + 1, moved down by *r* bytes. An insertion of *I* words is the
case *q* = -1 and *r* = 128 - 4\ *I*. The one shifter is therefore a
4-byte-granular selection over the current and the previous input beat,
with a select of *r* / 4 that is fixed for the frame. Each output lane then
takes the unshifted byte ahead of the span, an inserted byte or the shifted
byte, by the lane masks of the span offset, and the output keep is applied
before the output register. A frame with no words passes unshifted.

The span edit sees a stripped frame without its block beats, and without
its second window beat when the shim starts in the first beat and the
block reaches past the window. mi_dep shortens the span by 32 words for
each beat left out, so *q* is 0 or 1 for every stripped frame. A deleting
frame reads input beats 0 to *q* without an output beat. Its
first two output beats leave after the beats that carried the bytes ahead
of the span, so the first two input beats of such a frame are held in two
registers. At the last input beat the output holds ``i_bytes`` + 4\ *I*
bytes for an insertion and 128 - *r* + ``i_bytes`` for a deletion. When that
exceeds one beat, a flush beat with the rest follows from the held last
beat. A flush beat ends its frame one cycle after the frame's last input
beat, so the first beat of the next frame waits one cycle when it would
leave an output beat. The first beat of a deleting frame leaves none, so it
is read beside the flush beat, and a stream of sink frames is read at one
beat per cycle. Input beats that leave no output beat are taken while the
output register is held, and at most two frames are open in the span edit.

The following table gives the cycles between reading a frame's first beat
and its first output beat, and the output beats of a frame of *M* + 1
input beats.

====================  ======================  ============================================
Frame                 First output beat       Output beats
====================  ======================  ============================================
No words              Same cycle              *M* + 1
Insertion of *I*      Same cycle              *M* + 1, or *M* + 2 with the flush beat
Deletion of *D*       *q* + 1 cycles later    *M* + 1 - *q*, or *M* - *q* with no flush beat
====================  ======================  ============================================

A stripped frame's first output beat therefore leaves one or two cycles
later than that of a transit frame, one when the bytes from the block end
up to the end of the first output beat lie in a single beat of its stream
and two otherwise, whatever the block length.

The granule select comes from a register on every beat but the first beat
of an inserting frame, where it is -\ *I* modulo 32 from the result at the
head of the result FIFO, a 5-bit negation beside the FIFO read. A deleting
frame's first beat leaves no output, so its select is always a register.
The path to the output register is the FIFO read, the phase selection of
the input beat, five 2:1 levels of the shifter, the 3:1 lane selection and
the keep mask. The lane masks decode the registered span offset (or the
offset at the FIFO head on a first beat) beside the shifter, and the byte
count of the last beat is one 9-bit add of ``i_bytes`` and a per-frame
constant. The span edit keeps the one registered output of the inserter it
replaces, so DEP_LAT is unchanged.

mi_dep sends a stripped frame's block queue entries to mi_rpt on the clone
beat stream in the cycle after it takes each from the block queue,
registered and as received, before any edit. An assertion checks that
their number equals the frame's ``clone_beats``.

6.6 mi_rpt
----------

mi_rpt has ``i_time_ns``, ``i_req_valid`` and ``i_req``, the clone beat
stream (``i_beat_valid``, ``i_beat``), the report stream ports of mi_top,
driven by its output slice, ``i_rpt_enable``, ``i_node_id``, the register
bus and ``o_events``. Reports are built beat by beat into the report FIFO,
which holds RPT_FIFO_BEATS beats in SRAM.

A request is registered with its length and beat count and decided in the
next cycle, so that the checks start from registers. It is admitted when
its collector's bucket holds one token per beat of the report, the FIFO,
counting the beats reserved for admitted reports not yet built, has room
for all of its beats, and the request queue (eight entries) has room. The
admitted request enters the request queue with its sequence number, and
its beats stay reserved until they leave the FIFO for the output slice.

The builder issues one beat per cycle from the head of the request queue.
Report beat *j* holds the end of frame beat *j* - 1 and the start of frame
beat *j*, so it is one of thirteen windows (at 58 + 4\ *m* bytes, *m* = 0
to 12) of the two frame beats. Frame beats 0 and 1 come from the request's
window and later ones from the clone queue, and a beat that needs a clone
beat waits for it. The first stage registers the two frame beats, the
template with its lengths, the report header, the metadata and the
carry-save sum of the IPv4 header (mi_csa). The second stage selects the
window, inserts the header and the checksum into the first beat and clears
the bytes past the end of the last beat. Its register is the FIFO push,
which always finds room because the beats were reserved.

Clone beats are registered as they arrive. A tracker of eight entries holds
every request with beats past the window, admitted or dropped, with its
beat count. Each beat belongs to the oldest entry. It enters the clone
queue (RPT_FIFO_BEATS beats) when that request was admitted, and is
discarded otherwise. The clone queue never overflows, because every beat
in it belongs to an admitted report whose beats are reserved in the FIFO.

The token buckets are filled through a pipeline. A request in cycle *c*
finds in its collector's bucket the gain up to the ``i_time_ns`` of cycle
*c* - 4, less the tokens taken by the requests before it, so a request
right behind another sees its take. The level register of a bucket holds
the bucket capped at its size up to the ``i_time_ns`` of cycle *c* - 5,
plus the gain from there to cycle *c* - 4, which is not capped. The
request compares the whole tokens of that level, limited to the size,
with its beats. The take is subtracted before the cap, and the next gain
is added after it, so neither the report that fills a bucket nor the one
that empties a full bucket loses gain. The admission path holds only the
whole-token compares, and the 41-bit add of the gain follows the cap, in
the loop of the level register. A write of RPT_RATE or RPT_BURST on the
register bus in cycle *w* sets the rate and the size for the gain from the
``i_time_ns`` of cycle *w* - 2 on.

6.7 mi_csr
----------

mi_csr has the AXI4-Lite ports of mi_top, ``o_rb_req`` and ``i_rb_rsp``,
``o_sweep_active`` and ``o_sweep_addr``, the maintenance request side
(``o_maint_valid``, ``o_maint``, ``o_maint_long``, ``i_maint_ready``),
the returning slot (``i_maint_done``, ``i_maint_result``),
``o_switch_pending`` and ``i_active_bank``, ``i_events`` (the OR of every
unit's events), the stage pulses, ``i_ecc`` (``NUM_RAMS`` events),
``o_ctrl`` (``global_ctrl_t``) and ``o_irq``.

The error log and the ECC_UNCORR bits hold one entry per RAM of the build,
with the flow records at entry ``RAM_FW``. The register decode passes the
stage RAM numbers through and shows entry ``RAM_FW`` as RAM 30
(``RAM_REG_FW`` in mi_csr_pkg), so a build with fewer stages keeps the
register numbers of the full size and has no flops for its absent RAMs.

7. Memories
===========

Every RAM sits behind mi_ram_1p or mi_ram_2p. Arrays over 4,096 bits map to
the ASAP7 fakeram7 (one port) and fakeregfile (one read, one write port)
macros when MI_ASAP7_MACROS is defined, and are behavioural otherwise.
Four arrays are registers instead, because each access reads every entry,
or reads, compares and writes back one entry in a single cycle: the
ternary entries of each stage, the two parse banks, the 64 hysteresis
entries of mi_fw (4,416 bits, past the macro threshold) and the 64 queue
averages of mi_tmd. They carry no check bits.
Both wrappers take ``i_rst_n``. No read or write reaches the array or a
macro in a cycle in which it is low, and an access taken by the input stage
is also dropped when reset is low at the edge that would perform it. The
enables of the input stage are reset inside the wrapper, so the caller's
enables may take any value during reset, and mi_sal and mi_fw_rec drive
theirs without a reset term. Both take their write port from
mi_sweep_write, which gives the port to the unit's write or, while the
reset sweep runs, to the sweep's write of the all-zero code word.
Both wrappers build the macro array in mi_ram_tiles, which takes the shape
of least footprint from the table in mi_ram_pkg, enables one row of tiles
per access and holds the last read word. The two-port wrapper can instead
take its ports one cycle ahead (INPUT_STAGE) and register them per group of
eight tile rows, so no address, enable or write-data net reaches every
tile. A group loads only for an access to its own rows, and read data then
follows the request by two cycles. The wrapper can also register the word
selected across the tile rows (OUTPUT_STAGE), which adds a cycle. The
stateful ALU takes the input stage whenever its read leads execution by more
than two cycles (as in the stage), and then has one fetch register fewer, so
its latency does not change. The flow record takes both stages, because its
row select spans 128 tile rows at full size, and its read takes three
cycles. mi_fw computes the flow hash in the cycle in which the slot arrives
and registers the record index, so that the hash and the group select of
the input stage fall in different cycles. The read starts in the next
cycle, which makes FW_LAT one cycle longer than TMD_LAT. The stateful ALU
and the flow record read a word several cycles before they write it back,
so their reads miss the writes issued meanwhile. Both take those writes
from mi_write_history, which holds the write on the RAM port and the ones
before it back to the cycle of the read, and returns the newest one to the
same word in place of the RAM word. The access just ahead is still
executing in that cycle, so its result is taken in the execute cycle
instead. The
delay line, the side FIFO and the header-result FIFO are mi_fifo_dw, a FIFO on one
one-port RAM of twice the entry width that writes two entries on one cycle
and reads two on another. The window, body and result FIFOs of mi_dep and
the request queue, clone queue and report FIFO of mi_rpt are
mi_fifo_sliced, which places several
mi_fifo_dw side by side on bit slices of the entry, so that each slice can
be laid out as a block of its own. Every slice sees the same push and pop,
slice 0 gives the handshake and fill count, and an assertion checks that
all slices agree. Every table RAM stores SECDED code words from
mi_secded_enc and checks them with mi_secded_dec, which forms the check
bits again with its own mi_secded_enc. The exact-match banks
are one RAM per way, so an entry write never needs a read. Each bank takes
the slot in the first cycle of the stage, hashes the key there and
registers the RAM request once per way, so no address or enable net
reaches more than one way's tiles. Each address copy loads under its way's
own enable, which keeps synthesis from merging the copies. The lookup
latency does not change.

8. Unit Boundaries
==================

8.1 Rule
--------

Each unit is laid out alone under syn/pnr/constraint.sdc at the 2,778 ps
period, so the timing between two units is met only if both ends keep one
rule. Every output that leaves a unit is driven by a register, or by a few
gates after registers, and is valid within 556 ps of the clock edge. Every
input reaches its first register within the remaining 2,222 ps. A unit that
passes its layout then meets every neighbour that passes its own. The
logic of mi_top between units belongs to no layout, so it is wiring, a
register or one of the listed gates. Deeper logic between units is either
registered in mi_top or moved into the unit that takes it.

The register bus (section 5.1), the returning maintenance slot (section
5.3) and the byte count of an output beat (section 6.5) are registered for
this rule. The header path needs no register, because every header-path
output is a register. Each unit takes its reset from a register of its own
in mi_top, two registers from ``i_rst_n`` (RST_LAT). The input ready of
mi_rx is its ``tready_r`` register, and mi_top gates it at the block port
with ``i_rst_n`` and a register of the reset tree, as it gates every other
handshake of the block ports (Datasheet, section 12). The ports thus close
in the first cycle of reset without a path from an input of a unit to one
of its outputs, and the units see the gated handshakes.

8.2 Exceptions
--------------

The outputs that leave a unit a few gates after its registers are listed
in the following table. The arrival is the latest arrival after the clock
edge at the slow corner, before placement, from ``make synth`` on the tree
of commit e7d9e93 (RTL commit d64c237). It is taken from the unit's own run
for a unit output and from the top run with the unit models for a net of
mi_top. The boundary report of that run names only the worst pin of each
unit, so three arrivals are from earlier runs and were not queried again.
The arrivals of the delay line ``o_pop_valid`` and of ``i_events`` are from
the run of RTL commit 1c0ba12, and the arrival of ``i_tx_lport`` is from the
run of RTL commit 7d9253b.

==============================  ===================================  =====================================  ==============
Output                          Gates                                Reason                                 Arrival
==============================  ===================================  =====================================  ==============
mi_csr ``o_maint_valid``        OR2 of the queue count, AND2 with    Valid follows the queue count          245.7 ps
                                the inverted sweep flag              register
mi_csr ``o_maint``,             Select of the command, bank or       The head of the queue names the        380.9 ps, ``o_maint_long`` 281.6 ps
``o_maint_long``                scrub request on the head kind       request
mi_stage ``o_ecc`` (RAM_SAL)    AND3 of the route flag and the two   A table write's own read logs          354.9 ps
                                opcode bits, ANDN2 into each error   nothing
                                bit
mi_dep ``o_dl_ready``           Select of a queue's push ready on    A read-ahead beat moves on in the      530.1 ps
                                ``fetch_pos_r``, OR2 with the        cycle its successor arrives
                                inverted ``fetch_valid_r``
mi_dep ``o_hrf_ready``          OR3 of the window queue count,       The window and the result credit       338.0 ps
                                AND2 with the inverted credit bit    are both needed
Delay line and header-result    OR3 of the staging count             Valid follows the count register       265.7 ps (delay line), 233.4 ps (header-result FIFO)
FIFO ``o_pop_valid``
mi_top ``i_hrf_pop`` of mi_rx   AND2 of the header-result FIFO       The credit returns on the pop          465.6 ps
                                ``o_pop_valid`` and ``o_hrf_ready``
mi_top ``i_tx_beat`` of mi_tmd  AND2 of ``o_m_tvalid`` and the       Utilization counts accepted beats      236.8 ps from mi_dep and ``ports_open_r``, 654.6 ps from the block input ``i_m_tready``
                                block input ``i_m_tready`` after
                                its AND3 with ``i_rst_n`` and
                                ``ports_open_r``
mi_top ``i_tx_lport`` of        MUX2 of ``o_m_eg_port`` and          The port is sampled on the first       178.1 ps
mi_tmd                          ``tx_lport_r`` on ``o_m_sof``        beat
mi_top ``i_events`` of mi_csr   OR4 of the four event registers      mi_csr registers it on entry           137.8 ps
==============================  ===================================  =====================================  ==============
