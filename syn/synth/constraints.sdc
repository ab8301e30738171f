# =============================================================================
# constraints.sdc : clock and port timing for unit synthesis
# =============================================================================

# =============================================================================
# Clock
# =============================================================================
set clock_name   core_clock
set clock_period 2778.0
create_clock -name $clock_name -period $clock_period [get_ports i_clk]

# =============================================================================
# Ports
# =============================================================================
# Every unit boundary follows the rule of the layouts (syn/pnr/constraint.sdc):
# an output is valid within a fifth of the period after the clock edge, and
# an input reaches its first register in the rest of the period. A port path
# that breaks the rule therefore has negative slack in the unit's own report.
set port_budget      556.0
set input_delay_max  $port_budget
set input_delay_min  30.0
set output_delay_max [expr {$clock_period - $port_budget}]
set output_delay_min 0.0

# The reset is timed as any other input. mi_top registers it for each unit,
# so a unit's i_rst_n comes from a register of the reset tree.
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay  -max $input_delay_max  -clock $clock_name $data_inputs
set_input_delay  -min $input_delay_min  -clock $clock_name $data_inputs
set_output_delay -max $output_delay_max -clock $clock_name [all_outputs]
set_output_delay -min $output_delay_min -clock $clock_name [all_outputs]

# i_rst_n comes straight from a register, from the reset register of the
# integration at mi_top and from its own copy of the reset tree at a unit.
# At mi_top it gates the handshake outputs without a register of its own, so
# it arrives within a tenth of the period, which leaves the gate and the
# output budget the rest (Datasheet, section 12).
set reset_delay_max 278.0
if {[llength [get_ports -quiet i_rst_n]] > 0} {
  set_input_delay -max $reset_delay_max -clock $clock_name [get_ports i_rst_n]
}

# =============================================================================
# Port drive and load
# =============================================================================
# Every input is driven by a BUFx2 and every output drives the input of one
# BUFx2, the pin A capacitance of BUFx2_ASAP7_75t_R in the platform Liberty
# (0.5065 fF at SS, 0.5770 fF at FF, asap7sc7p5t_INVBUF_RVT_*_nldm_220122),
# the larger of the two corners. Wire load is left to the layouts.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 0.577 [all_outputs]
