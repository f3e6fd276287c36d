# =============================================================================
# config.mk : layout settings of the acquisition correlators
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_acq_corr
export DESIGN_NICKNAME     = wb_acq_corr

export CORE_UTILIZATION    = 45
export PLACE_DENSITY       = 0.60
