# ============================================================================
# report.tcl : pre-placement area and slow-corner timing per unit
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set units {u_rst_sync u_front u_order u_snoop u_read u_fabric g_merge.u_merge u_buffer u_csr}

# ============================================================================
# Endpoints
# ============================================================================
# Only D pins of flops and macro inputs are timed, because the reset net is
# not buffered before placement and its recovery checks say nothing yet. For
# the same reason paths from the reset synchronizer, whose output also gates
# the port readies, are left to placement.

set_false_path -from [get_cells u_rst_sync*]

set macro_pins {}
foreach inst [get_cells -quiet -filter "ref_name =~ fakeregfile*" *] {
  foreach pin [get_pins -of_objects $inst -filter "direction == input"] {
    if {![string match "*clk" [get_property $pin lib_pin_name]]} {
      lappend macro_pins $pin
    }
  }
}
set flop_pins {}
foreach pin [all_registers -data_pins] {
  if {[get_property $pin lib_pin_name] == "D"} {
    lappend flop_pins $pin
  }
}
set data_pins [concat $flop_pins $macro_pins]

proc unit_pins {pins prefix} {
  set selected {}
  foreach pin $pins {
    if {[string match "${prefix}.*" [get_full_name $pin]]} {
      lappend selected $pin
    }
  }
  return $selected
}

# ============================================================================
# Area
# ============================================================================

puts "== cells"
puts "instances [llength [get_cells *]]"
puts "macros    [llength [get_cells -quiet -filter "ref_name =~ fakeregfile*" *]]"
report_design_area
report_cell_usage

# ============================================================================
# Timing
# ============================================================================

puts "== worst setup endpoints, corner WC, data pins"
report_checks -path_delay max -corner WC -to $data_pins -group_path_count 20 \
  -format end -digits 1

puts "== worst setup path, corner WC, data pins"
report_checks -path_delay max -corner WC -to $data_pins -fields {fanout cap slew} -digits 1

puts "== worst output path, corner WC"
report_checks -path_delay max -corner WC -to [all_outputs] -digits 1

puts "== worst setup slack per unit, corner WC"
foreach unit $units {
  set pins [unit_pins $data_pins $unit]
  if {[llength $pins] == 0} {
    puts [format "%-18s no endpoints" $unit]
    continue
  }
  set path [lindex [find_timing_paths -path_delay max -corner WC -to $pins] 0]
  if {$path == ""} {
    puts [format "%-18s endpoints %6d  no constrained path" $unit [llength $pins]]
    continue
  }
  puts [format "%-18s endpoints %6d  slack %8.1f ps  %s" $unit [llength $pins] \
    [get_property $path slack] [get_full_name [get_property $path endpoint]]]
}

foreach unit $units {
  set pins [unit_pins $data_pins $unit]
  if {[llength $pins] == 0} {
    continue
  }
  puts "== worst path ending in $unit"
  report_checks -path_delay max -corner WC -to $pins -digits 1
}

puts "== totals, corner WC, data pins"
set worst [lindex [find_timing_paths -path_delay max -corner WC -to $data_pins] 0]
puts "worst slack [get_property $worst slack] ps"
report_tns -digits 1
