# =============================================================================
# config.mk : layout settings of the host block
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_host_block
export DESIGN_NICKNAME     = wb_host_block

export SDC_FILE            = $(WB_ROOT)/syn/blocks/host/host.sdc
# the flow looks for the period in SDC_FILE, which takes it from block.sdc
export ABC_CLOCK_PERIOD_IN_PS := $(shell sed -n 's/^set clk_period //p' \
                                   $(WB_ROOT)/syn/blocks/block.sdc)

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
