# ============================================================================
# constraints.sdc : 384 MHz clock and port delays of a block
# ============================================================================

# ASAP7 times in picoseconds
set clock_period    2604
set input_delay_max  [expr {0.40 * $clock_period}]
set input_delay_min  [expr {0.05 * $clock_period}]
set output_delay_max [expr {0.40 * $clock_period}]
set output_delay_min [expr {0.05 * $clock_period}]

create_clock -name core_clock -period $clock_period [get_ports clk_i]

# ============================================================================
# Port delays
# ============================================================================
# The AXI, APB and fabric peers sit on the same clock, so every port gets a
# setup budget and a separate hold budget.

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay  -max $input_delay_max  -clock core_clock $data_inputs
set_input_delay  -min $input_delay_min  -clock core_clock $data_inputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]
