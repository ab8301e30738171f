# =============================================================================
# constraints.sdc : clock and port timing for unit synthesis
# =============================================================================

# =============================================================================
# Clock
# =============================================================================
set clock_period 2778.0
create_clock -name clk -period $clock_period [get_ports i_clk]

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

set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# =============================================================================
# Exceptions
# =============================================================================
# The synchronous reset is not buffered before placement, so its fan-out tree
# has no real delay yet. Only data pins are timed here, and the reset tree is
# left to placement and clock-tree synthesis.
set_false_path -from [get_ports i_rst_n]
