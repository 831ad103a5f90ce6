# =============================================================================
# constraint.sdc : slice and unit clock, port delays, 384 MHz
# =============================================================================

set clock_period 2604
set clock_port   clk_i

# Port delays as fractions of the cycle
set input_max_fraction   0.20
set input_min_fraction   0.05
set output_max_fraction  0.20
set output_min_fraction -0.02

# Clock insertion delay of the neighbour, in ps
set neighbour_latency 300

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# Every port faces a registered neighbour on the same clock, whose flops sit
# behind a clock tree like the unit's own. That tree's insertion delay is
# modelled once, on every edge of every port: an input launches 300 ps after
# the ideal edge, so both input delays grow by it, and an output is captured
# 300 ps after the ideal edge, so both output delays shrink by it. Beyond
# that, the late side gets a fifth of the cycle, the early input the
# neighbour's clock-to-output at the fast corner, and the early output the
# neighbour's hold need.
set data_inputs [all_inputs -no_clocks]
set_input_delay  -max [expr {$clock_period * $input_max_fraction + $neighbour_latency}] -clock core_clock $data_inputs
set_input_delay  -min [expr {$clock_period * $input_min_fraction + $neighbour_latency}] -clock core_clock $data_inputs
set_output_delay -max [expr {$clock_period * $output_max_fraction - $neighbour_latency}] -clock core_clock [all_outputs]
set_output_delay -min [expr {$clock_period * $output_min_fraction - $neighbour_latency}] -clock core_clock [all_outputs]
