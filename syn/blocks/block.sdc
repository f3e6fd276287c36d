# =============================================================================
# block.sdc : core clock and boundary budget of a hardened block
# =============================================================================
# Times are in ps. The flow reads the period from the clk_period line.
set clk_period 1667

# A path between two blocks gets 733 ps inside the driving block, 200 ps of
# top-level wire and 734 ps inside the receiving block, so each port sees the
# other side's share as its external delay.
set wire_budget  200
set block_budget 733
set port_delay   [expr {$wire_budget + $block_budget}]
set hold_delay   50

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
set block_inputs [delete_from_list [all_inputs] [get_ports clk]]
set block_outputs [all_outputs]

set_input_delay  -clock clk -max $port_delay $block_inputs
set_input_delay  -clock clk -min $hold_delay $block_inputs
set_output_delay -clock clk -max $port_delay $block_outputs
set_output_delay -clock clk -min $hold_delay $block_outputs
