# =============================================================================
# constraint.sdc : slice and unit clock, port delays, 384 MHz
# =============================================================================

set clock_period 2604
set clock_port   clk_i

# Port delays as fractions of the cycle
set input_max_fraction  0.20
set input_min_fraction  0.05

# Clock insertion delay of the neighbour that launches into an input, in ps
set neighbour_latency 300
set output_max_fraction 0.20
set output_min_fraction -0.02

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# Every port faces a registered neighbour on the same clock. The late side
# gets a fifth of the cycle. The early side is the neighbour's clock-to-output
# at the fast corner on inputs, and the neighbour's hold need on outputs.
# The neighbour's flops sit behind the same clock tree as the unit's own, so
# an input cannot change before that tree's insertion delay. The early input
# adds 300 ps for it, below the unit trees measured after clock-tree
# synthesis (input-to-flop hold paths of about -270 ps against a 130 ps early
# input). Without it, every input that reaches a flop or RAM pin through
# little logic needs hold buffers in the unit that the slice would not need.
set data_inputs [all_inputs -no_clocks]
set_input_delay  -max [expr {$clock_period * $input_max_fraction}] -clock core_clock $data_inputs
set_input_delay  -min [expr {$clock_period * $input_min_fraction + $neighbour_latency}] -clock core_clock $data_inputs
set_output_delay -max [expr {$clock_period * $output_max_fraction}] -clock core_clock [all_outputs]
set_output_delay -min [expr {$clock_period * $output_min_fraction}] -clock core_clock [all_outputs]
