.. ============================================================================
.. interface.rst : Marshal-INT port and register specification
.. ============================================================================

================================================
Marshal-INT Egress Telemetry Pipeline: Datasheet
================================================

1. Description
==============

Marshal-INT is an egress match-action pipeline for an in-band network
telemetry transit node. It sits between a traffic manager and a pair of
100GbE MACs, takes one frame per clock cycle at most on a 1,024-bit
AXI4-Stream bus at 360 MHz, and gives every frame back once and in order.
On the way each frame is parsed, passes six match-action stages with
stateful register arrays, may have up to 48 bytes of per-hop metadata
inserted into its telemetry stack, and has its lengths and checksums
updated. A flow watch raises change-triggered reports for 65,536 flows,
which leave on a second 1,024-bit stream towards a collector.

The block runs on one clock (``i_clk``) with one synchronous, active-low
reset (``i_rst_n``). Time arrives as a 64-bit nanosecond count in the same
clock domain.

Frame lengths in this document are bus bytes, that is the bytes carried on
the stream with the FCS excluded, because the MAC appends it.

The block is built in one of two configurations, chosen at compile time.
The full-size configuration is the product. The reduced configuration
(define ``MI_REDUCED``) is a smaller build of the same logic for layout and
formal proofs. This document gives full-size figures unless it names the
reduced configuration. The sizes of both are listed in the following table,
and every other size is the same in both, including the 1,024-bit streams,
the 256-byte header window, the twelve metadata words and the latency of
each unit.

================  ==========================================  =========  =======
Package name      Size                                        Full size  Reduced
================  ==========================================  =========  =======
NUM_STAGES        Match-action stages                         6          1
NUM_CONT          Header vector containers                    64         16
NUM_OPS           Operations per action program               16         4
EM_ROWS           Exact-match rows per bank                   512        16
TCM_ENTRIES       Ternary entries per stage                   64         8
ACT_PROGS         Action programs per stage                   32         8
SAL_WORDS         Stateful ALU words per stage                16,384     64
FW_RECORDS        Flow records                                65,536     256
PG_ENTRIES        Parse graph entries per bank                64         16
PRS_STEPS         Parse steps                                 12         6
NUM_INST          Header instances                            16         8
RPT_FIFO_BEATS    Report FIFO beats                           32         16
DL_BEATS          Delay line beats                            256        64
HRF_DEPTH         Header-result FIFO entries                  128        64
SIDE_DEPTH        Header-location entries                     64         16
================  ==========================================  =========  =======

In the reduced configuration the parser keeps its full-size latency, so a
frame spends the same cycles in the parser with six steps as with twelve.
A frame that needs a seventh step has a parse error. Instances 8 to 15 do
not exist, so the instance fields of PG_NEXT and CMAP hold three bits (bit
27 of PG_NEXT and bit 13 of CMAP are ignored on a write and read as zero),
MD_HDR_VALID bits 15:8 and the words MD_HDR_OFF2 and MD_HDR_OFF3 read as
zero. Parse graph entries 16 to 63 and containers 16 to 63 are outside the
register map. Containers 16 to 63 do not exist. As a source word, a flow
hash word (FW_HASH_SEL) or the User container (TMD_USER_CONT) they read as
zero, and an operation or a stateful ALU output that names one writes
nothing.

An action program of the reduced configuration holds operations 0 to 3.
Words 4 to 15 of an action program write are not stored and read as zero.
An action number of 8 or more selects its program modulo 8. The
exact-match row is bits 3:0 of the CRC (section 5.2), and the stateful ALU
index is bits 5:0 of its source word (section 5.6).

SIDE_DEPTH is the number of frames whose header locations, found by the
parser for the deparser, can wait while their slots pass the stages, the
telemetry unit and the flow watch. One slot enters that part of the header
path per cycle and each takes a fixed number of cycles there, so at most 54
frames (14 in the reduced configuration) wait at once and the entries never
run out.
SIDE_DEPTH therefore sets no limit that is seen at the ports. It never
holds the input off and does not bound the frames in flight, which are
bounded by DL_BEATS and HRF_DEPTH (section 3.5).

2. Ports
========

2.1 Port list
-------------

The ports of ``mi_top`` are listed in the following table. Widths use the
package ``mi_pkg`` names with their full-size values.

=====================  =====  =====  ============================================
Port                   Dir    Width  Description
=====================  =====  =====  ============================================
i_clk                  in     1      Clock, 360 MHz
i_rst_n                in     1      Synchronous reset, active low (section 12)
i_time_ns              in     64     Current time in nanoseconds
i_s_tvalid             in     1      Frame in: valid
o_s_tready             out    1      Frame in: ready
i_s_tdata              in     1024   Frame in: data, byte 0 in bits 7:0
i_s_tkeep              in     128    Frame in: byte keep
i_s_tlast              in     1      Frame in: last beat
i_s_sof                in     1      Frame in: start of frame, sideband valid
i_s_ig_port            in     16     Sideband: ingress port
i_s_eg_port            in     16     Sideband: egress port
i_s_qid                in     6      Sideband: queue ID
i_s_enq_depth          in     21     Sideband: enqueue depth in cells
i_s_deq_depth          in     21     Sideband: dequeue depth in cells
i_s_ig_ts              in     48     Sideband: ingress timestamp, ns
i_s_err                in     1      Sideband: frame errored upstream
o_m_tvalid             out    1      Frame out: valid
i_m_tready             in     1      Frame out: ready
o_m_tdata              out    1024   Frame out: data
o_m_tkeep              out    128    Frame out: byte keep
o_m_tlast              out    1      Frame out: last beat
o_m_sof                out    1      Frame out: start of frame
o_m_eg_port            out    16     Frame out: egress port, first beat
o_m_qid                out    6      Frame out: queue ID, first beat
o_m_err                out    1      Frame out: error, last beat
o_r_tvalid             out    1      Report out: valid
i_r_tready             in     1      Report out: ready
o_r_tdata              out    1024   Report out: data
o_r_tkeep              out    128    Report out: byte keep
o_r_tlast              out    1      Report out: last beat
o_r_sof                out    1      Report out: start of report
o_r_collector          out    2      Report out: collector number, first beat
i_axil_awvalid         in     1      AXI4-Lite write address valid
o_axil_awready         out    1      AXI4-Lite write address ready
i_axil_awaddr          in     16     AXI4-Lite write address
i_axil_awprot          in     3      AXI4-Lite write protection, ignored
i_axil_wvalid          in     1      AXI4-Lite write data valid
o_axil_wready          out    1      AXI4-Lite write data ready
i_axil_wdata           in     32     AXI4-Lite write data
i_axil_wstrb           in     4      AXI4-Lite write strobes
o_axil_bvalid          out    1      AXI4-Lite write response valid
i_axil_bready          in     1      AXI4-Lite write response ready
o_axil_bresp           out    2      AXI4-Lite write response
i_axil_arvalid         in     1      AXI4-Lite read address valid
o_axil_arready         out    1      AXI4-Lite read address ready
i_axil_araddr          in     16     AXI4-Lite read address
i_axil_arprot          in     3      AXI4-Lite read protection, ignored
o_axil_rvalid          out    1      AXI4-Lite read data valid
i_axil_rready          in     1      AXI4-Lite read data ready
o_axil_rdata           out    32     AXI4-Lite read data
o_axil_rresp           out    2      AXI4-Lite read response
o_irq                  out    1      Interrupt, level, active high
=====================  =====  =====  ============================================

2.2 Cycle convention
--------------------

Cycles are counted by rising edges of ``i_clk``. A beat is accepted in
cycle *c* when its ``tvalid`` and ``tready`` are both high at the rising
edge that ends cycle *c*. Every output of the block is driven from a
register, except that the handshake outputs and ``o_irq`` are each a
register gated with ``i_rst_n`` and with a register of the reset tree
(section 12.1). These outputs therefore have one gate on a path from the
input ``i_rst_n``, which must be driven from a register of the ``i_clk``
domain and arrive within 278 ps of the clock edge, a tenth of the period.
The other inputs arrive within 556 ps.

3. Frame Streams
================

3.1 Input stream and sideband
-----------------------------

A frame is a run of accepted beats from a beat with ``i_s_sof`` high up to
and including the next beat with ``i_s_tlast`` high. The sideband inputs
are sampled on the start-of-frame beat only. Byte *i* of a beat is
``tdata[8i+7:8i]`` and is present when ``tkeep[i]`` is high. Byte 0 of the
first beat is the first byte of the Ethernet destination address.

A well-formed frame has every ``tkeep`` bit high on every beat but the
last, and on the last beat a nonzero run of high bits that starts at bit 0.
Any other pattern is a malformed keep. The received length of a frame is
128 bytes for every beat before the last plus the number of high ``tkeep``
bits of the last beat, saturated to 16,383. This rule is applied to
malformed frames as well, except that every beat of a frame ended by an
abort counts 128 bytes, because each arrived as a beat before the last.
Only the length saturates, and a longer frame leaves with every byte it
brought. A frame whose received length saturates is a giant at every
setting of GIANT_LIMIT, because it is longer than the largest good frame
that the register can name. A frame whose received length is zero is
discarded whole and counted in RX_RUNT only.

``o_s_tready`` is low while the ports are closed by a reset, during the
reset sweep (section 12), and while the delay line or the header-result FIFO is full
(section 3.5). It can also be low for up to four cycles to make room for a
maintenance slot (section 10.3), and for one cycle after a one-beat frame
is aborted by a one-beat frame, to make room for the second header slot.

The following input cases have a fixed outcome.

============================================  ================================================
Case                                          Outcome
============================================  ================================================
Beat without ``i_s_sof`` outside a frame      Accepted and discarded, counted in RX_DISCARD
Beat with ``i_s_sof`` inside an open frame    The open frame ends at its previous beat, which
                                              becomes its last beat with an error (an abort,
                                              counted in RX_SOF_ABORT). The new beat starts a
                                              new frame.
Last beat with ``tkeep`` all zero             The frame ends at its previous beat, with a
                                              malformed keep error
============================================  ================================================

After reset, mi_rx discards beats until the first beat with ``i_s_sof``
high, so the tail of a frame cut by the reset is never taken as a frame.

3.2 Receive errors
------------------

A frame is errored when any of the following holds: ``i_s_err`` was high
on its first beat, its received length is below RUNT_LIMIT, its received
length is above GIANT_LIMIT, it has a malformed keep, or it was aborted by a
start-of-frame beat.

The header slot of a frame (section 4.1) is issued when its second beat is
accepted. The slot of a one-beat frame is issued when that beat is accepted
with ``i_s_tlast`` high, or else when the beat that ends the frame (a
start-of-frame beat, or a last beat with ``tkeep`` all zero) is accepted. A
frame is complete at its slot when it has one beat, or two beats of which
the second has ``i_s_tlast`` high. A two-beat frame that is aborted, or
that is ended by a third beat with ``tkeep`` all zero, is therefore not
complete at its slot. An error known when the slot is issued is an early
error, as the following table gives.

============================================  ==============================================
Error                                         Early when
============================================  ==============================================
Sideband error                                Always
Malformed keep                                Found on the first or second beat
Runt or giant                                 The frame is complete at its slot
Abort by a start-of-frame beat                The frame had one beat when it was aborted
============================================  ==============================================

An abort known at that point is reported in MD_STATUS as a malformed keep.
An errored frame with an early error is a bypass frame: it is not parsed,
takes no part in table lookups, state updates, averages or reports, and leaves unmodified with ``o_m_err`` high on
its last beat. An error found later (a runt or giant frame that is not
complete at its slot, a malformed keep found after the second beat, an
abort of a frame of two or more beats) is a late error. Such a frame is
processed exactly as a good frame, including its report, and only its last
output beat carries ``o_m_err``.

3.3 Output stream
-----------------

Every accepted frame that is not discarded leaves on the output stream
once and in arrival order. ``o_m_sof``, ``o_m_eg_port`` and ``o_m_qid`` are
valid on the first beat, ``o_m_err`` on the last beat. The output keep is
always well formed: every beat but the last is full, and the last beat
carries the frame's remaining bytes from byte 0 up. Output data follow the
received-length rule of section 3.1, before its saturation, even for a
malformed input keep. Bytes whose input keep bit was low leave as they were
driven. Data bytes outside ``o_m_tkeep`` are zero, ``o_m_eg_port`` and
``o_m_qid`` are zero except on the first beat, and ``o_m_err`` is zero
except on the last beat.

The output beats of a frame are the input beats with the edits of section 7
and, when insertion takes place, 4*n* bytes inserted at the stack offset,
where *n* is the hop word count. The output length is the received length,
before its saturation, plus 4*n*. When the output needs more beats than the input, the extra beat
follows directly. A sink frame (section 6.5) leaves with its telemetry block
of 4*L* bytes removed, where *L* is its shim length, so its output length is
the received length minus 4*L*. The input beats that the removal leaves
without a byte are read and dropped, and the output beats follow each other
directly. While frames and their header results are waiting, the
output presents a new beat in every cycle in which the previous one was
accepted, so no idle cycle separates two frames.

A frame that is cut by a reset is not completed. The next beat on the
output after a reset has ``o_m_sof`` high, and the partner must drop a
frame that is followed by a start-of-frame beat before its last beat. The
report stream behaves in the same way.

3.4 Header-path length
----------------------

Every unit that needs a frame length before the last beat has arrived (the
MTU check, programs through MD_LENGTH, flow watch) uses the header-path
length, which is defined as follows.

========================================  =====================================  ==========================
Frame                                     Header-path length                     Flags in MD_STATUS
========================================  =====================================  ==========================
Complete at its slot (section 3.2)         Received length                        none
Other, outer header of class IPv4          IPv4 offset + IPv4 total length        len_from_ip
Other, outer header of class IPv6          IPv6 offset + 40 + payload length      len_from_ip
Other, no IP header                        0                                      len_unknown
========================================  =====================================  ==========================

The outer IP header is the first header of class IPv4 or IPv6 found by the
parser. A length from the IP header that exceeds 16,383 is saturated to
16,383, the largest value of MD_LENGTH, and len_from_ip is set as for any
other length from the IP header. A frame whose length is unknown cannot
be checked against the MTU and never has words inserted (section 6.4).

3.5 Input hold-off
------------------

Every accepted beat counts against the delay line from the cycle in which
it is accepted up to and including the cycle in which the deparser takes it
from the delay line. ``o_s_tready`` is low in the cycle after any cycle in
which DL_BEATS beats count. A beat that is never stored (a discarded beat, a
last beat with ``tkeep`` all zero, or the beat of an empty frame) stops
counting no later than three cycles after it was accepted. In the same way,
a frame counts against the header-result FIFO from the cycle in which its
first beat is accepted up to and including the cycle in which the deparser
takes its header result, and ``o_s_tready`` is low in the cycle after any
cycle at whose end HRF_DEPTH frames count. An empty frame stops counting
when it is discarded.

The receive unit passes a beat on to the delay line only after the next
beat of the input has been accepted, because that beat decides whether the
frame ends at the beat before it (section 3.1). A beat with ``i_s_tlast``
high is passed on at once. While the input is held off inside a frame, the
newest beat of that frame therefore waits in the receive unit and counts,
and once the other beats are stored the delay line holds DL_BEATS - 1
beats. While the input is held off between frames, it holds DL_BEATS.

The deparser takes beats and header results ahead of the output, and goes
on taking them while the output is held not ready until its own buffers
are full. They hold at most 54 beats (the first one or two beats of up to
12 frames, 16 later beats, 8 beats that lie wholly inside a telemetry
block, the second beat of a frame whose window waits for the end of its
block, two beats on their way in and three output beats) and the header
results of at most 11 frames. When the output is held not ready from a time
when the block holds no frame, and no maintenance slot is pending,
``o_s_tready`` stays high until DL_BEATS beats or HRF_DEPTH frames have
been accepted, and the input takes no more than DL_BEATS + 54 stored beats
and HRF_DEPTH + 11 frames in all.

4. Header Processing
====================

4.1 Header path
---------------

For each frame mi_rx issues one header slot that carries the first 256
bytes of the frame (the window, or the whole frame when it is shorter) and
its sideband. The slot passes the parser, the six match-action stages and
the telemetry unit, one slot per cycle, and never waits. Its result is
placed in the header-result FIFO, and the deparser joins it with the
frame's beats from the delay line. Slots that carry no frame are empty or
maintenance slots (section 10).

4.2 Header vector and source space
----------------------------------

The header vector has 64 containers of 32 bits, filled by the parser from
the container map and rewritten by the stages. Operands and keys address a
source space of 128 words. Words 0 to 63 are the containers. Words 64 to 80
are the metadata words of the following table, and words 81 to 127 read as
zero. Only the containers and MD_CTRL can be written by a program. Multi-byte
fields are big-endian, so container bits 31:24 hold the first byte.

============  =====  ===========================================================
Word          Index  Contents
============  =====  ===========================================================
MD_PORTS      64     31:16 ingress port, 15:0 egress port
MD_QID        65     5:0 queue ID
MD_ENQ_DEPTH  66     20:0 enqueue depth
MD_DEQ_DEPTH  67     20:0 dequeue depth
MD_IG_TS_HI   68     15:0 ingress timestamp bits 47:32
MD_IG_TS_LO   69     ingress timestamp bits 31:0
MD_LENGTH     70     13:0 header-path length
MD_STATUS     71     0 sideband error, 1 runt, 2 malformed keep, 3 truncated,
                     4 parse error, 5 telemetry block found, 6 len_from_ip,
                     7 len_unknown, 15:8 final parser state, 16 parse bank,
                     17 giant
MD_HDR_VALID  72     15:0 header instance valid bits
MD_HDR_OFF0   73     Offsets of instances 0 to 3, instance 0 in bits 7:0,
                     zero for an instance that is not valid
MD_HDR_OFF1   74     Offsets of instances 4 to 7
MD_HDR_OFF2   75     Offsets of instances 8 to 11
MD_HDR_OFF3   76     Offsets of instances 12 to 15
MD_SHIM       77     Shim word as received (zero without a telemetry block)
MD_TEL0       78     Telemetry header word 0 as received
MD_TEL1       79     Telemetry header word 1 as received
MD_CTRL       80     Control word: 7:0 predicates, 9:8 collector,
                     10 insertion disable, 11 flow watch enable, 12 sink
============  =====  ===========================================================

When a frame enters the first stage its control word is zero except bit
12 (sink), which is SINK_PORTS bit *p* for egress port bits 2:0 equal to
*p*. SINK_PORTS is sampled when the frame's slot leaves the parser.

MD_STATUS bits 0, 1, 2 and 17 hold the early receive errors of section
3.2. A frame with an early error is a bypass frame and no program runs on
it, and a late error is not known while the slot passes the stages, so a
program always reads these four bits as zero. They are kept in the word
for the fixed layout.

4.3 Parse graph
---------------

The parser runs up to twelve steps, one header per step. Each step has a
state, a header offset in the window, a key offset and a length offset.
The first step takes its state and offsets from PRS_INIT at offset 0. A
step reads the 32-bit lookahead word at header offset + key offset and the
length byte at header offset + length offset. Bytes past the window, or
past the end of a frame that is complete at its slot (section 3.2), read
as zero.

The key is the state, two flags and the lookahead word. The port flag is
set when lookahead bits 15:0 equal PRS_SHIM_PORT. The DSCP flag is set when
the DSCP of the latest header of class IPv4 or IPv6 already parsed, masked
by PRS_SHIM_DSCP mask, equals the PRS_SHIM_DSCP value under the same mask.
The DSCP is bits 7:2 of IPv4 byte 1, or bits 27:22 of the first IPv6 word.
The 64 entries compare the key under their mask, and the lowest-numbered
valid entry that matches is taken.

A step applies the following rules in order.

#. If the state is 0 (accept), parsing has ended.
#. If the header offset is at or past the end of a frame that is complete
   at its slot, the frame is truncated.
#. If the header offset is 256 or more, the frame has a parse error.
#. If no entry matches, parsing ends and the header is not recorded.
#. The header length is ``len_base + (((byte & len_mask) >> len_shift) <<
   len_scale)``. If the header passes the end of a frame that is complete
   at its slot, the frame is truncated. Otherwise, if it passes byte 256 or
   its length is odd, the frame has a parse error.
#. The entry's instance is recorded as valid with the header offset and
   the entry's class. A later header with the same instance replaces it.
#. The next step takes the entry's next state and offsets, at the header
   offset plus the header length.

If a thirteenth step would be needed (the state is not 0 after twelve
steps), the frame has a parse error. A truncated or parse-error frame is
counted, takes no part in lookups, state updates, averages or reports, and
leaves unmodified. Its last beat carries ``o_m_err`` only when the frame
also has a late receive error (section 3.2).

The frame has a telemetry block when the parse records a header of class
shim and, as the next recorded header, a header of class telemetry that
starts exactly 4 bytes behind the shim and is at least 8 bytes long. The
first such pair counts. A shim
that is not followed in this way does not start a block, and a later pair
can still count. The parser keeps the offset of the block's shim as it
parses, so headers recorded later in the instances of the shim or the
telemetry header do not move or remove the block. This decides whether the
frame is processed for telemetry (section 6.4). The shim and telemetry
header words are read at the block's offset, and the deparser writes the
new shim word there and the new telemetry header word 0 four bytes behind
it, inserts the metadata 12 bytes behind it, and adds to the lengths of the
headers in front of it (section 7). A program that parses the shim as a
header of another length than 4 bytes, or the telemetry header as a
header shorter than 8 bytes, gives its frames no telemetry block.

The header classes are listed in the following table.

=====  ==========  ==============================================
Code   Class       Use
=====  ==========  ==============================================
0      Other       No edits
1      IPv4        Total length and header checksum updated
2      IPv6        Payload length updated
3      UDP         Length and checksum updated
4      TCP         Checksum updated
5      Shim        Telemetry shim
6      Telemetry   Telemetry header
=====  ==========  ==============================================

The longest stack (Ethernet, two VLAN tags, IPv6 with two extension
headers, UDP, GENEVE with options, inner Ethernet, inner IP, inner UDP or
TCP, shim and telemetry header) fits twelve steps when the program parses a
UDP header and the tunnel header behind it as one header of class UDP, as
the default program of the reference driver does. Its length rule reads
the GENEVE option length at offset 8.

4.4 Container map
-----------------

Container *c* is filled from map entry *c*. When the entry is valid, its
instance is valid, and its four bytes at instance offset + 4 x word lie
within the window and the frame, the container holds those bytes with the
bytes outside the entry's byte mask set to zero, and its location is
valid. Otherwise the container is zero and has no location. Byte mask bit 3
stands for the first byte.

4.5 Parse banks
---------------

The parse graph, the container map and the PRS registers exist in two
banks. Each frame is parsed with the bank that was active when its slot
entered the parser, and it carries the container locations it was parsed
with to the deparser, so a frame is never parsed or written back with a
mix of banks. Software writes the inactive bank and then requests a switch
by writing BANK_SWITCH. The switch travels as a maintenance slot. Every
frame ahead of it uses the old bank, and every frame behind it the new
one. STATUS.switch_pending is high from the request until the slot leaves
the header path. A write to the active bank, or to either bank while a
switch is pending, is refused with SLVERR and has no effect. Reads of both
banks are allowed at any time.

5. Match-Action Stages
======================

5.1 Keys
--------

Each stage builds two 128-bit keys from the header vector as it enters the
stage, one for exact match and one for ternary match. Each key is the
concatenation of four source words, the first in bits 127:96, ANDed with a
128-bit key mask. A disabled stage (STAGE_CTRL.enable low) passes every
frame unchanged after the same number of cycles, and makes no lookup, no
state update and no count.

5.2 Exact match
---------------

The exact-match table holds 4,096 entries in two banks of 512 rows of five
ways. Bank *b* is indexed by bits 8:0 of a CRC-32 of the masked key with
polynomial 0x04C11DB7 for bank 0 and 0x1EDC6F41 for bank 1. The CRC starts
at zero, takes the key from bit 127 down to bit 0 with no reflection and no
final inversion, and shifts one bit at a time::

    crc = 0
    for i = 127 downto 0:
        feedback = crc[31] xor key[i]
        crc = (crc << 1) xor (feedback ? poly : 0)

A way hits when it is valid and its key equals the masked key. When more
than one way hits, bank 0 wins over bank 1 and the lower way wins within a
bank. A way whose read has an uncorrectable ECC error does not hit.
Software places keys with the cuckoo insert of section 10.4.

5.3 Ternary match
-----------------

The ternary table holds 64 entries of a 128-bit value and mask. Entry *e*
hits when it is valid and ``((key xor value) and mask) == 0``. The lowest
hitting entry wins, and its action number and data come from the ternary
result table. An uncorrectable error in that read makes the lookup a miss.

5.4 Action selection
--------------------

An exact-match hit selects the entry's action number and 128-bit action
data. Otherwise a ternary hit selects the result of the winning entry.
Otherwise the stage's default action and default data apply. The stage
counts exact-match hits and misses and ternary hits and misses for every
lookup, each table on its own.

5.5 Action programs
-------------------

The action number selects one of 32 programs. A program has 16 operations,
a stateful ALU enable and a stateful ALU instruction number. All
operations read the header vector and control word as they entered the
stage, and their results are written together. When two operations write
one container, the higher-numbered one wins. Every written container is
marked dirty, even when its value does not change. A program read with an
uncorrectable ECC error executes no operation and no stateful ALU
instruction.

An operation word has the fields of the following table.

=======  =======  ===================================================
Bits     Field    Meaning
=======  =======  ===================================================
3:0      code     Operation code
9:4      dst      Destination container
18:10    a        Operand A: bits 8:7 kind, bits 6:0 index
27:19    b        Operand B: bits 8:7 kind, bits 6:0 index
31:28    pred     0 always, 1 exact-match or ternary hit, 2 neither,
                  8 + *n* predicate bit *n*, other values never
=======  =======  ===================================================

An operand of kind 0 is source word *index*, kind 1 is action data word
*index* bits 1:0 (word 0 is data bits 31:0), kind 2 is the immediate
*index* (0 to 127) and kind 3 is zero. The operation codes are listed in the
following table. Arithmetic is unsigned and modulo 2^32.

=====  ======  ====================================================
Code   Name    Result
=====  ======  ====================================================
0      NOP     No write
1      SET     dst = B
2      COPY    dst = A
3      ADD     dst = A + B
4      SUB     dst = A - B
5      SHL     dst = A << B[4:0]
6      SHR     dst = A >> B[4:0]
7      MIN     dst = min(A, B)
8      MAX     dst = max(A, B)
9      CTRL    Control word bits 12:0 = (old and not A) or (B and A)
=====  ======  ====================================================

Codes 10 to 15 write nothing. A destination at or above the container
count writes nothing, and a CTRL operation ignores its destination.

5.6 Stateful ALU
----------------

Each stage has an array of 16,384 registers of 64 bits. When the program
enables it, the frame's register index is bits 13:0 of the source word
named by SAL_CTRL, read as the frame entered the stage. The register is
split into lo (bits 31:0) and hi (bits 63:32). The instruction named by the
program (one of eight SAL_INSTR registers) computes, with operand values
taken as for operations:

* the predicate *p* = compare(lo, cmp operand), with compare one of true,
  equal, not equal, lower, greater or equal, greater, lower or equal, false
  (unsigned);
* new lo = update(p ? lo_true : lo_false, lo, lo operand);
* new hi = update(p ? hi_true : hi_false, hi, hi operand);
* the output, one of old lo, new lo, old hi and new hi.

The updates are keep, set (operand), add, subtract, minimum, maximum and
zero, and update code 7 keeps the value. The register is written with new lo and new hi. When SAL_CTRL enables
them, the output is written to container SAL_CTRL.dst (marked dirty) and
*p* to predicate bit SAL_CTRL.pred_bit. These writes take effect after the
operations and win over them. An output container at or above the
container count writes nothing and marks nothing dirty, and the register
and the predicate are still written.

Frames update the array strictly in arrival order. A frame always reads the
value left by the frame before it on the same index, whatever the spacing
of the frames and whatever maintenance or scrub slots pass between them.
An uncorrectable ECC error on the read is counted, and the raw value is
used.

6. Telemetry
============

6.1 Shim and telemetry header
-----------------------------

The telemetry block is a 4-byte shim, an 8-byte telemetry header and the
metadata stack. Each hop pushes its words onto the front of the stack,
directly behind the telemetry header. The shim rides behind a UDP header
whose destination port equals PRS_SHIM_PORT, or behind a TCP header whose
IP header has a DSCP matching PRS_SHIM_DSCP. The parse graph program
decides which of the two it recognizes. The shim has the fields of the
following table.

=======  ======  =========================================================
Bits     Field   Meaning
=======  ======  =========================================================
31:28    type    1 for a metadata stack, other values are not processed
27:24    -       Reserved, forwarded unchanged
23:16    length  Words of shim, header and stack together
15:0     next    Original destination port or DSCP, forwarded unchanged
=======  ======  =========================================================

The telemetry header has two words with the fields of the following table.

=====  =======  =======  ====================================================
Word   Bits     Field    Meaning
=====  =======  =======  ====================================================
0      31:28    version  1, other values are not processed
0      27:26    -        Reserved
0      25       E        Remaining hop count was zero at a hop
0      24       M        Insertion would have passed the MTU at a hop
0      23:13    -        Reserved
0      12:8     hop_ml   Words each hop adds
0      7:0      rhc      Remaining hop count
1      31:16    bitmap   Instruction bitmap
1      15:0     domain   Forwarded unchanged
=====  =======  =======  ====================================================

6.2 Metadata words
------------------

The instruction bitmap selects the hop's words. They are placed in the
order of the following table, from bit 15 down, and bits 5 to 0 add no
word, so the all-ones bitmap gives exactly twelve words.

=====  ========  =====  ========================================================
Bit    Name      Words  Contents
=====  ========  =====  ========================================================
15     Node      1      NODE_ID
14     Ports     1      31:16 ingress port, 15:0 egress port
13     Latency   1      Hop latency
12     Queue     1      29:24 queue ID, 23:0 dequeue depth
11     Ingress   2      Ingress timestamp, bits 47:32 in word 1 bits 15:0,
                        bits 31:0 in word 2
10     Egress    2      Egress time bits 47:0, laid out as for bit 11
9      Qavg      1      Average dequeue depth of the queue, 24.8 fixed point
8      Util      1      Average bytes per interval of the local port
7      Enqueue   1      20:0 enqueue depth
6      User      1      Container TMD_USER_CONT as it leaves the last stage
5:0    -         0      None
=====  ========  =====  ========================================================

Reserved bits of a word are zero.

6.3 Time, latency and averages
------------------------------

A frame's egress time is the value of ``i_time_ns`` at the rising edge that
ends cycle *A* + 77, where *A* is the cycle in which the beat that issues
its header slot (section 3.2) was accepted. For a one-beat frame that
directly follows a one-beat frame aborted by its start-of-frame beat, the
slot and the sample are one cycle later. Each match-action stage accounts
for 8 of the 77 cycles, so the reduced configuration of one stage samples
at *A* + 37. The hop latency is the egress time minus the ingress timestamp
modulo 2^48, saturated to 2^32 - 1. It is correct across the wrap of the
48-bit timestamp. ``i_time_ns`` may step forward by any amount from one
cycle to the next, and section 9.2 gives what the token buckets gain from
such a step.

Every frame that is not bypassed, truncated or parse-errored updates the
average dequeue depth of its queue, in arrival order::

    avg = avg + (((deq_depth << 8) - avg) >>> QAVG_K)

with signed arithmetic wide enough not to overflow and ``>>>`` an
arithmetic shift (rounding down). The Qavg word carries the average after
the frame's own update.

The utilization of each of the eight local egress ports (egress port bits
2:0) is measured on the output stream. Every output beat that is accepted
adds its number of bytes to the count of its frame's local port. Intervals
of UTIL_INTERVAL cycles follow each other from the first cycle after reset.
At the end of each interval every port's average is updated with its count,
which then restarts from zero::

    util = util + (((count << 8) - util) >>> UTIL_K)

The Util word is bits 39:8 of the average. It stays below 2^31, because
an interval of at most 2^24 - 1 cycles counts at most 128 bytes in each
cycle and the average never exceeds the largest count. A frame uses the
averages of every interval that ended before the cycle of its egress time
sample. A change of UTIL_INTERVAL takes effect when the
current interval ends.

6.4 Insertion decision
----------------------

The hop word count *n* is the number of words the bitmap gives (section
6.2). A frame is processed for telemetry when it has a telemetry block,
the shim type and header version are 1, it is not bypassed, truncated or
parse-errored, and insertion is not disabled in its control word. Such a
frame is a sink frame when its control word has the sink bit set as it
leaves the last stage, and it then takes the decision of section 6.5.
Every other frame processed for telemetry is a transit frame and takes the
first case of the following table that applies.

====================================================  ===================================  ==============
Condition                                             Action                               Counter
====================================================  ===================================  ==============
hop_ml is not *n*                                     No edit                              TEL_MISMATCH
rhc is 0                                              Set E, no insertion                  HOP_EXCEEDED
length unknown, length + 4\ *n* > MTU of the local     Set M, no insertion                  MTU_EXCEEDED
port, or shim length + *n* > 255
otherwise                                             Insert *n* words, rhc - 1,           INSERTED
                                                      shim length + *n*
====================================================  ===================================  ==============

The length is the header-path length (section 3.4), and a frame flagged
len_unknown takes the MTU case whatever its MTU. A bitmap that gives no
word is valid, so the hop then decrements rhc and inserts nothing. A frame
that is not processed for telemetry leaves with its telemetry fields
unchanged.

6.5 Sink decision
-----------------

A sink frame is at the last hop of its telemetry domain. Instead of pushing
its words, the hop removes the whole telemetry block, the *L* words that
start at the shim (*L* is the shim length as received), and exports it to
the collector (section 9). The block ends at byte *E* = shim offset + 4*L*,
which can lie past the window, up to byte 1,264. hop_ml, rhc and the MTU are
not checked, and the hop's metadata words are built from the bitmap as for
a transit frame, for the export. A sink frame takes the first case of the
following table that applies.

=====================================================  ====================================  ==============
Condition                                              Action                                Counter
=====================================================  ====================================  ==============
*L* below 3, length unknown, or *E* > length           Sink error: no edit, no export        SINK_ERR
*E* past the end of the received frame                 Sink error: no edit, no export        SINK_ERR
otherwise                                              Strip the block (section 7), export   SINK_STRIP
=====================================================  ====================================  ==============

The length is the header-path length (section 3.4). The second case can
only arise for a frame whose length was taken from its IP header
(len_from_ip) and whose received frame is shorter than that header says.
It is found by the deparser, which reads the frame's beats up to the end of
the block before it edits the frame. A sink error frame leaves with no
telemetry edit, as a frame that is not processed for telemetry, and sends
no export. When the flow watch raises a reason for it, its report is sent as
for a transit frame. A sink frame counts in none of the counters of section
6.4.

7. Header Edits, Lengths and Checksums
======================================

The deparser edits a transit frame in the following order, and nothing else
in the frame changes.

#. Every dirty container with a location is written back at its location
   under its byte mask, containers in increasing order, so the higher
   container wins where two overlap.
#. The shim and telemetry header words are replaced by their new values
   (section 6.4).
#. When *n* words are inserted, 4\ *n* is added to the total length of
   every IPv4 header, the payload length of every IPv6 header and the
   length of every UDP header that lies before the shim.
#. The header checksum of every IPv4 header, every nonzero checksum of a
   UDP header and the checksum of every TCP header are updated
   incrementally (RFC 1624, equation 3) for every 16-bit word that changed
   in the bytes they cover, for the inserted words, and for the length
   change in the pseudo-header. A checksum that was wrong on input stays
   wrong by the same amount. A UDP checksum that comes out as 0x0000 is
   sent as 0xFFFF. A UDP checksum that was zero on input is not updated.
#. The *n* words are inserted directly behind the telemetry header.

A sink frame that is stripped (section 6.5) is edited in the following
order. Its carrier is the header of class UDP or TCP with the highest
offset below the shim offset.

#. Every dirty container with a location is written back, as for a transit
   frame.
#. The carrier field is restored from the shim's next field as received.
   For a UDP carrier the UDP destination port becomes next. For a TCP
   carrier the DSCP of the header of class IPv4 or IPv6 with the highest
   offset below the carrier becomes next bits 5:0 (IPv4 byte 1 bits 7:2,
   IPv6 word 0 bits 27:22), and its ECN bits are kept. Without a carrier,
   or a TCP carrier without such an IP header, nothing is restored.
#. 4\ *L* is subtracted, modulo 2^16, from the total length of every IPv4
   header, the payload length of every IPv6 header and the length of every
   UDP header that lies before the shim.
#. The checksums are updated as in step 4 for a transit frame, for every
   word that changed, for the removed words and for the length change in
   the pseudo-header, with the same rules for UDP checksums of zero.
#. The block's 4\ *L* bytes are removed, and the bytes behind it move
   forward by 4\ *L*.

The block starts at an even offset and holds a whole number of words, so the
bytes behind it keep their 16-bit alignment and the incremental update is
exact. A frame that a source instrumented and that passed transit hops and
then a sink with no other edit leaves the sink byte for byte as the source
received it.

An IPv4 checksum covers IHL x 4 bytes from its header's offset, with IHL
as received. A UDP or TCP checksum covers the pseudo-header, the header
and everything behind it up to the end of the frame. A TCP header with no
IPv4 or IPv6 header in front has no pseudo-header in its update, and a UDP
header with none has a pseudo-header of its own length field alone. A checksum field that
a container overwrote in step 1 is the starting value of its own update
and is not counted as a changed word of its own checksum. When no other
word that the checksum covers changed and no words are inserted into its
span, the sum of changes is zero and the field leaves in the form written:
0xFFFF stays 0xFFFF, and an IPv4 or TCP checksum written as 0x0000 stays
0x0000. A UDP checksum written as 0x0000 over a nonzero input checksum is
sent as 0xFFFF. The inserted words
follow the metadata layout of section 6.2 in wire order. Bypass,
truncated and parse-error frames leave byte for byte as received.

A header of class IPv4, IPv6, UDP or TCP parsed with fewer than 20, 40, 8
or 20 bytes is malformed, as is an IPv4 header whose IHL is below 5, or
whose IHL x 4 bytes run past the end of the frame or reach the shim. The
checksum edits of a frame with a malformed header are free. The checksum
outcome of a container written back behind the end of the IP datagram
(into Ethernet padding) or, for UDP, behind the end of the datagram that
its length field gives is also free. In a frame that keeps its telemetry
block and is not given new shim and telemetry header words in step 2, the
outcome of a container written back over the shim word or telemetry header
word 0 is free.

8. Flow Watch
=============

8.1 Flow records
----------------

The flow watch tracks 65,536 records. For each frame that is not bypassed,
truncated or parse-errored, while CTRL.fw_enable is high and the frame's
control word has its flow watch enable bit set, the flow watch computes a
CRC-32 (polynomial 0x04C11DB7, as in section 5.2) over the containers named
by the valid FW_HASH_SEL registers, in register order, 32 bits each, as
they leave the last stage. Bits 15:0 give the record index (the low
log2(FW_RECORDS) bits, 7:0 in the reduced configuration) and bits 31:16
the signature. Each record has the layout of the following table.

=======  =============  ==================================================
Bits     Field          Meaning
=======  =============  ==================================================
63       valid          Record in use
62       refresh_due    Set by the scrub walk when the record grows old
61:46    signature      Flow signature
45:38    lat_bucket     Latency bucket at the last report
37:30    depth_bucket   Depth bucket at the last report
29:0     time           Report time bits FW_TIME_SHIFT + 29 to FW_TIME_SHIFT
=======  =============  ==================================================

The latency bucket is the hop latency shifted right by FW_LAT_SHIFT and
saturated to 255. The depth bucket is the dequeue depth shifted right by
FW_DEPTH_SHIFT and saturated to 255. *t* is the egress time bits
FW_TIME_SHIFT + 29 to FW_TIME_SHIFT.

8.2 Report reasons
------------------

A record that is not valid raises a new flow. A valid record with another
signature raises an eviction. A valid record with the same signature raises
a latency or depth bucket change when its bucket differs from the stored
one by at least FW_LAT_DELTA or FW_DEPTH_DELTA (a delta of zero disables
that reason), and a refresh when refresh_due is set or ``(t - time) mod
2^30`` is at least FW_REFRESH. Whenever any of these is raised, the record
is rewritten with valid set, refresh_due clear, the frame's signature,
buckets and *t*. Otherwise it is unchanged.

Each of the 64 queues has a hysteresis entry with a high and a low
threshold of 33 bits, a metric (latency or dequeue depth), an enable and a
state. The latency metric is the egress time minus the ingress timestamp
modulo 2^48 (section 6.3), saturated to 2^32 rather than to the 2^32 - 1 of
the Latency word and the latency bucket, so that a high threshold of 2^32
is reached by every latency of 2^32 ns or more and by no shorter one. An
enabled entry in the low state whose metric reaches the high threshold
moves to the high state and raises an upward crossing. In the high state a
metric at or below the low threshold moves it back and raises a downward
crossing.

The frame is reported when any reason is raised, to the collector named by
its control word. Records and hysteresis entries are updated strictly in
arrival order, like the stateful ALU. Only the frames that the flow watch
tracks (section 8.1) update hysteresis entries, so a frame with
CTRL.fw_enable or its control word's enable low leaves its queue's entry
unchanged.

The scrub walk (section 11) sets refresh_due on every valid record whose
age ``(now - time) mod 2^30`` has reached 2^29. FW_REFRESH must be no more
than 2^29, and the walk of section 11 visits every record once, so software
chooses FW_TIME_SHIFT and SCRUB_INTERVAL so that 2^(29 + FW_TIME_SHIFT) ns
exceeds the time of one walk.

9. Reports
==========

9.1 Report frame
----------------

A report frame has the layout of the following table.

===========================  ==========  ========================================
Bytes                        Part        Contents
===========================  ==========  ========================================
0 to 41                      Template    Ethernet, IPv4 and UDP headers of the
                                         collector, from RPT_TEMPLATE
42 to 57                     Header      Report header
58 to 58 + 4\ *m* - 1        Metadata    *m* hop metadata words
then                         Clone       First bytes of the frame as received
===========================  ==========  ========================================

A report is 58 + 4\ *m* bytes plus its clone, and takes one to eleven
beats. The metadata words follow the frame's bitmap when it has a telemetry
block processed for telemetry, and REPORT_BITMAP otherwise. The clone is
the first min(128, received length) bytes of the frame before any edit,
except for a stripped sink frame, whose report (its export) clones the
frame as received from its first byte to byte *E* - 1, the end of its
telemetry block (section 6.5). The export thus carries the flow's headers,
the shim, the telemetry header and the whole stack, in up to 1,264 bytes.
In the
template, the IPv4 total length is set to the report length minus 14, the
IPv4 header checksum is computed over bytes 14 to 33, the UDP length is set
to the report length minus 34 and the UDP checksum is set to zero. The
report header has the fields of the following table.

=====  =======  ==============================================================
Word   Bits     Field
=====  =======  ==============================================================
0      31:28    Version, 2
0      27:16    Reasons: 0 latency bucket, 1 depth bucket, 2 new flow,
                3 eviction, 4 refresh, 5 upward crossing, 6 downward
                crossing, 7 sink export
0      15:12    Metadata word count *m*
0      10:0     Clone length in bytes
1      31:0     Sequence number of the collector
2      31:0     NODE_ID
3      29:24    Queue ID
3      13:0     Header-path length
=====  =======  ==============================================================

Reserved bits are zero. A frame raises at most one report, which carries
every reason that applies to it, so a stripped sink frame for which the
flow watch raises reasons sends one export with all of them. A frame with
a late receive error is reported as any other frame (section 3.2), and a
stripped sink frame with a late error sends its export.

9.2 Collectors and rate
-----------------------

There are four collectors. Each has a template, a sequence number and a
token bucket. Tokens are counted in report beats. A report of *b* beats
needs *b* whole tokens in its collector's bucket and *b* free beats in the
report FIFO (RPT_FIFO_BEATS beats). It then takes the *b* tokens and is
placed in the FIFO with the collector's next sequence number, which then
increments. A report is placed only when all of its beats fit, and is
otherwise dropped whole. When the bucket has fewer than *b* tokens, the
FIFO has fewer than *b* free beats, or CTRL.rpt_enable is low, the report is
dropped and counted by cause. A report dropped for several causes is
counted once, in the first of RPT_DROP_OFF, RPT_DROP_TOKEN and
RPT_DROP_FULL. The main path never waits for the report
path. Each bucket gains RPT_RATE x 2^-32 tokens per nanosecond of
``i_time_ns`` and holds at most RPT_BURST tokens, so RPT_BURST must be at
least the beats of the longest report a collector is to receive. A step
of ``i_time_ns`` above 65,535 ns in one cycle gains as 65,535 ns, and a
step back gains nothing. The cap
is applied once a cycle, after the take of that cycle's report and before
the next cycle's gain is added. A report is decided on the bucket with the
gain of its own cycle added and can use at most RPT_BURST tokens of it, so
a bucket that fills in the cycle in which a report is offered loses none
of that cycle's gain. The
report port carries one beat per cycle, so the four RPT_RATE settings
together must not exceed 1,546,188,226 (one beat per 2.778 ns); within that
cap a report that holds its tokens finds the FIFO drained in the long run.
For reports of one length the rate in beats is the rate in reports times
that length. Which reports a bucket or a full FIFO drops depends on timing
at the output, so a reference model predicts them only when neither limit
is reached.

A report is counted in RPT_SENT when it is placed, and its beats are then
reserved in the report FIFO. The report beats are built into the FIFO in
order at one beat per cycle, and an export whose clone runs past the window
waits for the later beats of its frame to be read for the output. Up to
eight placed reports
can wait to be built, and a report that finds eight waiting is also dropped
and counted in RPT_DROP_FULL. The path behind the FIFO is the output slice,
which holds two beats. While ``i_r_tready`` is low, the reports counted in
RPT_SENT therefore have at most RPT_FIFO_BEATS + 2 beats that have not been
sent. When ``i_r_tready`` is held low from a time when no report is
waiting, ``i_m_tready`` is high, and each report is raised at least 16
cycles after the one before it, a report of *b* beats is placed
exactly when the beats of the reports placed before it and *b* together
are at most RPT_FIFO_BEATS + 2, and is otherwise dropped for a full FIFO.
For reports of one length the first drop therefore comes after
floor((RPT_FIFO_BEATS + 2) / *b*) reports have been placed: 34, 17, 11 and
3 reports of one, two, three and eleven beats at full size, and 18, 9, 6
and 1 in the reduced configuration.

10. Table Access
================

10.1 Indirect access
--------------------

Table entries are read and written through the indirect registers. Software
writes the entry's words to TBL_WDATA, its index to TBL_INDEX and the
command to TBL_CMD. TBL_STATUS.busy is high until the command completes,
when TBL_RDATA holds the entry (for a read) and TBL_STATUS gives the ECC
result. A write to TBL_CMD, TBL_INDEX or TBL_WDATA while busy is refused
with SLVERR and has no effect. A table command written while a parse bank
switch is pending (section 4.5) is accepted and performed as usual. A write
is refused when a read of TBL_STATUS.busy or STATUS.switch_pending
performed in the same cycle would return the bit high, so a write performed
in the first or the last cycle in which the bit reads high is refused. The
tables are listed in the following table.

======  ============  =====================  =========================================
Code    Table         Index                  Data words
======  ============  =====================  =========================================
0       Exact match   16 bank, 15:7 row,     0 to 3 key (word 0 bits 31:0), 4 to 7
                      2:0 way (0 to 4)       action data, 8: 4:0 action, 31 valid
1       Ternary       5:0 entry              0 to 3 value, 4 to 7 mask, 8: 31 valid
2       Ternary       5:0 entry              0 to 3 action data, 4: 4:0 action
        result
3       Action        4:0 program            0 to 15 operations, 16: 3 SAL enable,
        program                              2:0 SAL instruction
4       SAL array     13:0 register          0 lo, 1 hi
5       Flow record   15:0 record            0 record bits 31:0, 1 bits 63:32
6       Hysteresis    5:0 queue              0 high threshold 31:0, 1 low threshold
                                             31:0, 2: 0 high bit 32, 1 low bit 32,
                                             2 metric (1 depth), 3 enable, 4 state
======  ============  =====================  =========================================

Bits outside these fields are not stored and read as zero. Codes 0 to 4
need the stage number in TBL_CMD, and codes 5 and 6 ignore it. A command
with an operation other than read or write, another code, a stage beyond
the last or an index beyond the table (for exact match, index bits 6:3
set, a way above 4 or a row beyond the bank) completes at once with
TBL_STATUS.error set and no access. A new command clears the done, ECC and
error bits. TBL_RDATA changes only on a read command. A read sets the
TBL_RDATA words that its table does not fill to zero.

10.2 Ordering against frames
----------------------------

A table command travels through the header path as a maintenance slot
between two frames and is performed by each unit with the same ports and
forwarding as a frame. Every frame ahead of the slot sees the old entry and
every frame behind it sees the new one. An entry is written whole, so no
frame sees part of a write. A read returns the entry as the frames before
the slot left it.

10.3 Maintenance slots
----------------------

A maintenance slot is placed in a cycle that carries no frame slot, so it
never delays a frame's slot or egress time sample. The receive unit holds
one table command or scrub at a time and places it in the first such cycle,
at least two cycles after it took the request. When a request has been held
16 cycles without a free cycle, ``o_s_tready`` is held low for one cycle,
or two when a one-beat frame aborted by a one-beat frame claims the first,
to make room. A slot therefore enters the header path at most 20 cycles
after its request was taken.

A three-cycle scrub slot (a scrub of a lookup-only table) also needs the
two cycles behind it empty. ``o_s_tready`` is low from the cycle after the
scrub is taken until its slot enters the header path, which is two to four
cycles after it was taken. Table commands and scrub slots are served in
request order. Maintenance slots take no header-result FIFO entry.

10.4 Cuckoo insert
------------------

The exact-match entries are placed by software. A key may sit in either of
its two rows. To move a key that occupies a way, software first writes it
to a free way of its other row and only then clears the old way, so a
frame looking the key up during the move hits one or both copies, which are
identical. The key order of section 5.2 gives the same result for both.

10.5 Register writes against frames
-----------------------------------

A configuration register other than a parse bank takes effect in the cycle
after its write response is sent, in every unit that reads it. A frame in
the header path at that moment can meet the old value in one unit and the
new value in a later one. Software changes the stage, telemetry and flow
watch registers of a running program only with traffic stopped, or accepts
this mix. Parse banks are switched as in section 4.5.

11. Integrity
=============

Every table RAM carries SECDED check bits. A single-bit error is corrected
on the way to the data path, and a double-bit error is reported as section
5 describes. The ternary entries, the parse banks and the hysteresis
entries are held in registers and carry no check bits. Corrected and
uncorrected errors are logged per RAM in ECC_LOG with counts, the last
address and the last syndrome, and raise IRQ_STATUS bits.

When CTRL.scrub_enable is high, the scrubber issues one scrub slot every
SCRUB_INTERVAL cycles (values below 16 act as 16), walking the tables in
turn: for each stage the exact-match ways, the ternary results, the action
programs and the stateful ALU array, then the flow records one word of
four records at a time. Within the exact-match words of a stage the walk
takes bank 0 before bank 1 and the rows from row 0 up, and it reads the five
ways of a row in consecutive scrub slots from way 0 to way 4. Every other
table is walked from index 0 up. After a pass over a row with errors in two
ways, and with no other access of the bank logging in between, ECC_ADDR and
ECC_INFO of the bank therefore give the higher-numbered way. A scrub that
has to wait delays the next one. The walk keeps its place while scrubbing
is disabled and starts again from the beginning after reset. The scrub slot of a flow record word names its
first record (word x 4). One walk takes the scrub slots of the following
table, 145,984 in all at full size, so it lasts at least 145,984 x
SCRUB_INTERVAL cycles.

=====================  ============================  ================
Table                  Slots                         Full size
=====================  ============================  ================
Exact-match words      2 banks x rows x 5 ways       5,120 per stage
Ternary results        One per entry                 64 per stage
Action programs        One per program               32 per stage
Stateful ALU words     One per word                  16,384 per stage
Flow-record words      One per four records          16,384
=====================  ============================  ================

On a lookup-only table (exact match, ternary result, action program) a
scrub slot occupies three header-path cycles, reads a word, checks it and
writes back the corrected word. On the stateful ALU arrays and the flow records a scrub slot is a
one-cycle read-modify-write that leaves the value unchanged, performed at
the frames' own read and write points with the same forwarding, so it
never writes back a value older than a frame's update. On the flow records
it also applies the ageing of section 8.2. A scrub writes back a corrected
word and leaves an uncorrectable word in place, so that word is reported
again on each pass. The flow records are the exception, because their
scrub writes back every word to apply the ageing: a record with an
uncorrectable error is written back invalid (all zero), so it is reported
once and its flow is next seen as new. An error is logged when the word read is
used, so a read that a newer write in flight supersedes logs nothing.

A lookup reads the five ways of one row in each exact-match bank, and the
read of one bank is one event in that bank's ECC_LOG however many of its
ways have errors. ECC_CORR rises by one when any way read has a corrected
error and ECC_UNCORR by one when any has an uncorrectable error, so a read
with both kinds raises both counts, both IRQ_STATUS bits and the bank's
ECC_UNCORR bit. ECC_ADDR gives the row in bits 15:7 and the way in bits
2:0, and ECC_INFO the syndrome, of the lowest-numbered way with an
uncorrectable error, or of the lowest-numbered corrected way when no way is
uncorrectable. Every way is corrected or dropped on its own for the
compare, so a corrected way can still hit. The lookup writes nothing back.
A table read and a scrub slot read only the way they name, so they log
that way alone.

A table command that writes a word stores it whole with new check bits.
Except on the flow records, it uses nothing of the old word, so the write
itself logs no error. A flow-record write merges the record into its word
of four, so it reads the word and logs what it finds there. A
flow-watched frame also reads the whole word of its record, logs an error
found in any of the four records, and takes its own record as invalid when
that record cannot be corrected. A flow-watched frame and a flow-record
write both write the whole word back, with every corrected record in its
corrected form, and the write stores any other record of the word that has
an uncorrectable error as invalid (all zero). A table read of a flow record
also reads its whole word and logs an error found in any of the four
records, but writes nothing back, and TBL_STATUS gives the result of the
record read alone. A record read with an uncorrectable error reads as
invalid, with TBL_RDATA0 and TBL_RDATA1 zero. A read of a flow-record word
by a frame, a table command or a scrub is one event in ECC_LOG, so ECC_CORR
and ECC_UNCORR each rise by at most one however many records have errors.
ECC_ADDR then gives the word, and ECC_INFO gives the syndrome of the
lowest-numbered record with an uncorrectable error, or of the
lowest-numbered corrected record when no record is uncorrectable. An error
that strikes the word in the cycle at whose end the write stores it, or
earlier, is replaced, and only a read of the word before the write stores
it (for a flow record, the write's own read) can have reported it. An error that strikes in a later cycle
stays in the word, and the next read of the word reports it. The syndrome
in ECC_INFO is the low 10 bits of the code word's syndrome.

12. Reset
=========

12.1 Reset tree
---------------

A reset clears the whole block: every register returns to its reset value,
every counter and status bit is cleared, the FIFOs are emptied and frames in
flight are lost. ``i_rst_n`` is registered once at a root and once more for
every unit, so each unit enters and leaves reset RST_LAT (2) cycles after
``i_rst_n`` falls or rises.

The ports are closed from the first cycle in which ``i_rst_n`` is low until
the units have left reset. While they are closed, the handshake outputs
(``o_s_tready``, ``o_m_tvalid``, ``o_r_tvalid``, ``o_axil_awready``,
``o_axil_wready``, ``o_axil_bvalid``, ``o_axil_arready`` and
``o_axil_rvalid``) and ``o_irq`` are low, and the handshake inputs
(``i_s_tvalid``, ``i_m_tready``, ``i_r_tready``, ``i_axil_awvalid``,
``i_axil_wvalid``, ``i_axil_bready``, ``i_axil_arvalid`` and
``i_axil_rready``) are ignored, so no transfer takes place at any port. The
other outputs are not gated and carry no meaning while their valid is low.
A reset of any length, one cycle included, closes the ports for its own
cycles and for RST_LAT cycles after it.

12.2 Reset assertion
--------------------

Cycle *A* is the first cycle in which ``i_rst_n`` is low. The ports close
in cycle *A*, without a register between ``i_rst_n`` and the handshake
outputs. The units go on in cycles *A* and *A* + 1 with no transfer at any
port, and take the reset at the end of cycle *A* + 2. The effect at each
port is given in the following table.

==============  ===================================================================
Port            At reset assertion
==============  ===================================================================
s_axis          ``o_s_tready`` is low from cycle *A*. A frame whose last beat was
                not accepted by cycle *A* - 1 is lost, and so is every frame that
                was accepted but has not left on m_axis. After reset, mi_rx
                discards beats until the first beat with ``i_s_sof`` high
                (section 3.1).
m_axis          ``o_m_tvalid`` is low from cycle *A*. A frame whose last beat was
                not accepted by cycle *A* - 1 is cut (section 3.3).
r_axis          ``o_r_tvalid`` is low from cycle *A*. A report whose last beat was
                not accepted by cycle *A* - 1 is cut, and queued reports are
                lost.
AW, W, AR       ``o_axil_awready``, ``o_axil_wready`` and ``o_axil_arready`` are
                low from cycle *A*.
B, R            ``o_axil_bvalid`` and ``o_axil_rvalid`` are low from cycle *A*. An
                access whose response was not accepted by cycle *A* - 1 receives
                no response, whether or not it was performed.
``o_irq``       Low from cycle *A*.
==============  ===================================================================

The AXI4-Lite master must share the reset and treat every access
outstanding at cycle *A* as lost.

12.3 Reset release
------------------

Cycle *R* is the first cycle in which ``i_rst_n`` is high after a reset.
The units leave reset in cycle *R* + 2, which this document calls the first
cycle after reset. The ports open in that cycle, with every handshake
output still at its reset value (low). The reset sweep then writes every
table RAM with zero data and valid check bits, all RAMs together, in the
16,384 cycles from cycle *R* + 2 on. STATUS.sweep_busy is high and
``o_s_tready`` is low until it ends. The ternary entries and the parse
banks are cleared by the reset itself. A table command issued during the
sweep waits until the sweep ends.

The first cycle in which each port can accept or offer a transfer, counted
from cycle *R*, is given in the following table. A handshake input that is
presented before that cycle waits for it.

==============  =======================  =============================================
Port            First cycle              Condition
==============  =======================  =============================================
AW, W, AR       *R* + 3                  None
B               *R* + 9                  AW and W accepted in *R* + 3. With no read
                                         on the register bus, the response is offered
                                         6 cycles after the later of the two is
                                         accepted.
R               *R* + 9                  AR accepted in *R* + 3 with no write ready.
                                         A write ready in the same cycle is performed
                                         first (section 14.1), and the read response
                                         is then offered 4 cycles after the write
                                         response (*R* + 13).
s_axis          *R* + 16,387             The end of the reset sweep
m_axis          *R* + 16,387 + latency   A frame accepted in *R* + 16,387. Its first
                                         beat is offered at its latency (section 13.1)
                                         after that cycle.
r_axis          After the frame          A report is offered only for a frame
                                         accepted after reset (section 9).
==============  =======================  =============================================

13. Performance
===============

13.1 Latency
------------

A frame's first output beat leaves at most 96 cycles after its first beat
was accepted, when the output is not backpressured and the frame does not
wait behind earlier frames. The header path has a fixed length, so the
latency of such frames differs by at most 2 cycles between programs.

When frames need more than one output beat per cycle (for example
back-to-back 81-byte frames that grow to 129 bytes), they queue in the
delay line and the header-result FIFO until ``o_s_tready`` falls. The time a
frame spends in that queue is not pipeline latency.

13.2 Throughput
---------------

The output carries one beat per cycle. A frame of *L* output bytes takes
ceil(*L* / 128) cycles, so the worst case of 129-byte frames carries 214.6
Gb/s counted as (*L* + 20) x 8 bits per frame.

A sink frame leaves shorter than it arrived. The deparser reads one input
beat per cycle whether or not the beat gives an output beat, so a stream of
sink frames is taken at the rate of its input beats, ceil(*L* / 128) cycles
for a frame of *L* received bytes, and its rate is counted on the received
bytes. The latency of section 13.1 holds for sink frames.

14. Registers
=============

14.1 Access rules
-----------------

The AXI4-Lite slave takes one read and one write at a time. The write
address and data may arrive in any order. Only full-word writes
(``wstrb`` = 0xF) take effect, and others are refused with SLVERR. Reads and
writes of an address outside the map or not a multiple of 4 return SLVERR,
with read data zero. Writes to read-only registers are ignored with OKAY,
and write-only registers read as zero. Bits of a register outside its
fields are not stored and read as zero. Accesses are performed in the order
in which they are complete at the slave (a write when its address and data
have both been accepted). A write is performed no earlier than seven cycles
after the write before it, because its response is sent six or more cycles
after it is performed and the slave takes the next write only after that
response. A write that follows the one starting a table command or a bank
switch therefore meets TBL_STATUS.busy or STATUS.switch_pending no earlier
than seven cycles after it. Counters are 32 bits, wrap, and are cleared by
COUNTER_CLEAR, which also clears the ECC_CORR and ECC_UNCORR counts but not
ECC_ADDR or ECC_INFO.

A build with fewer stages than six (the reduced configuration has one) has
the registers of its own stages only. The stage counters (section 14.7),
the ECC_LOG registers of the stage's RAMs (section 14.8) and the register
page (section 14.9) of an absent stage are outside the map. RAM 30 keeps
its number, and the ECC_UNCORR bits of absent RAMs read as zero.

An event in cycle *c* is seen by a register read issued two or more cycles
later. When an event and a write of one to its IRQ_STATUS bit meet in one
cycle, the bit stays set, and an event in the cycle of a COUNTER_CLEAR
write is lost. IRQ_STATUS bit 5 is set by a sideband error, runt, giant,
malformed keep, abort or empty frame, and not by discarded beats. A write
of one to BANK_SWITCH while a switch is pending is refused with SLVERR, and
a write of zero has no effect. When a read and a
write are both ready in one cycle, the write is performed first.

14.2 Global registers
---------------------

The global registers are listed in the following table.

=======  ==============  ====  ===========  ===============================================
Offset   Name            Type  Reset        Fields
=======  ==============  ====  ===========  ===============================================
0x0000   ID              RO    0x4D494E54   Block identifier
0x0004   VERSION         RO    0x00010000   Version
0x0008   CTRL            RW    0x0          0 fw_enable, 1 rpt_enable, 2 scrub_enable
0x000C   STATUS          RO    0x0          0 sweep_busy, 1 active parse bank,
                                            2 switch_pending, 3 table busy
0x0010   IRQ_STATUS      W1C   0x0          0 ECC corrected, 1 ECC uncorrected,
                                            2 parse error, 3 truncated,
                                            4 report dropped, 5 receive error
0x0014   IRQ_ENABLE      RW    0x0          As IRQ_STATUS
0x0018   SCRUB_INTERVAL  RW    0x1000       15:0 cycles between scrub slots (below 16 acts as 16)
0x001C   COUNTER_CLEAR   WO    -            0 clear every counter
0x0020   BANK_SWITCH     WO    -            0 request a parse bank switch
0x0024   ECC_UNCORR      W1C   0x0          One bit per RAM with an uncorrected error
0x0100   RUNT_LIMIT      RW    60           13:0 smallest good frame
0x0104   GIANT_LIMIT     RW    9216         13:0 largest good frame
=======  ==============  ====  ===========  ===============================================

``o_irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE.

14.3 Table access registers
---------------------------

The indirect access registers are listed in the following table.

===============  ================  ====  =====================================================
Offset           Name              Type  Fields
===============  ================  ====  =====================================================
0x0300           TBL_CMD           WO    1:0 operation (0 read, 1 write), 7:4 table,
                                         10:8 stage
0x0304           TBL_INDEX         RW    16:0 entry index
0x0308           TBL_STATUS        RO    0 busy, 1 done, 2 ECC corrected, 3 ECC
                                         uncorrected, 4 error
0x0340 + 4\ *i*  TBL_WDATA\ *i*    RW    Write data word *i*, *i* = 0 to 16
0x03A0 + 4\ *i*  TBL_RDATA\ *i*    RO    Read data word *i*, *i* = 0 to 16
===============  ================  ====  =====================================================

14.4 Telemetry registers
------------------------

The telemetry registers are listed in the following table.

===============  ==============  ====  ==========  ================================================
Offset           Name            Type  Reset       Fields
===============  ==============  ====  ==========  ================================================
0x0400           NODE_ID         RW    0x0         Node identifier
0x0404           QAVG_K          RW    0x0         3:0 queue average weight exponent
0x0408           UTIL_K          RW    0x0         3:0 utilization weight exponent
0x040C           UTIL_INTERVAL   RW    0x10000     23:0 interval in cycles (0 acts as 1)
0x0410           TMD_USER_CONT   RW    0x3F        5:0 container of the User word
0x0414           REPORT_BITMAP   RW    0x0         15:0 bitmap for frames without a block
0x0418           SINK_PORTS      RW    0x0         7:0 sink bit of the control word, one bit per
                                                   local egress port (egress port bits 2:0)
0x0420 + 4\ *p*  MTU\ *p*        RW    9216        13:0 largest output frame, port *p*
===============  ==============  ====  ==========  ================================================

14.5 Flow watch registers
-------------------------

The flow watch registers are listed in the following table.

===============  ================  ====  ======  ================================================
Offset           Name              Type  Reset   Fields
===============  ================  ====  ======  ================================================
0x0500 + 4\ *i*  FW_HASH_SEL\ *i*  RW    0x0     5:0 container, 31 valid, *i* = 0 to 11
0x0530           FW_LAT_SHIFT      RW    0x0     5:0 latency bucket shift
0x0534           FW_DEPTH_SHIFT    RW    0x0     4:0 depth bucket shift
0x0538           FW_LAT_DELTA      RW    0x0     7:0 latency bucket delta
0x053C           FW_DEPTH_DELTA    RW    0x0     7:0 depth bucket delta
0x0540           FW_REFRESH        RW    0x0     29:0 refresh timeout in time units (0 off)
0x0544           FW_TIME_SHIFT     RW    0x0     4:0 time unit is 2^FW_TIME_SHIFT ns
===============  ================  ====  ======  ================================================

14.6 Report registers
---------------------

Collector *c* has the registers of the following table at 0x0600 + 0x40 x
*c*.

=============  =================  ====  ======  ==============================================
Offset         Name               Type  Reset   Fields
=============  =================  ====  ======  ==============================================
0x00 + 4\ *i*  RPT_TEMPLATE\ *i*  RW    0x0     Template bytes 4\ *i* to 4\ *i* + 3, byte
                                                4\ *i* in bits 31:24, *i* = 0 to 10
0x2C           RPT_RATE           RW    0x0     Tokens per ns in units of 2^-32
0x30           RPT_BURST          RW    0x0     7:0 bucket size in tokens
0x34           RPT_SEQ            RO    0x0     Next sequence number
=============  =================  ====  ======  ==============================================

14.7 Counters
-------------

The counters are listed in the following table. All are read-only.

=================  ===================  ======================================================
Offset             Name                 Counts
=================  ===================  ======================================================
0x0800             RX_FRAMES            Frames accepted, errored ones included
0x0804             RX_SB_ERR            Frames with the sideband error flag
0x0808             RX_RUNT              Runt frames and discarded empty frames
0x080C             RX_GIANT             Giant frames
0x0810             RX_BAD_KEEP          Frames with a malformed keep
0x0814             RX_SOF_ABORT         Frames ended by a start-of-frame beat
0x0818             RX_DISCARD           Beats discarded outside a frame
0x081C             TRUNCATED            Truncated frames
0x0820             PARSE_ERR            Frames with a parse error
0x0824             INSERTED             Frames with metadata inserted
0x0828             HOP_EXCEEDED         Frames with E set at this hop
0x082C             MTU_EXCEEDED         Frames with M set at this hop
0x0830             TEL_MISMATCH         Frames whose hop_ml disagreed with the bitmap
0x0834             TX_FRAMES            Frames sent
0x0838             RPT_SENT             Reports placed in the report FIFO
0x083C             RPT_DROP_TOKEN       Reports dropped for lack of a token
0x0840             RPT_DROP_FULL        Reports dropped because the FIFO was full
0x0844             RPT_DROP_OFF         Reports dropped while reports were disabled
0x0848             SINK_STRIP           Sink frames whose telemetry block was removed
0x084C             SINK_ERR             Sink frames with a sink error (section 6.5)
0x0880 + 16\ *s*   EM_HIT\ *s*          Exact-match hits of stage *s*
0x0884 + 16\ *s*   EM_MISS\ *s*         Exact-match misses of stage *s*
0x0888 + 16\ *s*   TCM_HIT\ *s*         Ternary hits of stage *s*
0x088C + 16\ *s*   TCM_MISS\ *s*        Ternary misses of stage *s*
=================  ===================  ======================================================

14.8 ECC log
------------

RAM *r* has the log registers of the following table at 0x0A00 + 16 x *r*.
Stage *s* owns RAMs 5\ *s* (exact-match bank 0), 5\ *s* + 1 (bank 1),
5\ *s* + 2 (ternary result), 5\ *s* + 3 (action programs) and 5\ *s* + 4
(stateful ALU). RAM 30 holds the flow records.

======  ===========  ====  ======================================================
Offset  Name         Type  Fields
======  ===========  ====  ======================================================
0x0     ECC_CORR     RO    Corrected errors
0x4     ECC_UNCORR   RO    Uncorrected errors
0x8     ECC_ADDR     RO    15:0 word address of the last error
0xC     ECC_INFO     RO    9:0 syndrome of the last error, 16 last was uncorrected
======  ===========  ====  ======================================================

14.9 Stage registers
--------------------

Stage *s* has the registers of the following table at 0x1000 + 0x100 x *s*.

================  =================  ====  ======  =================================================
Offset            Name               Type  Reset   Fields
================  =================  ====  ======  =================================================
0x00              STAGE_CTRL         RW    0x0     0 enable
0x04              EM_KEY_SEL         RW    0x0     6:0, 14:8, 22:16, 30:24 source words 0 to 3
0x08 + 4\ *k*     EM_KEY_MASK\ *k*   RW    0x0     Key mask bits 32\ *k* + 31 to 32\ *k*
0x18              TCM_KEY_SEL        RW    0x0     As EM_KEY_SEL
0x1C + 4\ *k*     TCM_KEY_MASK\ *k*  RW    0x0     As EM_KEY_MASK
0x2C              SAL_CTRL           RW    0x0     6:0 index source word, 21:16 output container,
                                                   22 output enable, 26:24 predicate bit,
                                                   27 predicate enable
0x30              DEFAULT_ACTION     RW    0x0     4:0 action on a miss
0x34 + 4\ *k*     DEFAULT_DATA\ *k*  RW    0x0     Default action data bits 32\ *k* + 31 to 32\ *k*
0x80 + 8\ *i*     SAL_INSTR\ *i*     RW    0x0     Instruction *i* bits 31:0
0x84 + 8\ *i*     SAL_INSTR\ *i*\ H  RW    0x0     Instruction *i* bits 43:32
================  =================  ====  ======  =================================================

Source word 0 of a key occupies key bits 127:96. A stateful ALU
instruction has the fields of the following table.

=======  ===========  ========================================================
Bits     Field        Meaning
=======  ===========  ========================================================
8:0      cmp_opnd     Compare operand, as an operation operand
11:9     cmp          0 true, 1 equal, 2 not equal, 3 lower, 4 greater or
                      equal, 5 greater, 6 lower or equal, 7 false
20:12    lo_opnd      Operand of the lo update
23:21    lo_true      Update of lo when *p*: 0 keep, 1 set, 2 add, 3 subtract,
                      4 minimum, 5 maximum, 6 zero
26:24    lo_false     Update of lo when not *p*
35:27    hi_opnd      Operand of the hi update
38:36    hi_true      Update of hi when *p*
41:39    hi_false     Update of hi when not *p*
43:42    out_sel      0 old lo, 1 new lo, 2 old hi, 3 new hi
=======  ===========  ========================================================

14.10 Parse bank registers
--------------------------

Bank *b* is at 0x2000 + 0x1000 x *b* and has the registers of the following
table.

=================  ==============  ====  ======  ===================================================
Offset             Name            Type  Reset   Fields
=================  ==============  ====  ======  ===================================================
0x000 + 32\ *e*    PG_KEY\ *e*     RW    0x0     Key value lookahead
0x004 + 32\ *e*    PG_KEYX\ *e*    RW    0x0     7:0 value state, 8 port flag, 9 DSCP flag,
                                                 31 valid
0x008 + 32\ *e*    PG_MASK\ *e*    RW    0x0     Key mask lookahead
0x00C + 32\ *e*    PG_MASKX\ *e*   RW    0x0     7:0 mask state, 8 port flag, 9 DSCP flag
0x010 + 32\ *e*    PG_NEXT\ *e*    RW    0x0     7:0 next state, 15:8 next key offset,
                                                 23:16 next length offset, 27:24 instance,
                                                 30:28 class
0x014 + 32\ *e*    PG_LEN\ *e*     RW    0x0     7:0 len_base, 15:8 len_mask,
                                                 18:16 len_shift, 22:20 len_scale
0x800 + 4\ *c*     CMAP\ *c*       RW    0x0     3:0 byte mask, 9:4 word, 13:10 instance,
                                                 31 valid
0x900              PRS_INIT        RW    0x0     7:0 state, 15:8 key offset, 23:16 length offset
0x904              PRS_SHIM_PORT   RW    0x0     15:0 UDP destination port of the shim
0x908              PRS_SHIM_DSCP   RW    0x0     5:0 value, 13:8 mask
=================  ==============  ====  ======  ===================================================

Entry *e* runs from 0 to 63 and container *c* from 0 to 63 (both from 0 to
15 in the reduced configuration). Offsets 0x018
and 0x01C of an entry read as zero and ignore writes.
