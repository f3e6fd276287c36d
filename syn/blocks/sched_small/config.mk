# =============================================================================
# config.mk : scheduler block at the small build's size
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_sched_block
export DESIGN_NICKNAME     = wb_sched_block_small

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
