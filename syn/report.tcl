# ============================================================================
# report.tcl : pre-placement area and slow-corner timing per unit
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Unit instances, named by synth.sh
set units $::env(AGL_SYN_UNITS)

# ============================================================================
# Endpoints
# ============================================================================
# Only D pins of flops and macro inputs are timed, because the reset net is
# not buffered before placement and its recovery checks say nothing yet. The
# synchronized reset drives only asynchronous reset pins, so no exception is
# needed for it.

set macro_pins {}
foreach inst [get_cells -hierarchical -quiet -filter "ref_name =~ fakeregfile*" *] {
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
# A block built with register-file macros must show their pins
set need_macros [expr {[info exists ::env(AGL_SYN_MACROS)] && $::env(AGL_SYN_MACROS)}]
if {[llength $flop_pins] == 0 || ($need_macros && [llength $macro_pins] == 0)} {
  error "report: no flop D pins or no macro inputs found"
}

# Hierarchy levels are joined by '/' where a unit was kept and by '.' where
# it was flattened, and generate scopes may come back escaped
proc plain_name {name} {
  return [string map {"\\" ""} $name]
}

proc unit_of {name units} {
  set name [plain_name $name]
  foreach unit $units {
    if {[string match "${unit}/*" $name] || [string match "${unit}.*" $name]} {
      return $unit
    }
  }
  return top
}

# ============================================================================
# Cells, area and flops per unit
# ============================================================================

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

set register_masters [dict create]
foreach cell [all_registers -cells -edge_triggered] {
  dict set register_masters [get_property $cell ref_name] 1
}

foreach group [concat $units top] {
  dict set cells $group 0
  dict set area $group 0.0
  dict set flops $group 0
  dict set macros $group 0
}
foreach inst [$block getInsts] {
  set group [unit_of [$inst getName] $units]
  set master [$inst getMaster]
  set master_name [$master getName]
  dict incr cells $group
  dict set area $group [expr {[dict get $area $group] + \
    double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[string match "fakeregfile*" $master_name]} {
    dict incr macros $group
  } elseif {[dict exists $register_masters $master_name]} {
    dict incr flops $group
  }
}

# ============================================================================
# Output drivers
# ============================================================================
# Every output must leave a flop, so the cell driving each output bit is
# looked up, through buffers and inverters (the platform's flops have only an
# inverted output), and listed when it is neither a register nor a tie cell

set gated_outputs {}
foreach port [get_ports -quiet [all_outputs]] {
  set net [get_nets -quiet [get_full_name $port]]
  set source ""
  for {set step 0} {$step < 8 && $net != ""} {incr step} {
    set driver [get_pins -quiet -of_objects $net -filter "direction == output"]
    if {[llength $driver] != 1} {
      break
    }
    set cell [get_cells -of_objects $driver]
    set ref [get_property $cell ref_name]
    if {[dict exists $register_masters $ref] || [string match "fakeregfile*" $ref]} {
      set source register
      break
    }
    if {[string match "TIE*" $ref]} {
      set source register
      break
    }
    if {![string match "BUF*" $ref] && ![string match "HB*" $ref] && \
        ![string match "INV*" $ref]} {
      set source $ref
      break
    }
    set net [get_nets -quiet -of_objects \
      [get_pins -of_objects $cell -filter "direction == input"]]
  }
  if {$source != "register"} {
    lappend gated_outputs "[get_full_name $port] ($source)"
  }
}

puts "== outputs not driven by a flop"
foreach name $gated_outputs {
  puts "  $name"
}
puts "gated outputs [llength $gated_outputs]"

puts "== design area"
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

foreach group [concat $units top] {
  dict set pins $group {}
}
foreach pin $data_pins {
  dict lappend pins [unit_of [get_full_name $pin] $units] $pin
}

foreach group [concat $units top] {
  set unit_pins [dict get $pins $group]
  dict set slack $group "none"
  dict set endpoint $group "-"
  if {[llength $unit_pins] == 0} {
    continue
  }
  set path [lindex [find_timing_paths -path_delay max -corner WC -to $unit_pins] 0]
  if {$path == ""} {
    continue
  }
  dict set slack $group [format "%.1f" [get_property $path slack]]
  dict set endpoint $group [get_full_name [get_property $path endpoint]]
  puts "== worst path ending in $group"
  report_checks -path_delay max -corner WC -to $unit_pins -digits 1
}

# ============================================================================
# Summary
# ============================================================================
# The design row covers every cell, the top row only the glue outside the
# units. A unit without a timed endpoint prints "none", which synth.sh
# rejects.

set worst [lindex [find_timing_paths -path_delay max -corner WC -to $data_pins] 0]
if {$worst == ""} {
  error "report: no constrained path to any data pin"
}

puts "== summary, corner WC, data pins"
puts [format "%-16s %9s %12s %8s %6s %9s %10s  %s" unit cells area_um2 flops macros \
  endpoints slack_ps worst_endpoint]
set total_cells 0
set total_area 0.0
set total_flops 0
set total_macros 0
foreach group [concat $units top] {
  puts [format "%-16s %9d %12.1f %8d %6d %9d %10s  %s" $group [dict get $cells $group] \
    [dict get $area $group] [dict get $flops $group] [dict get $macros $group] \
    [llength [dict get $pins $group]] [dict get $slack $group] [dict get $endpoint $group]]
  incr total_cells [dict get $cells $group]
  set total_area [expr {$total_area + [dict get $area $group]}]
  incr total_flops [dict get $flops $group]
  incr total_macros [dict get $macros $group]
}
puts [format "%-16s %9d %12.1f %8d %6d %9d %10.1f  %s" design $total_cells $total_area \
  $total_flops $total_macros [llength $data_pins] [get_property $worst slack] \
  [get_full_name [get_property $worst endpoint]]]
set failing [find_timing_paths -path_delay max -corner WC -to $data_pins -slack_max 0 \
  -group_path_count 1000000 -endpoint_path_count 1]
puts "failing data endpoints [llength $failing]"
puts "== end of report"
