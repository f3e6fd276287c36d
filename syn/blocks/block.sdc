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

# Port delays are given from the clock at the flops of the neighbouring block,
# which the top balances to the same insertion delay as this block's own tree.
# Without it every input held in a register file failed hold by the tree's
# full insertion delay.
set clock_insertion 300

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
set block_inputs [delete_from_list [all_inputs] [get_ports clk]]
set block_outputs [all_outputs]

set_input_delay  -clock clk -max [expr {$port_delay + $clock_insertion}] $block_inputs
set_input_delay  -clock clk -min [expr {$hold_delay + $clock_insertion}] $block_inputs
set_output_delay -clock clk -max [expr {$port_delay - $clock_insertion}] $block_outputs
set_output_delay -clock clk -min [expr {$hold_delay - $clock_insertion}] $block_outputs

# -----------------------------------------------------------------------------
# Agreed budgets
# -----------------------------------------------------------------------------
# A port whose far side is known gets that side's delay in place of the
# 933 ps share (layout document, section 3). The stop mask leaves the
# scheduler straight from its stopping register: 100 ps clock to output and
# 200 ps of wire.
set reg_driven_inputs [get_ports -quiet {visit_stop_mask[*]}]
if {[llength $reg_driven_inputs] > 0} {
  set_input_delay -clock clk -max [expr {300 + $clock_insertion}] $reg_driven_inputs
}

# The sample ring read and the code RAM port reach a RAM macro through the
# top's select logic: 200 ps of wire, 150 ps of select and 50 ps of macro setup.
set macro_outputs [get_ports -quiet {ring_rd_en ring_rd_band ring_rd_addr[*] code_req code_we code_addr[*] code_wdata[*]}]
if {[llength $macro_outputs] > 0} {
  set_output_delay -clock clk -max [expr {400 - $clock_insertion}] $macro_outputs
}
