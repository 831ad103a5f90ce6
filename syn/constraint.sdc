# =============================================================================
# constraint.sdc : slice clock and port timing, 384 MHz
# =============================================================================

set clock_period 2604
set io_fraction  0.2

create_clock -name core_clock -period $clock_period [get_ports clk_i]

# Ports are registered at both ends, so each side gets a fifth of the cycle
set data_inputs [all_inputs -no_clocks]
set_input_delay  [expr {$clock_period * $io_fraction}] -clock core_clock $data_inputs
set_output_delay [expr {$clock_period * $io_fraction}] -clock core_clock [all_outputs]

# The reset is synchronized inside the slice and is not buffered before placement
set_false_path -from [get_ports rst_ni]
