# =============================================================================
# config.mk : layout settings of the correlator engine block
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_engine_block
export DESIGN_NICKNAME     = wb_engine_block

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
