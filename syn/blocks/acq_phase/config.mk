# =============================================================================
# config.mk : layout settings of the acquisition code phase steps
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_acq_phase
export DESIGN_NICKNAME     = wb_acq_phase

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
