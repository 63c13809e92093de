# ============================================================================
# constraints.sdc : 384 MHz clock and port delays of a block
# ============================================================================

# ASAP7 times in picoseconds
set clock_period     2604
set input_delay_max  [expr {0.40 * $clock_period}]
set output_delay_max [expr {0.40 * $clock_period}]
set hold_arrival     100
set hold_uncertainty 20

create_clock -name core_clock -period $clock_period [get_ports clk_i]

# ============================================================================
# Port delays
# ============================================================================
# The AXI, APB and fabric peers sit on the same clock and are held to the
# hold budget of the unit layout. A peer input is credited with a change no
# earlier than hold_arrival after the edge, and every output must guarantee
# the same through a negative minimum output delay.

set_clock_uncertainty -hold $hold_uncertainty [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay  -max $input_delay_max        -clock core_clock $data_inputs
set_input_delay  -min $hold_arrival           -clock core_clock $data_inputs
set_output_delay -max $output_delay_max       -clock core_clock [all_outputs]
set_output_delay -min [expr {-$hold_arrival}] -clock core_clock [all_outputs]
