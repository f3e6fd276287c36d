# =============================================================================
# config.mk : layout settings of the code RAM block
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_code_ram_block
export DESIGN_NICKNAME     = wb_code_ram_block

# The code RAM macro is 166.6 um tall, more than the side of a square core
# at this utilization, so the core is made taller than wide.
export CORE_UTILIZATION    = 40
export CORE_ASPECT_RATIO   = 1.5
export PLACE_DENSITY       = 0.60
