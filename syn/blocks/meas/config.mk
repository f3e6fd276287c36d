# =============================================================================
# config.mk : layout settings of the measurement block
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_meas_block
export DESIGN_NICKNAME     = wb_meas_block

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
