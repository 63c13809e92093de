# ============================================================================
# through_paths.tcl : input-to-output paths of a synthesized unit
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# A path from an input port to an output port has no time left under the
# half-cycle port budgets, so every such endpoint fails setup in the layout.
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set paths [find_timing_paths -from $data_inputs -to [all_outputs] -path_delay max \
  -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]

puts "port bits [llength [all_inputs]] in, [llength [all_outputs]] out"
puts "through paths [llength $paths]"
foreach path [lrange $paths 0 9] {
  puts [format "through %s -> %s" \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}
