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
# Unit ports are timed with no external delay, so a path that crosses into a
# neighbouring unit is seen as two halves, one in each unit's report.
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set_input_delay  0.0 -clock clk $data_inputs
set_output_delay 0.0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# =============================================================================
# Exceptions
# =============================================================================
# The synchronous reset is not buffered before placement, so its fan-out tree
# has no real delay yet. Only data pins are timed here, and the reset tree is
# left to placement and clock-tree synthesis.
set_false_path -from [get_ports i_rst_n]
