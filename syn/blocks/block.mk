# =============================================================================
# block.mk : layout settings shared by every hardened block
# =============================================================================
include $(WB_ROOT)/syn/config.mk

export SDC_FILE            = $(WB_ROOT)/syn/blocks/block.sdc

# The global router's incremental repair is skipped, because after a missed
# clock it can leave the detailed router stopped at DRT-9419.
export SKIP_INCREMENTAL_REPAIR = 1
