# =============================================================================
# constraint.sdc : 360 MHz clock and port delays, ASAP7 (ps)
# =============================================================================

# =============================================================================
# Clock
# =============================================================================
set clock_name   core_clock
set clock_port   i_clk
set clock_period 2778

create_clock -name $clock_name -period $clock_period [get_ports $clock_port]

# =============================================================================
# Port delays
# =============================================================================
# Every unit boundary follows one rule: an output is valid within a fifth of
# the period after the clock edge, and an input reaches its first register
# in the rest of the period. Both ends of a boundary are laid out under this
# file, so a unit that meets it meets any neighbour that does. The partner
# flop of every port is a register of a neighbouring unit on the one clock
# tree of mi_top, which is balanced so that every register sees the same
# insertion delay within its skew. A register of this unit sees that delay
# too, so port delays are measured from the clock arrival at one register
# here. The model is off by at most the skew of the top-level tree plus that
# of the unit's own tree, which the hold margin must cover. Before clock tree
# synthesis that arrival is the ideal edge. The minimum delays are a
# clock-to-q and a short wire.
set port_budget      556
set input_delay_max  $port_budget
set input_delay_min  30
set output_delay_max [expr {$clock_period - $port_budget}]
set output_delay_min 0

set data_inputs   [all_inputs -no_clocks]
set data_outputs  [all_outputs]
set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]

set_input_delay -max $input_delay_max -clock $clock_name -reference_pin $reference_pin $data_inputs
set_input_delay -min $input_delay_min -clock $clock_name -reference_pin $reference_pin $data_inputs
set_output_delay -max $output_delay_max -clock $clock_name -reference_pin $reference_pin $data_outputs
set_output_delay -min $output_delay_min -clock $clock_name -reference_pin $reference_pin $data_outputs

# i_rst_n comes straight from a register, from the reset register of the
# integration at mi_top and from its own copy of the reset tree at a unit.
# At mi_top it gates the handshake outputs without a register of its own, so
# it arrives within a tenth of the period, which leaves the gate and the
# output budget the rest (Datasheet, section 12).
set reset_delay_max 278
if {[llength [get_ports -quiet i_rst_n]] > 0} {
  set_input_delay -max $reset_delay_max -clock $clock_name -reference_pin $reference_pin [get_ports i_rst_n]
}

# =============================================================================
# Block port budgets
# =============================================================================
# A block of a hierarchical layout runs as its own design, with the nickname
# <unit>_<block>, and its ports face unregistered logic of its unit, so the
# unit rule does not hold there. The period of each path across a block
# boundary, less the unit port budget where the path also crosses a unit
# port, is split between the block and the rest of the unit in proportion to
# the delays measured on each side, taking the worst bit of a port on each
# side. A port met both by paths from registers and by paths from a unit
# port takes the larger delay. The block side of a port is the period less
# the required time at an input, or the arrival at an output, with the block
# as its model, so a path that runs through a block from an input to an
# output is split as a whole by both of its ports. A minimum delay is the
# fastest arrival at an input, or the fastest path after an output less its
# hold time, measured at the fast corner. The delays are measured before
# placement on the reduced unit synthesized with its blocks as boxes and
# timed with their boundary models (make pnr-budgets, which prints these
# rows). An earlier measurement on the same RTL, whose script is not
# kept, differs from it by up to 167 ps (i_lookup of mi_em), so each value
# below is the tighter of the two, the larger maximum and the smaller
# minimum. A port not listed keeps the unit rule (reset, unused outputs).
#
# The budgets guide the block layouts only. The layout of the unit times
# every path across a block boundary through the block abstracts, and that
# run is the check.
set block_budgets [dict create]

# Port, maximum and minimum delay (ps)
dict set block_budgets mi_stage_mi_em {
  i_key            1511    54
  i_lookup         1631    44
  i_maint           681    31
  i_maint_valid    1248    59
  i_sweep_active    590    32
  i_sweep_addr      627    33
  o_action         2379    18
  o_data           1138    17
  o_ecc            2222     0
  o_hit            2417    38
  o_maint          1412    28
}
dict set block_budgets mi_stage_mi_tcm {
  i_key             626    43
  i_lookup         1219    59
  i_maint           573    44
  i_maint_valid     458    44
  i_sweep_active    569    32
  i_sweep_addr      584    33
  o_action         2395    33
  o_data           1384    29
  o_ecc            2222     0
  o_hit            2428    55
  o_maint           873     6
}
dict set block_budgets mi_stage_mi_act_op {
  i_data           1198    57
  i_hit            1205    58
  i_op             1518    71
  i_pred_bits      1021    59
  i_prog_ok        2420    69
  i_src             708    58
  o_ctrl           2088    53
  o_ctrl_mask      1969    38
  o_ctrl_value     1973    38
  o_dst            2355    71
  o_result          725    55
  o_write          2320    79
}
dict set block_budgets mi_rpt_mi_rpt_build {
  i_entry           342    44
  i_r_tready        806   158
  i_template       1070    43
  i_valid          1207   120
  o_r_collector    1302    15
  o_r_sof          1300    15
  o_r_tdata        1302    15
  o_r_tkeep        1301    15
  o_r_tlast        1302    15
  o_r_tvalid       2107    83
  o_ready          1335    59
}
dict set block_budgets mi_rpt_mi_fifo_dw {
  i_pop_ready      1444   195
  i_push_data      2049    35
  i_push_valid     1623    71
  o_pop_data       2437    10
  o_pop_valid      1572    54
  o_push_ready     2430    13
}

set design $::env(DESIGN_NICKNAME)
if {[dict exists $block_budgets $design]} {
  foreach {port delay_max delay_min} [dict get $block_budgets $design] {
    set ports [get_ports $port]
    if {$ports eq ""} {
      error "constraint.sdc: $design has no port $port"
    }
    if {[get_property [lindex $ports 0] direction] eq "input"} {
      set_input_delay -max $delay_max -clock $clock_name -reference_pin $reference_pin $ports
      set_input_delay -min $delay_min -clock $clock_name -reference_pin $reference_pin $ports
    } else {
      set_output_delay -max $delay_max -clock $clock_name -reference_pin $reference_pin $ports
      set_output_delay -min $delay_min -clock $clock_name -reference_pin $reference_pin $ports
    }
  }
}

# =============================================================================
# Port drive and load
# =============================================================================
# Every input is driven by a BUFx2 and every output drives the input of one
# BUFx2, the pin A capacitance of BUFx2_ASAP7_75t_R in the platform Liberty
# (0.5065 fF at SS, 0.5770 fF at FF, asap7sc7p5t_INVBUF_RVT_*_nldm_220122),
# the larger of the two corners. The same load is set by the SDC of unit
# synthesis.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 0.577 $data_outputs
