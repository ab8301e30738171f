.. ============================================================================
.. implementation.rst : Synthesis, layout and gate-level checks
.. ============================================================================

==============================
Marshal-INT Implementation
==============================

1. Synthesis
============

1.1 Flow
--------

``make synth`` synthesizes each unit at full size with Yosys (read_slang)
onto the ASAP7 RVT cells, with the RAM wrappers on the platform's macros,
and times it with OpenROAD at 360 MHz (2,778 ps) at the slow corner. Every
figure is before placement and without wire load. The worst slack is given
after buffering of high fan-out nets for slew and capacitance only, and
also before that buffering.

There is no timing exception. ``i_rst_n`` is timed as any other input,
because mi_top registers it for every unit (section 1.5). Unit ports are
timed against the port budget of the layouts (section 2.1), with inputs
arriving 556 ps after the edge and outputs required by 556 ps, so a port
path past the budget has negative slack in its unit's own report. One stage stands for the six,
which differ only in the STAGE constant (the register page base and the
stage number that a maintenance slot is compared with).

Every Yosys and OpenROAD run is held under its own address-space cap, and a
run that passes its cap fails its make rule and leaves no netlist. Without
``-j`` the runs go one at a time in make order. With ``-j2`` they go two at
a time, and the longest chains of runs (mi_dep, then mi_prs) start first.
A netlist depends only on the RTL, ``synth.tcl`` and the libraries. Each
netlist folder names the last commit of the RTL and ``synth.tcl`` it was
built from (``rtl_commit.txt``), marked when either had uncommitted
changes. ``syn/synth/report.py`` fails unless every unit and part names the
same commit and the same mark, and prints the commit above its table.

The Makefile variables of the flow are listed in the following table.

=======================  ==================================================
Variable                 Meaning
=======================  ==================================================
``SYNTH_MEM_KB_<unit>``  Address-space cap of the Yosys run
``STA_MEM_KB_<unit>``    Address-space cap of the OpenROAD timing run
``SYNTH_PARTS_<unit>``   Parts synthesized as their own tops (section 1.2)
=======================  ==================================================

1.2 Units Built by Parts
------------------------

mi_prs and mi_dep do not fit a flattened run, so they are built by parts.
Each part is synthesized once as its own top, the unit is synthesized with
its parts as boxes, and the two are linked in Yosys, which fails on a port
of another width. A parse step is mapped once for its twelve instances and
a checksum tree once for its sixteen. The written netlist keeps the
hierarchy, and OpenROAD times it linked. The parts are listed in the
following table.

=========  ========================================================================
Unit       Parts
=========  ========================================================================
mi_prs     mi_prs_step, mi_prs_extract
mi_dep     mi_dep_span, mi_dep_wb, mi_dep_csum (which holds mi_dep_csum_tree)
=========  ========================================================================

The timing run of mi_prs_step spends 297 s in the start of OpenSTA on its
22,780 port bits, against 10 s without input delays. OpenSTA seeds one
input-delay arrival per port bit, and its tag set hashes them into one
bucket, so the start grows with the square of the port count. A unit's
ports are timed as they are, so the fix belongs in OpenSTA.

1.3 Top-Level Timing
--------------------

The top is synthesized with the units as boxes. A flat link of every unit
netlist under it would hold about 5.6 million cells, about 26 GB in OpenSTA
at the 4.7 KB a cell that the mi_dep run took, so the top is timed
hierarchically instead. Each unit's timing run writes a model of its
boundary after buffering (OpenSTA's ``write_timing_model``), and the mi_top
run links the glue netlist with these models. Each path across a unit
boundary is thus timed with the unit's own port-to-register and
register-to-port delays on both sides. The port delays are set to zero
before a model is written, so that the top does not count them twice. A
model keeps only the worst delay of each port, so the result is
pessimistic. It leaves out clock skew, wire delay, hold and the paths
inside each unit, which the unit's own run times.

``syn/synth/boundary.tcl`` reports, for every unit instance, the worst
arrival at its input pins and the earliest required time at its output
pins, against the 556 ps port budget. It gives each figure twice, over
every path and over the paths between units and glue registers only. The
second figure is needed because a unit input fed straight from a top-level
input arrives after 556 ps by the delay of the SDC's driving cell alone,
and the unit's own run already times that path. Every unit pin without
timing is listed with one of these reasons:

* No net
* A constant
* No arc in the unit's model (an input the unit does not use, or an output
  it drives from a constant)
* No timed start point before it
* No check after it

``syn/synth/report.py`` fails on a pin untimed for any other reason, on a
unit instance missing from the report, and on a model pin missing at the
link.

1.4 RAM Arrays
--------------

The input and output stages of the two-port RAM wrapper, and the per-way
request registers of the exact-match banks, are described in the
Microarchitecture, section 7. The stateful ALU array has 256 tiles and the
flow-record array 640. Before the input stage their two address nets had
-5,694.7 ps and -18,001.6 ps of slack before buffering. mi_sal synthesized
alone (``make build/synth/mi_sal/timing.txt``, RTL commit ca05109) has
-825.8 ps before buffering, all of it on its output port path, whose port
budget does not hold inside mi_stage (section 4.3). An exact-match address
net now reaches no more than one way's 18 tiles. The bank 0 address net
had -1,503.7 ps before buffering and now has +2,479.8 ps.

1.5 Reset Tree
--------------

mi_top registers ``i_rst_n`` once at a root register and once more for each
unit instance (the six stages, the three FIFOs of mi_top and its own glue
included), which makes 17 copies at full size, each two registers from the
input (RST_LAT). A copy drives only its own unit, so it can be placed with
that unit and its fan-out tree is the unit's own. The copies are equal, and
Yosys merges registers of equal input (opt_merge), so each copy is written
in its own process with the ``keep`` attribute, which slang puts on the
register cell. The synthesis of mi_top by ``synth.tcl`` with the units as
boxes (RTL commit e1dbd0a) keeps all 17 copies, the root and the port
register of the Datasheet, section 12.1, as 19 flops. The same run with the
attribute removed merged the 17 copies into one flop.
The register-bus request is copied for each unit that answers in the same
way (Microarchitecture, section 5.1). A Yosys read of mi_top with the units
as black boxes, through ``proc`` and ``opt``, keeps the 11 copies of the
full size as 550 flops, and merges them into 50 without the attribute.

The handshake outputs of the block and ``o_irq`` are gated by ``i_rst_n``
itself (Datasheet, section 12.2), so ``i_rst_n`` has a path of one gate to
nine outputs. Under the port budget it arrives at 556 ps and the outputs
are required by 556 ps, so these paths cannot meet it. A timing run of the
glue netlist above in OpenSTA at the slow corner, with the units as black
boxes, gives them -135.9 ps (two buffers of the reset net and an AND3). No
budget is given for this gate, so these paths have negative slack in the
top run of ``make synth``.

2. Unit Boundaries
==================

2.1 Port Delays
---------------

Every unit boundary follows the rule of the Microarchitecture, section 8.1,
with the exceptions of section 8.2 there. The layouts check it through the
port delays of ``syn/pnr/constraint.sdc``, and ``make synth`` through the
same 556 ps budget (section 1.1). Every port
but the clock has its own minimum and maximum delay at 360 MHz, taken from
the clock arrival at one register of the unit. The partner flop of a port
is a register of a neighbouring unit on the one balanced clock tree of
mi_top, so it sees the same insertion delay within the skew of that tree.
Both SDC files name the clock ``core_clock``, drive every input with a
BUFx2_ASAP7_75t_R and load every output with 0.577 fF, the pin A
capacitance of that cell in the platform Liberty at the fast corner (0.507
fF at the slow corner), so that each boundary is one buffer on each side.
The port delays are listed in the following table.

=========  ==================================  ==================================
Port       Maximum                             Minimum
=========  ==================================  ==================================
Input      Arrives at most 556 ps after the    Arrives at least 30 ps after the
           edge                                edge
Output     Stable 2,222 ps before the next     Holds for 0 ps
           edge
=========  ==================================  ==================================

The mi_rx layout given in the README, and an earlier mi_csr layout, were
made under an earlier SDC that let outputs settle until 556 ps before the
next edge, which together with the input budget did not close a boundary
between two units. In that mi_csr layout the reference register's clock
arrives at 228.5 ps at the slow corner, within the 203.3 to 235.1 ps of its
2,942 registers (a skew of 31.8 ps), and at 147.2 ps at the fast corner,
within a skew of 25.2 ps. This was not measured again on the current mi_csr
layout. With ideal port
clocks in place of the register's arrival, mi_csr missed hold at clock tree
synthesis (-74.7 ps after 3,914 buffers). The skew of the top-level tree is
not known until the top is laid out, so this model is not yet checked
against the top, and hold across unit boundaries is not proven.

2.2 Block Budgets
-----------------

A block of a hierarchical layout (section 3.3) has a boundary inside its
unit that is not registered, so the unit rule does not fit it. The result
of mi_act_op leaves a register through 912.4 ps of logic in the
measurement below, and mi_em hashes a key that mi_stage selects in the
same cycle. Each block therefore has port budgets of its own in
``syn/pnr/constraint.sdc``, looked up by the nickname that the flow runs it
under (``<unit>_<block>``), with a maximum and a minimum delay on every
port.

The period of each path across a block boundary, less the unit port budget
where the path also crosses a unit port, is split between the block and
the rest of the unit in proportion to the delays measured on each side,
taking the worst bit of a port on each side. A block that meets its budget
thus leaves the path met wherever the rest of the unit meets its share. A
minimum delay is the fastest arrival at an input, or the fastest path after
an output less its hold time, at the fast corner. The budgets only guide
the block layouts. The layout of the unit times every path across a block
boundary through the block abstracts, and that run is the check.

``make pnr-budgets`` measures the delays before placement and prints the
rows in the SDC's format, with the delays behind each row in
``build/budget/<unit>/budget_detail.txt``. It synthesizes each unit of
``PNR_HIER_UNITS`` in the reduced configuration with
``syn/synth/synth.tcl`` and its blocks as boxes, which is how the flow sees
them, and each block as its own top with the parameters that config.mk
gives it (the FIFO slice at DEPTH 4 and WIDTH 505). ``syn/pnr/budget.tcl``
buffers each netlist as ``syn/synth/sta.tcl`` does, times each block alone
and writes its boundary model (``write_timing_model``) at WC and BC, and
times the unit with these models in place under
``syn/synth/constraints.sdc``, at the slow corner for maximum and the fast
corner for minimum delays. A first pass moves the unit ports out of reach,
which leaves the paths from and to registers, and a second moves them far
ahead, which leaves the paths from and to the unit ports. A port met by
both takes the larger delay. The block side of a port is the period less
the required time at an input, or the arrival at an output, on the block's
model in the unit. The one path that runs through a block from an input to
an output (mi_rpt_build ``i_r_tready`` to ``o_ready``, 276.3 ps inside the
block) therefore counts as the block side of both ports, which split the
whole path in proportion and leave the block 637 ps for it. The timing runs
took 3 min 43 s and 0.5 GB at most, after the synthesis of the seven
netlists, which was not timed.

The SDC was first filled from an earlier measurement by the same method on
the same RTL, whose script is not kept. ``make pnr-budgets`` gives the same
worst setup slack with the models in place (+329.8 ps for mi_stage and
+447.6 ps for mi_rpt at the slow corner) and the same maximum delays within
1 ps on every port of mi_rpt. It differs on mi_stage by up to 167 ps
(``i_lookup`` of mi_em) and by up to 16 ps elsewhere, and it finds the
latest input arrival of mi_em at 960.6 ps against 933.5 ps. The cause was
not found. Each value of the SDC is now the tighter of the two
measurements, the larger maximum and the smaller minimum, so its rows are
not all what ``make pnr-budgets`` prints. This took 13 values in 12 rows
from ``make pnr-budgets``: the maximum of ``o_hit`` and ``o_action`` of
mi_em and mi_tcm (12 to 16 ps higher), of ``o_dst`` of mi_act_op (14 ps),
of ``i_maint_valid`` of mi_em (12 ps) and of four others (1 to 3 ps), and
the minimum of ``i_lookup`` of mi_em (44 against 58 ps) and of ``o_dst``
and ``o_write`` of mi_act_op (8 ps lower). Where ``make pnr-budgets`` gives
the block more time, the earlier value stays, most of all on ``i_lookup``
of mi_em (1,631 against 1,464 ps), ``i_op`` and ``i_prog_ok`` of mi_act_op
(10 and 11 ps), and the minimum delays of mi_rpt (up to 18 ps).

The following table gives, for each block, the latest arrival at an input
and the earliest required time at an output from ``make pnr-budgets``,
after the clock edge at the slow corner, and the smallest share that a
budget of the SDC leaves the block less the block's own delay on that
port.

=======================  ===================================  ===================================  ==========================
Block                    Latest input arrival                 Earliest output required             Smallest share less own
                                                                                                   delay
=======================  ===================================  ===================================  ==========================
mi_em                    960.6 ps (``i_key``, from a unit     556.0 ps (``o_ecc``, a unit output)  261.7 ps (``o_hit``)
                         input)
mi_tcm                   570.6 ps (``i_sweep_addr``, from a   556.0 ps (``o_ecc``, a unit output)  250.7 ps (``o_hit``)
                         unit input)
mi_act_op                815.3 ps (``i_op``)                  2,176.0 ps (``o_dst``)               244.9 ps (``i_prog_ok``)
mi_rpt_build             381.3 ps (``i_r_tready``)            2,145.1 ps (``o_ready``)             570.4 ps (``o_r_tvalid``)
mi_fifo_dw, 505 bits     1,096.9 ps (``i_push_valid``, from   1,989.1 ps (``o_pop_data``)          230.3 ps (``o_pop_data``)
                         a unit input)
=======================  ===================================  ===================================  ==========================

The budgets are measured before placement on the project's synthesis of
the reduced units, not the flow's, so wire delay on either side of a
boundary is not in them. The minimum delays at both ends of a block
boundary count on the other end keeping its measured fast-corner minimum,
so hold across a block boundary rests on the unit run. The budgets must be
measured again when a block or the logic around it changes.

The full-size netlists of ``make synth`` are flat and have no block pins to
measure at. The ports of the five blocks have the same names and widths at
both sizes, except ``o_used`` of the FIFO slice (depth 16 at full size),
which has no budget, so the budgets would apply to a full-size block by
name, but their values hold for the reduced blocks only. In the flat
full-size netlist of mi_stage, with the registers of each block told apart
by name, the worst path into or out of mi_act_op had 869.8 and 960.8 ps of
slack, against 1,292.8 and 1,550.6 ps across its ports at reduced size, so
a full-size layout would need the budgets measured again.

3. Layout
=========

3.1 Reduced Configuration
-------------------------

``make pnr`` lays out each design of ``PNR_DESIGNS`` with the stock
OpenROAD flow on ASAP7, from ``syn/pnr/config.mk`` and
``syn/pnr/constraint.sdc``, in the reduced configuration (``MI_REDUCED``,
Datasheet, section 1) with the RAM wrappers on the platform's macros. The
1,024-bit buses, the 256-byte header window and the 12-word insertion are
the same as at full size. The reduced top keeps the 1,024-bit data path and
is far past 40,000 cells, so the units are laid out alone. One layout
routes about 60,000 cells on the machine used (8 cores, 24 GB).

Hold is repaired to a margin of 20 ps (``HOLD_SLACK_MARGIN``), so that
routed parasitics do not turn a zero margin after clock tree synthesis
negative. ``syn/pnr/check_pnr.py`` passes only with every net routed, no
router DRC violation, and no negative setup or hold slack at the WC and BC
corners, and fails on a missing report or an unparsed line.

The project's own synthesis of the reduced configuration (``make
synth-reduced``) counted every unit and the parts it links. The other
submodules were synthesized alone in the same way (for example ``make
build/synth_reduced/mi_act_op/netlist.v`` and then ``make
build/synth_reduced/mi_act/netlist.v``, because make does not chain its one
pattern rule twice, or with ``SYNTH_PARAMS_mi_fifo_dw`` set to the depth and
width of a FIFO slice). The flow's synthesis counted
the four units under the limit before the parse sizes were reduced (runs of
``make pnr-synth-<unit>``, a target since removed, at commit b42df80, and at
ba2b157 for mi_csr) and was not run again. On five submodules it gave
between 4% and 13% more or fewer cells than the project's. The reduced top's
netlist has 1,527,434 cells, against 2,338,376 before the parse sizes were
reduced. The reduced units gave the cell counts of the following table.

================  ===========================  ==========  =====================================================
Unit              Cells, project's synthesis   Cells,      Laid out as
                                               flow's
                                               synthesis
================  ===========================  ==========  =====================================================
mi_csr            15,674                       17,430      Whole
mi_rx             23,306                       22,634      Whole
mi_tmd            35,230                       40,763      Whole
mi_fw             41,619                       57,520      Whole
mi_prs            262,817                      Not run     Not laid out (mi_prs_step 23,220 a step, mi_prs_bank
                                                           20,993, mi_prs_extract 84,573)
mi_stage          122,009                      Not run     Blocks mi_em (42,786), mi_tcm (21,480) and mi_act_op
                                                           (16,021, one layout placed four times), with mi_sal
                                                           (5,128), mi_stage_regs (5,239) and mi_act outside its
                                                           operations (about 8,400 cells, from its 72,507 less
                                                           its four operations) in the unit around them
mi_dep            748,243 before the FIFO      Not run     Not laid out (mi_dep_wb 164,126, mi_dep_csum outside
                  split, not counted since                 its trees 184,200)
mi_rpt            156,894                      Not run     Blocks mi_rpt_build (30,979) and the mi_fifo_dw slice
                                                           of its report FIFO (33,082, one layout placed three
                                                           times), with mi_rpt_regs (10,168) and mi_rpt_bucket
                                                           (3,697, four instances) in the unit around them
Glue of mi_top    144,367                      Not run     Not planned
================  ===========================  ==========  =====================================================

The report FIFO slice of mi_rpt holds a RAM of 2,020 bits, which is built
from flops, where the unsliced FIFO had a macro (134,633 cells for mi_rpt
before the split).

mi_prs (262,817 cells reduced) and mi_dep (748,243 before its FIFO split,
about 750,000) are not laid out on the machine used. Their 1,024-bit crossbars
between the 16 containers, the header instances and the 256-byte window are
byte selects and compares across the whole data path, and they keep these
units, and several of their submodules alone (mi_prs_extract 84,573 cells,
mi_dep_wb 164,126, mi_dep_csum outside its trees 184,200), far past the
60,000 cells that one layout routes in 18 GB. No RTL is split only to fit a
layout, so the timing of these two units rests on ``make synth`` at full
size, before placement.

3.2 Whole Units
---------------

mi_csr, mi_rx, mi_tmd and mi_fw are laid out whole by ``make pnr-<unit>``.
The mi_csr and mi_tmd layouts of the README are of the RTL and SDC of
release 1.0, on the tree of commit a7d3d6b. Each ran end to end from an
empty build folder with ``PNR_CORES=4``, mi_csr beside the full-size
synthesis and the one-unit gate-level checks, and mi_tmd beside the
full-size walk tests. Their detailed routing peaked at 6.4 GB and 14.3 GB.

mi_fw has not been laid out. Its two attempts on RTL commit 1c0ba12
(50,164 cells after the flow's synthesis, five fakeregfile_64x64) reached
+247.8 ps setup at WC after global routing, in 18 minutes, and their
detailed routing stopped with "out of memory" at the 18 GB address-space
cap (``PNR_MEMORY_mi_fw``) both times: with 6 threads after 10 minutes
(17.1 GB resident, 70% of the first iteration), and with 4 threads after
20 minutes (17.2 GB resident, 90% of the first iteration, 12,649
violations left at 80%).

On the RTL of release 1.0 (tree of commit 71f209b, ``make pnr-mi_fw
PNR_CORES=2``, from an empty build folder, beside the one-unit reset check
of mi_dep in its first minutes and alone after that) the flow's synthesis
gave 57,022 cells, and global routing 59,539 instances (9,170.3 um2, five
macros) with +396.9 ps setup and +20.3 ps hold at WC, 21.9 minutes after
the start. Detailed routing with two threads stopped the same way after
36.2 minutes, at 17.34 GB resident, with 10,357 violations left at 90% of
the first iteration. Its memory rose from 12.8 GB at 30% of the iteration
to 16.7 GB at 80%, and its peak is within 0.2 GB of the 4-thread run, so
fewer threads do not lower the need. The flow's hierarchical mode with
mi_fw_rec and its tiles as the block, the next step after this miss, has
not been run, and no configuration for it exists in ``config.mk``.

mi_rx passed on RTL from before the register bus and the maintenance ready
were registered, under the earlier SDC of section 2.1, and has not been
laid out on 1c0ba12 or on the RTL of release 1.0. It needs a die at 20%
utilization for its 5,928 pins (``config.mk``). Its detailed routing needed
14.1 GB resident with 3 threads, so the Makefile gives it 18 GB
(``PNR_MEMORY_mi_rx``).

3.3 Hierarchical Units
----------------------

mi_stage and mi_rpt are laid out in the flow's hierarchical mode by ``make
pnr-hier-mi_stage`` and ``make pnr-hier-mi_rpt``, which ``make pnr``
includes. config.mk lists the blocks of each unit (``MI_BLOCKS_<unit>``),
which take effect with ``MI_HIER=1``. The flow lays out every block first
as its own design from ``syn/pnr/block.mk``, which includes config.mk and
selects the block power grid of ``syn/pnr/block_pdn.tcl`` (section 3.4),
and writes its abstract (a LEF view and a Liberty timing model for each
corner). It then lays out the unit around the block macros with the
platform's power grid for designs with blocks, to which
``syn/pnr/unit_pdn.tcl`` joins the RAM macros left in the unit (section
3.4). Every block layout and the
unit are checked by check_pnr.py at the end of the run.

A block is a module name, and one layout serves every instance of it, so
mi_act_op is laid out once and placed four times. A block takes the
parameters that config.mk gives under its nickname
(``MI_PARAMS_<unit>_<block>``). The report FIFO holds 1,513 bits in slices
of 505, 505 and 503 bits, and one module name stands for one width only, so
the slice is laid out at 505 bits and placed three times. The two spare
bits of the last slice's macro are tied low at its input and left open at
its output.

In the synthesis of the unit, ``syn/pnr/blocks.tcl`` retypes every instance
of a block to the block's macro and checks its ports against the macro's.
Slang's own blackboxing is not used, because it keeps the instance
parameters, which Yosys refuses on a Liberty cell and OpenROAD's netlist
reader does not parse. blocks.tcl was tried outside the flow on the
elaborated mi_stage, with the abstract that the flow wrote from the
mi_act_op floorplan, where it placed the four operations as macros. It was
also tried on the elaborated mi_rpt, with a Liberty port list of the
505-bit slice written by hand, where it padded the last slice. Neither
hierarchical layout has been run.

3.4 Power Grids
---------------

The platform's power grid for blocks has M1 and M2 rails, M5 stripes and an
M4 and M5 ring, but no grid for macros, while the RAM macros have their
supply pins on M4. On the mi_em floorplan under that grid (a run of ``make
pnr-hier-block UNIT=mi_stage BLOCK=mi_em STEP=floorplan``, a target since
removed, at commit 36b4113), OpenROAD's ``check_power_grid -floorplanning``
found all 50 fakeram7_128x64 of the block unconnected on VDD and on VSS.
``syn/pnr/block_pdn.tcl`` therefore adds a grid for every macro that joins
its M4 pins to the M5 stripes that cross it, as the platform's grid for
whole designs does. ``syn/pnr/power_check.tcl`` runs the same check on both
nets after the flow's power grid step (``POST_PDN_TCL`` in block.mk), so a
block floorplan stops if a placed instance (a macro or a tap cell) is off
its grid. Standard cells are not yet placed at that step and are not
checked. The five block floorplans of the table below pass the check. mi_em
is the only block with RAM macros, and pdngen leaves 28 crossings of one
macro edge without a via, where a stripe overlaps the pins by 0.04 um.

The platform's grid for designs with blocks joins macros from M5 to M6 only.
That fits the block abstracts, whose supply pins are on M5, but on the
mi_stage unit floorplan it left both fakeregfile_64x64 of mi_sal unconnected
on VDD. ``syn/pnr/unit_pdn.tcl``, which config.mk selects for a unit with
blocks, therefore also joins the M4 supply pins of every macro to the M5
stripes that cross them, and ``syn/pnr/power_check.tcl`` runs after the
unit's power grid as it does in a block. The unit grids were checked short
of a layout by runs of ``make pnr-hier-floorplan-<unit>``, a target since
removed, at commit 612229a. Each run took every block to its floorplan,
wrote its abstract from there and ran the unit floorplan around these
abstracts. The following table gives what the check covered on both nets.
The reduced mi_rpt has no RAM macro outside its blocks.

========  ==========================================================  =================  ======
Unit      Macros checked                                              Tap cells checked  Result
========  ==========================================================  =================  ======
mi_stage  8 (mi_em, mi_tcm, four mi_act_op, two fakeregfile_64x64)    15,208             Pass
mi_rpt    4 (mi_rpt_build, three mi_fifo_dw)                          8,866              Pass
========  ==========================================================  =================  ======

These abstracts come from the block floorplans, not from finished blocks.
The flow's rule for a block abstract also names ``<block>_typ.lib``, which
a run at two corners does not write, so each unit run writes the block
abstracts again, which reruns only the abstract step of a finished block.

3.5 Block Floorplans
--------------------

The blocks were taken through the floorplan under the current budgets and
block grid by runs of ``make pnr-hier-block`` (``UNIT``, ``BLOCK``,
``STEP=floorplan`` and ``PNR_CORES=2``), a target since removed, at commit
36b4113. The target ran one flow step of one block as the hierarchical
layout runs it, and the floorplan step starts with the flow's synthesis. The
blocks ran one at a time on a machine shared with a full-size synthesis and
a full-size layout. Slack is the worst setup slack at WC of the flow's
floorplan report, and every floorplan passed the power check. The results
are given in the following table.

==========================  ==========  ===================  ==============  ==========  ========
Block                       Cells,      RAM macros           Worst setup     Run time    Peak
                            flow's                           slack after     (wall)      memory
                            synthesis                        floorplan
==========================  ==========  ===================  ==============  ==========  ========
mi_em of mi_stage           47,899      50 fakeram7_128x64   +257.9 ps       7 min 43 s  0.54 GB
mi_tcm of mi_stage          24,934      None                 +246.9 ps       2 min 1 s   0.43 GB
mi_act_op of mi_stage       18,050      None                 +252.9 ps       1 min 46 s  0.47 GB
mi_rpt_build of mi_rpt      33,035      None                 +402.4 ps       2 min 21 s  0.76 GB
mi_fifo_dw of mi_rpt        32,947      None                 +208.2 ps       2 min 43 s  0.75 GB
(DEPTH 4, WIDTH 505)
==========================  ==========  ===================  ==============  ==========  ========

Under the unit rule in place of its own budget, the mi_act_op floorplan had
-145.4 ps. Under the earlier budgets, mi_em had +271.9 ps (with the old and
with the new block grid) and mi_tcm +258.9 ps, and the other three the same
slack as now.

3.6 Limits of the Hierarchical Flow
-----------------------------------

The following points of the hierarchical flow are open or rest on
assumptions:

* The block pins are placed by each block's own floorplan, without the
  unit's placement.
* The unit's synthesis needs the block abstracts, so the blocks run first,
  and a block changed alone must be laid out again before its unit.
* blocks.tcl compares each instance with its macro by ports only, so an
  instance that differs from the block layout in a parameter that leaves
  the ports alone (STAGE of mi_em and mi_tcm, or a report FIFO depth of 6
  in place of 4) would not be caught. Both units take the defaults of these
  parameters, and the slice parameters in config.mk are typed from the
  package, not derived from it.
* The check of the block and unit grids runs before placement and covers
  macros and tap cells, not standard cells.
* The cell count of each unit outside its blocks has not been measured.

4. Full-Size Placements
=======================

4.1 Macro Grid
--------------

The full-size mi_fw and mi_sal (``PNR_PLACE_FULL``) are taken through the
flow's floorplan and placement only, by ``make pnr-place-full-mi_fw`` and
``make pnr-place-full-mi_sal``, so that the read of their register arrays is
timed with the wire delay across their fakeregfile_128x64 tiles. The tiles
are placed by ``syn/pnr/macro_grid.tcl``, which the flow runs as its macro
placement script, because the automatic macro placer had not placed them
after an hour. The script takes the macros in name order and fills two
banks at the left and right core edges, with the unit's logic placed
between them. The grids are given in the following table.

=========  =====  ================================  =============  ==============  ============================
Unit       Tiles  Banks                             Logic channel  Die             Utilization (``config.mk``)
=========  =====  ================================  =============  ==============  ============================
mi_fw      640    Two of 20 columns by 16 rows, a   61 um          672 x 608 um    49.1%
                  group of eight tile rows in two
                  grid rows of one bank
mi_sal     256    Two of 16 columns by 8 rows       40.3 um        528 x 306 um    50% after detailed placement
                  (241.8 x 298.2 um each), a group
                  of eight tile rows in one grid
                  row
=========  =====  ================================  =============  ==============  ============================

In mi_fw each pair of columns faces a 10 um channel with its pin edges, and
no tile is farther from the record logic than one bank width (303 um) and
half the bank height (300 um).

Global placement is timing driven but not routability driven, because the
unit is placed only to be timed. With both, the mi_fw placement took 48.5
minutes, most of them in 32 routability iterations, and that run was
stopped before it wrote its result. ``syn/pnr/place_timing.tcl`` reports
the setup paths at WC with parasitics estimated from the placement, and
the worst paths through the row register of the read select
(``rd_row_r`` in mi_ram_tiles) and through the tile outputs. Wire delay is
the sum of the interconnect delays on a path, and it leaves out the delay
that wire load adds to the cells. The flow's timing repair after placement
and clock tree synthesis was not run for either unit.

4.2 Flow-Record Read of mi_fw
-----------------------------

On RTL commit 1c0ba12 the read selected across the 128 tile rows, decoded
and compared in one cycle, and it failed by 690.4 ps after detailed
placement. The select reached the first multiplexer gate after 962 to
996 ps through seven buffers. The read now registers the word after the
row select (OUTPUT_STAGE, Microarchitecture, section 7), and mi_fw starts it
in the cycle of the slot, so the flow hash, the record index and the select
of the input-stage group now share that cycle.

Two RTL commits were placed since, each with ``make pnr-place-full-mi_fw``
run end to end from an empty folder on the machine shared with ``make
synth`` and other builds. On ca05109 the read passes, but the path from
``i_slot`` through the container select, the CRC and the group select to a
record address register fails, its container select a chain of about
twenty gates (-330.8 ps after detailed placement). On 7d9253b the container
select is one indexed multiplexer per word, and the same path fails by
65.9 ps at WC after detailed placement (total -5,973.0 ps). Its 34 cells,
11 of them buffers, are the input buffers (556 to 1,023 ps), the container
select and CRC (to 2,165 ps), and the group select and the load enable of
the address registers (to 2,823.6 ps). mi_fw now registers the record index
before the group select (Microarchitecture, section 7), so this path ends
at the index register and the unit takes one cycle more (FW_LAT).

On 2364e76, which has the index register, ``make pnr-place-full-mi_fw``
gives +244.7 ps at WC after global placement and +250.9 ps after detailed
placement, with no negative slack. The worst path runs from the access
decode register to a hysteresis entry register (39 cells), and the
flow-record read from the row register has +480.8 ps (25 cells, 17% of the
arrival in wire). The run was stopped by the system after global placement
on the shared machine and resumed from that result. It took 13:37 for the
flow's synthesis, 6:37 for the floorplan, 9:58 for global placement without
I/O, 1:00:41 for global placement and 28:18 for the rest, with a peak of
3.6 GB. It used the SDC before the reset fixes, whose port delays for mi_fw
differ only for ``i_rst_n``.

The run of 7d9253b took 4:24 for the flow's synthesis, 3:00 for the
floorplan, 4:24 for global placement without I/O, 27:59 for global
placement, 10:18 for resizing and 10:52 for detailed placement, with the
peak (3.6 GB) in detailed placement.

4.3 Register Array of mi_sal
----------------------------

The row select of the mi_sal array spans the same 128 tile rows as the
flow-record read, and the SECDED decode follows the row multiplexer in the
same cycle, ending at the first fetch register (``fetch_r``), but no compare
follows. mi_sal is placed alone under the unit port budgets of
``constraint.sdc``, although its ports face unregistered logic of mi_stage,
so its worst path is the ALU result to ``o_out``, which exists only in this
run. The result leaves at about 1,270 ps against the 556 ps budget, while
in the flat mi_stage of ``make synth`` it reaches the write-back register
with positive slack before placement. place_timing.tcl therefore also
reports the worst path between two flops.

The target was run end to end on RTL commit ca05109 with ``PNR_CORES=2``,
on the machine shared with a full-size synthesis. The flow's synthesis gave
32,233 cells. The first global placement (without I/O) stopped at its limit
of 5,000 iterations with an overflow of about 0.55 instead of converging,
which mi_fw did not show. The timing-driven global placement after it
converged. The whole target took 28:20 and peaked at 1.17 GB resident
(``/usr/bin/time -v``). The steps took the run times and peaks of the
following table.

============================================  ========  ===========
Step                                          Run time  Peak memory
============================================  ========  ===========
Synthesis                                     0:46      0.4 GB
Floorplan                                     0:56      0.5 GB
Macro placement (``macro_grid.tcl``)          0:05      0.4 GB
Tap cells and power grid                      0:16      0.5 GB
Global placement without I/O, I/O placement   18:38     0.6 GB
Global placement                              4:06      1.0 GB
Resizing                                      0:53      0.8 GB
Detailed placement                            1:16      1.1 GB
============================================  ========  ===========

The register read meets the clock once placed. The row select reaches the
first multiplexer gate 759.6 ps after the clock edge through an inverter
and five buffers (848.2 ps through six buffers after global placement),
against 962 to 996 ps in the mi_fw placement of RTL commit 1c0ba12. The
select drives the multiplexers of 72 code bits from two tile columns,
where that of mi_fw drives five, which is the likely reason. Every negative
slack of the run ends at an output port. After detailed placement the
worst path from an input port to a flop has +900.2 ps (a write-data
register of the input stage), the worst path to a tile input +2,032.5 ps,
and no path runs from an input port straight to an output port. These
three figures are from OpenSTA run by hand on the placed result.

5. Gate-Level Checks
====================

5.1 Unit Netlists
-----------------

``make gate`` takes the flow's synthesized netlist of a unit from unknown
state through reset in Icarus and requires every control output known. It
then runs the unit testbench on the netlist in Verilator and, for mi_csr,
compares the netlist with the RTL cycle by cycle under random inputs
(``gate-compare-mi_csr``). The Verilator runs take their flops from
``dv/gate/gate_cells.sv``, because Verilator compiles the table primitive
of the platform's flops into a level-sensitive blocking assignment, with
which one flop could take the new value of another at the same edge.

5.2 Reduced Top
---------------

For the reduced top, ``make gate`` takes the netlist of ``make
synth-reduced``, because the flow's synthesis of the reduced top does not
finish. It does the same reset check and runs top_smoke_reduced on the
netlist against the reference model built for the reduced sizes
(``gate-reset-mi_top``, ``gate-test-mi_top``). The Verilator build of the
whole reduced top does not fit in memory (section 5.4), so ``make gate``
also runs the reset check and a list of top-level tests on the reduced top
with one unit as its netlist of ``make synth-reduced`` and the other units
as RTL, for each unit of ``GATE_UNITS`` (``gate-unit-reset-<unit>`` and
``gate-unit-<unit>``).

Each unit has its own list (``GATE_UNIT_TESTS_<unit>`` in the Makefile),
which holds top_smoke_reduced and the reduced tests that reach the unit's
function. Every test of a list runs, and the target fails after the last
one if any failed. In Verilator the netlist takes the place of the unit's
RTL file through the wrapper ``dv/gate/gate_<unit>.sv``, which delays its
outputs by 1 ps as for the unit tests. The testbench leaves out only its
bit-flip paths into that unit (``TB_GATE_<unit>``, into the RAMs of
mi_stage and mi_fw). The glue of mi_top has not run as a netlist at the top
level.

mi_prs and mi_dep are built by parts (section 1.2), and each is taken with
its parts linked. The netlist of mi_prs holds its parts, because they are
linked in Yosys. The netlist of mi_dep is linked by concatenation
(``build/synth_reduced/mi_dep/linked.v``), and holds mi_dep, mi_dep_span,
mi_dep_wb, mi_dep_csum and mi_dep_csum_tree. The parts keep the names of
their RTL modules, so the RTL list leaves out the files of the unit, of its
parts and of their own parts, and only the unit module is renamed. In the
reset check the body of the boxed unit is not elaborated, so the elaborated
RTL holds none of its parts, and Icarus takes the whole linked netlist. The
two targets of mi_prs pass on the RTL of release 1.0. The reset check of
mi_dep passes on it, with its elaboration in 12 s and 0.79 GB, the Icarus
compile in 7.1 minutes and 8.03 GB and the run in 1.1 minutes and 2.94 GB.
Its Verilator build ran twice, single-threaded, for 38 and 32 minutes,
and each time was stopped at 7.0 GB resident without writing any C++ into
its build folder. In the second run, with nothing else on the machine, the
memory in use reached 7.3 GB within two minutes and stayed there, which
suggests that the run was past its read of the netlist and in one of
Verilator's passes over it. Its list has not run.

Every tool run of these targets and of the whole top is held under an
address-space cap, so that a runaway run fails plainly instead of taking
the memory of the machine. A netlist unit takes ``GATE_MEM_KB_<unit>``
where it is set and otherwise ``GATE_TOP_MEM_KB`` (4.5 GB). The caps of
mi_prs, mi_dep and the whole top were set about 2 GB above an estimate of
17 KB a cell in Verilator and 10 KB a cell in Icarus, the rates measured on
the smaller unit netlists. The caps, with the needs measured since where
there are any, are given in the following table.

==========================  =================  ==========================================  ======
Netlist                     Cells              Need                                        Cap
==========================  =================  ==========================================  ======
mi_prs                      257,810            4.02 GB in the Verilator build (measured)   6.5 GB
mi_dep                      775,909            13 GB in Verilator (estimate), 8.03 GB in   15 GB
                                               the Icarus compile (measured)
Whole reduced top (mi_top)  1,601,942          15.97 GB in the Icarus compile, past 18 GB  17 GB
                                               in the Verilator build (measured,
                                               section 5.4)
Other units                 157,955 at most    3.10 GB in the Verilator build of mi_rpt    4.5 GB
                                               (measured)
==========================  =================  ==========================================  ======

The reset check of the top also counts the cycles in which a macro model
takes an unknown access enable (a chip enable, or a write enable with the
chip enable high), sampled half a cycle ahead of the edge. The units take
the reset RST_LAT edges after the block, so their first reset edge is edge
3 of the check, and an enable still unknown there lets a macro access an
unknown address in the first reset cycle of its unit. The check fails on
an unknown enable at edge 3 or later.

On RTL commit e1dbd0a with mi_fw as the netlist (``make
gate-unit-reset-mi_fw``), every control output was known from the first
reset edge, and the check failed on the macro enables. They were unknown
in 30 macro cycles, the last at edge 3, and known from edge 4 on. The
flow-record array of mi_fw has the input stage of mi_ram_tiles, whose row
enables come from the group enable registers without a gate by the reset,
so the macros take the power-on value of these registers at the first
reset edge. The Yosys elaboration took 1.3 minutes and 1.24 GB, the Icarus
compile 18.7 minutes and 1.26 GB on a machine shared with four full-size
testbench builds and a layout, and the run 30 s and 0.39 GB. The synthesis
of the netlist took 1.9 minutes and 0.24 GB.

Icarus does not read the RTL (concurrent assertions and packed array
parameters), so in the reset check the other units are the RTL as
elaborated by Yosys (read_slang and proc, with no optimization or mapping).
Its multiplexers are conditional operators, which give an unknown result
for an unknown select where the inputs differ, while an if statement of the
RTL would take its else branch.

The one-unit check figures given in the README ran on the tree of commit
e7d9e93, whose RTL is that of release 1.0, on a machine shared with a
full-size synthesis and a layout. The counts of the layout table are of the
flow's own synthesis and differ from those of ``make synth-reduced``. Time and peak memory were
measured with ``/usr/bin/time -v`` by the make rules, and the peak is that
of the largest process. The netlists were synthesized by one ``make
synth-reduced`` run ahead of the checks. The Verilator build
(``build.time``) is compiled with 2 jobs. The reset check takes the Yosys elaboration of the rest of the top
(``elab.time``), the Icarus compile (``compile.time``) and the run
(``run.time``). Every step stayed under its cap. The fourteen targets of
the seven units ran one after another in 89 minutes, and the list of mi_csr
ran again in 6 minutes after its first run had found the frame generator's
Python package missing.

5.3 Test Scope of the One-Unit Checks
-------------------------------------

A test that flips bits in the RAMs of the netlist unit is not in its list.
The tests left out, and what has therefore not run on each netlist, are
given in the following table. The testbench has no path into mi_prs or
mi_dep, so no test is left out of their lists.

=========  ===================================  ==============================================
Netlist    Tests left out                       Not run on the netlist
=========  ===================================  ==============================================
mi_stage   top_fw_ageing_reduced and            Exact-match hits, cuckoo moves and the
           top_fw_scrub_frames_reduced (flip a  stateful ALU. The tests load the ternary
           stateful register to mark the scrub  entries, action programs and stage default of
           walk), top_ecc_em_scrub_reduced      the flow-watch program, but no exact-match
           (flips exact-match ways)             entry (top_ecc_em_scrub_reduced loads them but
                                                flips two of their ways) and no stateful
                                                register program.
mi_fw      top_fw_scrub_frames_reduced,         SECDED correction of the records, their scrub,
           top_fw_word_errors_reduced and       and the bucket, eviction and hysteresis
           top_fw_word_race_reduced (flip flow  reasons. The records raise new and refresh
           records)                             reports (top_fw_ageing_reduced) and the reports
                                                of top_fill_reduced.
mi_rpt     top_fill_reduced (reads the used     Report drops, because only top_fill_reduced
           count of the report FIFO inside      fills the report FIFO and only the full-size
           mi_rpt, which the netlist lacks)     top_report_rate exceeds the token rate.
=========  ===================================  ==============================================

Two of the tests left out were run by hand on the builds of
``gate-unit-mi_stage`` and ``gate-unit-mi_fw``, not by ``make gate``.
top_fw_ageing_reduced failed with mi_stage as the netlist and
top_fw_scrub_frames_reduced with mi_fw, each on its refused bit flip and
the errors that follow from it (the walk not seen at the flow records, and
ECC logs and status that the model expects set). Every frame and report
matched the model (14 and 13, and 7,744 and 1,944).

The lists of mi_prs and mi_dep hold short tests, because the mi_dep
netlist simulates slowly. Besides top_smoke_reduced, the mi_prs list holds
the rewrites of the parse program around the shim and telemetry header
(top_shim_reuse_reduced, top_shim_length_reduced and
top_shim_unknown_reduced). The mi_dep list holds the insertion at the block
under five parse programs (top_shim_length_reduced), and frames of 16,256
to 17,000 bytes and IP lengths past 16,383 (top_oversize_reduced). Output
backpressure on frames with receive errors (top_out_fields_reduced) and
resets under traffic are not in the mi_dep list.

5.4 Whole Reduced Top
---------------------

The netlist of the whole reduced top from ``make synth-reduced`` has
1,601,942 cells on the RTL of release 1.0. Both targets run under a cap of
17 GB (``GATE_MEM_KB_mi_top``, section 5.2), set from an Icarus estimate of
10 KB a cell, and were run on the netlist of the tree of commit e7d9e93
with nothing else on the machine.

The reset check (``make gate-reset-mi_top``) passes. Every control output
is known from the first reset edge, and the RAM macros take an unknown
enable in 282 macro cycles, the last at edge 2. The target took 7.5
minutes, of which about 4.5 were the Icarus compile, and peaked at 15.97
GB in that compile. The run itself held about 6 GB.

top_smoke_reduced (``make gate-test-mi_top``) has not run, because its
Verilator build does not fit in the 18 GB that runs may take here. The
build was run with ``JOBS=2``, and the memory in use on the machine was
sampled every 15 s. Verilator's first run read the whole netlist in about
3.5 minutes, with the memory in use at about 9.5 GB in the read and 14.3 GB
after it, and stays resident while the runs of the hierarchical blocks of
``dv/gate/gate_mi_top.vlt`` proceed. Each block run is given the file list
of the whole build and reads the whole netlist again. The memory in use
passed 19 GB when the first two block runs (mi_stage and mi_csr) had
started, and the build was stopped there. With one job, the first run and
one block run would still need about 24 GB by these figures. The earlier
netlist of 2,338,376 cells failed both targets at the 4.5 GB cap
(``GATE_TOP_MEM_KB``) before simulating a cycle. The glue of mi_top has
therefore run as a netlist only in the reset check.

6. Simulation and Elaboration Builds
====================================

6.1 Test Order
--------------

The top-level build ``tb``, which has the most work behind it, starts
first and runs with its tests at normal priority, while the other builds
and tests run at nice 10 on the cores it leaves idle. Tests start longest
first, in the order of the CPU times that the previous run left in
``build/logs/times.txt``, or in a fresh tree in the order of
``dv/test_times.txt``, which lists every build and test. A test starts as
soon as its own build is done, and every full-size top-level test shares
the one ``tb`` build. ``dv/run_tests.py`` prints the wall and CPU seconds
of each build and test. C++ compiles go through ccache, with the cache in
``build/ccache``, so rebuilds and the mutant copies reuse the objects of
the main build. The tests of a mutant row run in the listed order and stop
at the first failure.

6.2 Compiler Options
--------------------

Verilator writes the initial block of a unit testbench as one coroutine of
up to 200,000 lines, which gcc is slow to optimize, so ``dv/sim_opt.mk``
compiles the files that hold a coroutine at ``-O0`` and the rest of a unit
build at ``-O1``. The top-level build is compiled at ``-O1``, with the code
that runs once at ``-O0``. It is cut into C++ files of 20,000 statements
with functions of 5,000, because every file first loads the 105 MB
precompiled header (490 files in place of 899 at 5,000 statements).

Builds that contain the parser are verilated with ``--unroll-stmts
1000000``, so that the loop over the two parse-graph banks in each step is
unrolled. The top-level and full-size deparser builds are verilated with
``-fno-dfg``, because Verilator's DFG passes took most of their verilation
time (220 of 353 CPU seconds for the top level), which every top-level
mutant row repeats. The tests write the same coverage data without them.

6.3 Reduced Testbench
---------------------

The build ``tb_reduced`` is the top-level testbench on the reduced
configuration, with the reference model compiled for the same sizes, which
the testbench checks against every size of the RTL package at start. The
reduced parse graph cannot hold the driver's default parse program, so this
build loads the driver's reduced program, which parses every header class
but no VLAN tag, IPv6 extension header or tunnel. It runs the tests whose
names end in ``_reduced``, which are described in the Test Plan, sections 6
and 7. The two walk tests among them reach the flow records after 240 scrub
slots instead of 129,600.

6.4 Elaboration
---------------

``make elab`` reads the whole full-size design in Yosys with behavioural
RAMs (``elab-rtl``) and fails on any latch, combinational loop, undriven or
multiply driven net. For the build with the ASAP7 macros, which differs
only inside the RAM wrappers (``elab-macro``), every wrapper size that the
design uses is read alone with the macros as black boxes from their
Liberty files and given the same checks, and must have no combinational
path from an input to an output. slang then elaborates the whole macro
build against stubs of the macros, so a pin that the Liberty lacks fails.
The Makefile gives the reasons this covers the whole macro build.

``mi_prs_bank`` writes its two banks (19,688 bits) entry by entry at
constant indices. When it wrote them at a variable index, the multiplexer
cells of that width, whose ports Yosys's ``check`` pass unpacks once per
bit, made ``make elab`` take 463 CPU seconds (7.6 minutes, 6.2 GB peak) on
a shared machine, against 256 CPU seconds (4.1 minutes, 5.2 GB) just after
the change on the same machine. The behavioural read of ``make elab-rtl``
took 236 CPU seconds against 437, and its ``check`` pass 148 seconds
against 337. Read alone, ``mi_prs_bank`` now takes 4 seconds of ``check``,
so the rest of the pass is spent on other modules, which have not been
measured one by one.

6.5 CI Runner
-------------

``.ci/run`` installs tshark and ccache from Debian and scapy from PyPI,
then starts the checks in the order test, elab, lint, formal and mutants,
each as soon as the memory it reserves is free, and coverage when the
tests are done. The test jobs, the proofs run at once and the mutant rows
run at once follow from ``nproc`` and the available memory, so on a
machine with two cores and 8 GB the checks largely run one after another.
A mutant row waits until the test run has built its testbench, so that its
copy compiles from the cache. Each check has its own log in ``build/ci``.
The run prints each check's result, minutes and CPU minutes, and ends with
``N passed, N failed``.

The 2-core run whose figures the README gives is of commit 0d3a12a, on a
clean clone with an empty HOME, held to cores 0 and 1 with ``taskset -c
0,1`` on an otherwise idle 8-core machine with 23 GB free. It ended ``176
passed, 0 failed`` in 47.7 minutes and 95.2 CPU minutes by
``/usr/bin/time``, which saw 199% of a core, so both cores were busy to the
end. With 23 GB free, ``.ci/run`` started every check at once (tests with
two jobs, one proof and one mutant row at a time), and the tests and the
mutants ended last, after 47.6 and 45.5 minutes. tshark and ccache were
already installed, so the installs took under a minute. The largest process
held 5.4 GB.

Two earlier runs of commit 27e097f were made on clean clones with an empty
HOME, one after the other on an otherwise idle 8-core machine with 23 GB
free. The 2-core run was held to cores 0 and 1 with ``taskset -c 0,1``, so
that ``nproc`` gave 2. Both ended ``148 passed, 0 failed``: the 143 tests
of ``dv/tests.txt``, and lint, coverage, elab, formal and mutants as one
check each. Since that commit the register boundaries, the reduced parse
sizes, the FIFO and action splits and ten tests have been added (171 tests
in ``dv/tests.txt`` at release 1.0). The 2-core run of 27e097f took 73.3
minutes and 145.9 CPU minutes, against 47.7 and 95.2 for 0d3a12a with 28
more tests. The tree has changed between the two runs, and whether the
machine did is not known, so the cause of the difference has not been
found.

tshark and ccache were already installed by an earlier start on the same
machine, so the installs took under a minute, and the whole-run wall time
includes them. The checks' own CPU minutes add up to 140.0 on 8 cores and
145.9 on 2. The whole-run figure, from ``/usr/bin/time``, adds the installs
and ``.ci/run`` itself. On 8 cores the tests took 72.9 CPU minutes in
builds and 30.4 in runs, and the top-level testbench build (786 s, 1,381
CPU s) ended last. On 2 cores they took 69.8 in builds and 38.3 in runs,
and the top-level testbench build (1,319 CPU s) ended after 34.4 minutes.
The 2-core run kept both cores busy to its end (199% of a core by
``/usr/bin/time``), so its wall time is about half its CPU time, and a
machine slower by a fifth would take about 88 minutes. The same tree took
12.2 minutes and 87.9 CPU minutes (tests 64.9) on an earlier 8-core machine
with the same settings, so CPU minutes differ by more than half from one
machine to another.
