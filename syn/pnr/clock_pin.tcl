# ============================================================================
# clock_pin.tcl : clock pin fixed alone at the lower edge
# ============================================================================

# The snoop unit's router left M5 spacing faults between a clock pin and bus
# pins one track beside it, and the buffers unit needs a short clock tree to
# its macros. The clock pin is fixed at the middle of the lower edge and the
# edge is kept clear of other pins for a few microns on either side.
set clock_pin_layer  M5
set clock_pin_clear  2.0

set block       [ord::get_db_block]
set die         [$block getDieArea]
set die_left    [ord::dbu_to_microns [$die xMin]]
set die_right   [ord::dbu_to_microns [$die xMax]]
set die_bottom  [ord::dbu_to_microns [$die yMin]]
set clock_x     [expr {($die_left + $die_right) / 2.0}]

place_pin -pin_name clk_i -layer $clock_pin_layer -location [list $clock_x $die_bottom] -force_to_die_boundary

exclude_io_pin_region -region bottom:[expr {$clock_x - $clock_pin_clear}]-[expr {$clock_x + $clock_pin_clear}]
