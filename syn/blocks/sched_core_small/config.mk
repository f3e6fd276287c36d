# =============================================================================
# config.mk : scheduler without its bank macros, small build's size
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_sched_core_block
export DESIGN_NICKNAME     = wb_sched_core_block_small

# The bank ports add 5,300 pins to the core's edge, about 6,000 in all, so
# the core is kept larger than the 40% of the other blocks. At 35% the pin
# placer found 5,220 positions for 6,006 pins.
export CORE_UTILIZATION    = 26
export PLACE_DENSITY       = 0.60
