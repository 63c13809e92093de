# ============================================================================
# report.tcl : routed-unit figures for the layout check
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set_propagated_clock [all_clocks]

# Extracted parasitics where the flow wrote them, else global-route estimates
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
  puts "parasitics spef"
} else {
  estimate_parasitics -global_routing
  puts "parasitics global_route"
}

# ============================================================================
# Cells and routing
# ============================================================================

set block [ord::get_db_block]

set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] == "CORE_WELLTAP" || [string match "TAPCELL*" [$master getName]]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}
puts "cells $cells"
puts "macros $macros"

# A signal net with two or more pins and no wire is unrouted
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] == "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts "unrouted net [$net getName]"
    }
  }
}
puts "signal nets $signal_nets"
puts "unrouted nets $unrouted"

# ============================================================================
# Timing per corner
# ============================================================================
# One path per endpoint, so the negative slacks sum to the total.

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner \
      -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts "timing $corner $check no paths"
      continue
    }
    set worst [get_property [lindex $paths 0] slack]
    set total 0.0
    set failing 0
    foreach path $paths {
      set slack [get_property $path slack]
      if {$slack < 0} {
        set total [expr {$total + $slack}]
        incr failing
      }
    }
    puts [format "timing %s %s wns %.1f tns %.1f failing %d endpoints %d" \
      $corner $check $worst $total $failing [llength $paths]]
  }
}

foreach corner $::env(CORNERS) {
  puts "== worst setup path, corner $corner"
  report_checks -path_delay max -scenes $corner -fields {fanout cap slew} -digits 1
  puts "== worst hold path, corner $corner"
  report_checks -path_delay min -scenes $corner -fields {fanout cap slew} -digits 1
}
