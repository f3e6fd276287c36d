# =============================================================================
# config.mk : layout settings of the acquisition sequencer
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_acq_seq
export DESIGN_NICKNAME     = wb_acq_seq

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
