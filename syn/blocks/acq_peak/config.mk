# =============================================================================
# config.mk : layout settings of the acquisition peak search
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_acq_peak
export DESIGN_NICKNAME     = wb_acq_peak

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
