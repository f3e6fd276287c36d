# =============================================================================
# cts_ports.tcl : port delays from the block's own clock tree
# =============================================================================
# Read by the flow before the clock tree step. The step runs its timing
# repair once the tree is built and placed; before that repair the port
# delays are given again from a flop clock pin with the tree's mean
# insertion delay, so the repair and every later step time the ports as the
# top will.
source $::env(WB_ROOT)/syn/blocks/block_ports.tcl

rename repair_timing_helper wb_flow_repair_timing_helper
proc repair_timing_helper {args} {
  set_propagated_clock [all_clocks]
  lassign [wb_clock_insertion] mean reference
  puts "wb: mean clock insertion $mean ps, ports timed from [get_full_name $reference]"
  wb_block_ports $reference
  wb_chip_ports
  # Hold repair of a block with many flop-to-flop and flop-to-macro paths
  # needs more buffers than the repair's default cap of 20% of the cells.
  uplevel 1 [list wb_flow_repair_timing_helper {*}$args \
    -max_buffer_percent $::env(WB_MAX_BUFFER_PERCENT)]
}
