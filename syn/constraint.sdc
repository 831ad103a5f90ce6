# =============================================================================
# constraint.sdc : slice and unit clock, port delays, 384 MHz
# =============================================================================

set clock_period 2604

# Port delays as fractions of the cycle
set input_max_fraction   0.20
set input_min_fraction   0.05
set output_max_fraction  0.20
set output_min_fraction -0.02

# A tag pipeline stage block takes its gated stage clocks at ports of their
# own (p2_clk_i to p5_clk_i) beside clk_i. Every such port is made a source
# of the core clock, because the gates that drive them sit outside the block.
set clock_ports [concat [get_ports clk_i] [get_ports -quiet *_clk_i]]
create_clock -name core_clock -period $clock_period $clock_ports

# Every port faces a registered neighbour on the same clock tree, which the
# slice balances, so the neighbour's flops see the clock when the unit's own
# flops do. All four port delays are therefore taken from the clock pin of
# one of the unit's standard-cell registers, the first by name. Before
# clock-tree synthesis that pin has no latency. After it, the pin's insertion
# delay moves the neighbour's launch and capture edges alike, on inputs and
# on outputs.
# OpenSTA also counts the clock pins of RAM macros (is_memory) and of hard
# blocks (is_macro, from the block's timing model) as register clock pins.
# They are skipped, because a RAM's latency or a block's edge is not the
# neighbour's clock.
set clock_pins {}
foreach pin [all_registers -clock_pins] {
  set cell [get_cells -of_objects $pin]
  if { ![get_property $cell is_memory] && ![get_property $cell is_macro] } {
    lappend clock_pins [get_full_name $pin]
  }
}
if { [llength $clock_pins] == 0 } {
  error "no standard-cell register to take the port delays from"
}
set reference [get_pins [lindex [lsort $clock_pins] 0]]

# Beyond that, the late side gets a fifth of the cycle, the early input the
# neighbour's clock-to-output at the fast corner, and the early output the
# neighbour's hold need.
set data_inputs [all_inputs -no_clocks]
set_input_delay  -max [expr {$clock_period * $input_max_fraction}] -clock core_clock -reference_pin $reference $data_inputs
set_input_delay  -min [expr {$clock_period * $input_min_fraction}] -clock core_clock -reference_pin $reference $data_inputs
set_output_delay -max [expr {$clock_period * $output_max_fraction}] -clock core_clock -reference_pin $reference [all_outputs]
set_output_delay -min [expr {$clock_period * $output_min_fraction}] -clock core_clock -reference_pin $reference [all_outputs]
