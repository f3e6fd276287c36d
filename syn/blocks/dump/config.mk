# =============================================================================
# config.mk : layout settings of the dump and results block
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_dump_block
export DESIGN_NICKNAME     = wb_dump_block

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
