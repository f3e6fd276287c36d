# =============================================================================
# config.mk : layout settings of the acquisition unit block
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_acq_block
export DESIGN_NICKNAME     = wb_acq_block

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
