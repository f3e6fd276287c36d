# =============================================================================
# config.mk : layout settings of the acquisition carrier NCO and mixer
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_acq_mix
export DESIGN_NICKNAME     = wb_acq_mix

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
