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

# =============================================================================
# Port drive and load
# =============================================================================
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs
