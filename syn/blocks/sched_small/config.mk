# =============================================================================
# config.mk : scheduler block at the small build's size
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_sched_block
export DESIGN_NICKNAME     = wb_sched_block_small

# At 40% the global router could not clear the overflow around the bank
# macros' read and write data buses.
export CORE_UTILIZATION    = 30
export PLACE_DENSITY       = 0.60

# Every violating endpoint is repaired, because the 65 start rate and 16 stop
# mask outputs miss together and the worst 5% would leave most of them.
export TNS_END_PERCENT     = 100

# A bank macro's write data input needs its own 50 ps of hold plus the
# margin, so the flop-to-flop margin of 60 ps put two to three buffers on
# each of them. The engine lost 12 ps of hold slack from the clock tree step
# to the routed netlist, which 30 ps covers.
export HOLD_SLACK_MARGIN   = 30
