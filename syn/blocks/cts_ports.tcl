# =============================================================================
# cts_ports.tcl : port delays from the block's own clock tree
# =============================================================================
# Read by the flow before the clock tree step. The step runs its timing
# repair once the tree is built and placed; before that repair the port
# delays are set again from the tree's mean insertion delay, so the repair
# and every later step see ports timed as the top will time them.
source $::env(WB_ROOT)/syn/blocks/block_ports.tcl

rename repair_timing_helper wb_flow_repair_timing_helper
proc repair_timing_helper {args} {
  set_propagated_clock [all_clocks]
  set insertion [wb_clock_insertion]
  puts "wb: block clock insertion $insertion ps, port delays set from it"
  wb_block_ports $insertion
  uplevel 1 [list wb_flow_repair_timing_helper {*}$args]
}
