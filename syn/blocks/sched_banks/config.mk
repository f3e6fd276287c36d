# =============================================================================
# config.mk : scheduler state bank macros
# =============================================================================
include $(WB_ROOT)/syn/blocks/block.mk

export DESIGN_NAME         = wb_sched_banks_block
export DESIGN_NICKNAME     = wb_sched_banks_block

# The macros are kept 5 um apart, because at 30% the macro placer of the
# whole scheduler left a 3 um channel that the power grid could not fill.
export CORE_UTILIZATION    = 30
export PLACE_DENSITY       = 0.60
export MACRO_PLACE_HALO    = 5 5

# Hold of the write data
# Each of the 2,586 write data inputs runs from its port to a macro pin that
# needs 50 ps of hold, and its port is timed 50 ps after the clock at the
# least, so the clock tree step adds the 60 ps margin in two to four buffers
# on each. That is several times the block's own 1,845 cells, so the cap on
# inserted buffers is raised from the 40% of the other blocks.
export WB_MAX_BUFFER_PERCENT = 300
