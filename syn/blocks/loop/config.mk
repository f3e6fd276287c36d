# =============================================================================
# config.mk : layout settings of the loop assist block
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_loop_block
export DESIGN_NICKNAME     = wb_loop_block

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
