# ============================================================================
# through_paths.tcl : input-to-output paths of a synthesized unit
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# One line per input and output bus joined without a register, with the
# worst slack under the unit's port budgets
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set outputs [all_outputs]
set worst [dict create]
foreach port $data_inputs {
  set from [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
  foreach path [find_timing_paths -from $port -to $outputs -path_delay max \
                  -group_path_count 100000 -endpoint_path_count 1] {
    set to [regsub {\[[0-9]+\]$} [get_full_name [get_property $path endpoint]] {}]
    set slack [get_property $path slack]
    set key "$from -> $to"
    if {![dict exists $worst $key] || $slack < [dict get $worst $key]} {
      dict set worst $key $slack
    }
  }
}

puts "port bits [llength $data_inputs] in, [llength $outputs] out"
puts "through pairs [dict size $worst]"
foreach key [lsort [dict keys $worst]] {
  puts [format "through %s slack %.1f" $key [dict get $worst $key]]
}
report_worst_slack -max
