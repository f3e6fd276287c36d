# =============================================================================
# config.mk : scheduler block at the small build's size
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_sched_block
export DESIGN_NICKNAME     = wb_sched_block_small

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60

# Every violating endpoint is repaired, because the 65 start rate and 16 stop
# mask outputs miss together and the worst 5% would leave most of them.
export TNS_END_PERCENT     = 100
