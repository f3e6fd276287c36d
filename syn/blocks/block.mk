# =============================================================================
# block.mk : layout settings shared by every hardened block
# =============================================================================
include $(WB_ROOT)/syn/config.mk

export SDC_FILE            = $(WB_ROOT)/syn/blocks/block.sdc

# Timing repair
# The floorplan only removes the synthesis buffers, and later repairs work on
# the worst 5% of violating endpoints, because a boundary path that misses its
# budget otherwise keeps the repair loops running for hours.
export REMOVE_ABC_BUFFERS  = 1
export TNS_END_PERCENT     = 5
export SKIP_LAST_GASP      = 1

# The global router's incremental repair is skipped, because after a missed
# clock it can leave the detailed router stopped at DRT-9419.
export SKIP_INCREMENTAL_REPAIR = 1

# Port delays follow the block's own clock tree from the clock tree step on.
export PRE_CTS_TCL         = $(WB_ROOT)/syn/blocks/cts_ports.tcl

# Margins that cover the change from placement to routed parasitics, since
# the global router's repair is skipped. The routed engine lost 58 ps of hold
# slack from the clock tree step to the end.
export SETUP_SLACK_MARGIN  = 20
export HOLD_SLACK_MARGIN   = 60
export WB_MAX_BUFFER_PERCENT = 40
