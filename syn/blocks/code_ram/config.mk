# =============================================================================
# config.mk : layout settings of the code RAM block
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_code_ram_block
export DESIGN_NICKNAME     = wb_code_ram_block

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.60
