# =============================================================================
# config.mk : layout settings of the acquisition registers, fill and capture
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_acq_front_block
export DESIGN_NICKNAME     = wb_acq_front_block

# The four snapshot macros (20.3 by 166.6 um) take nine tenths of the area. At
# 40% the square core is about 190 um on a side, so a macro fits upright with
# its 2 um halo.
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
