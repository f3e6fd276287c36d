# =============================================================================
# block.sdc : core clock and boundary budget of a hardened block
# =============================================================================
# Times are in ps. The flow reads the period from the clk_period line.
set clk_period 1667

create_clock -name clk -period $clk_period [get_ports clk]

# Before the clock tree every flop is clocked at 0, so the ports are timed
# from the clock port. From the clock tree step on, syn/blocks/cts_ports.tcl
# times them from the clock pin of one of the block's own flops.
source $::env(WB_ROOT)/syn/blocks/block_ports.tcl
wb_block_ports
