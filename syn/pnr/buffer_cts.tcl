# ============================================================================
# buffer_cts.tcl : buffers unit clock tree with two sinks per buffer
# ============================================================================

source $::env(AGL_ROOT)/syn/pnr/hold_repair.tcl

# Clock-tree synthesis takes its sinks per buffer from the design's fanout
# limit. At its default of 15 it drove up to 12 macro clock pins from one
# buffer over long wires. The limit is set to 2 for the tree alone and then
# raised past every data net, because the tool has no command to remove it
# and a limit of 2 on data nets costs about 2,000 buffers.
rename clock_tree_synthesis flow_clock_tree_synthesis

proc clock_tree_synthesis {args} {
  set clock_fanout 2
  set data_fanout  100000

  set_max_fanout $clock_fanout [current_design]
  flow_clock_tree_synthesis {*}$args
  set_max_fanout $data_fanout [current_design]
}
