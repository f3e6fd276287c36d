# =============================================================================
# host.sdc : host block clock and port delays
# =============================================================================
# The AHB ports and the interrupts are ports of the chip, so they take the
# top's own delays in place of the block share.
source $::env(WB_ROOT)/syn/blocks/block.sdc
wb_chip_ports
