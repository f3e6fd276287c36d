# =============================================================================
# config.mk : layout settings of one acquisition replica stream
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_acq_lead
export DESIGN_NICKNAME     = wb_acq_lead

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
