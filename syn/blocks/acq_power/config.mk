# =============================================================================
# config.mk : layout settings of the acquisition power sums
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_acq_power
export DESIGN_NICKNAME     = wb_acq_power

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
