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
# Every input and output sees the other side's flop through at most a fifth
# of the period, and at least a clock-to-q plus a short wire.
set input_delay_max  556
set input_delay_min  30
set output_delay_max 556
set output_delay_min 0

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -max $input_delay_max -clock $clock_name $data_inputs
set_input_delay -min $input_delay_min -clock $clock_name $data_inputs
set_output_delay -max $output_delay_max -clock $clock_name $data_outputs
set_output_delay -min $output_delay_min -clock $clock_name $data_outputs

# =============================================================================
# Port drive and load
# =============================================================================
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs
