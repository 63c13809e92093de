# ============================================================================
# hold_repair.tcl : lift the buffer limit of hold repair
# ============================================================================

# Hold repair stops with an error once its buffers pass a fifth of the
# instance count. A unit with wide ports and little logic (the buffers unit)
# needs more than that to hold its macro inputs, so the flow's repair is
# wrapped to allow one buffer per instance. A unit may also name delay cells
# that the platform excludes by default (AGL_HOLD_CELLS).
rename repair_timing_helper flow_repair_timing_helper

proc repair_timing_helper {args} {
  if {[info exists ::env(AGL_HOLD_CELLS)]} {
    unset_dont_use [get_lib_cells $::env(AGL_HOLD_CELLS)]
  }
  flow_repair_timing_helper -max_buffer_percent 100 {*}$args
}
