# ============================================================================
# constraints.sdc : 384 MHz clock and port budgets for unit layout
# ============================================================================

# ASAP7 times in picoseconds
set clock_period     2604
set clock_port       clk_i

# A unit port faces another unit on the same clock, so each side gets half
# the cycle. The hold budget is the shortest launch delay the other side can
# have after its clock-to-output.
set input_delay_max  [expr {0.50 * $clock_period}]
set input_delay_min  [expr {0.05 * $clock_period}]
set output_delay_max [expr {0.50 * $clock_period}]
set output_delay_min [expr {0.05 * $clock_period}]

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# ============================================================================
# Port delays
# ============================================================================

set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]

set_input_delay  -max $input_delay_max  -clock core_clock $data_inputs
set_input_delay  -min $input_delay_min  -clock core_clock $data_inputs
set_output_delay -max $output_delay_max -clock core_clock [all_outputs]
set_output_delay -min $output_delay_min -clock core_clock [all_outputs]
