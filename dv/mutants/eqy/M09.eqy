# =============================================================================
# M09.eqy : enable read step needed by default
# =============================================================================
# Both designs start from the state after one reset cycle. A register without
# reset starts unknown in the gold design, where an unknown output bit is not
# compared, and at any value in the gate design.
[gold]
read_slang -U SYNTHESIS -G NUM_CHANNELS=@NUM_CHANNELS@ -G NUM_ARMS=@NUM_ARMS@ -G NUM_BANDS=@NUM_BANDS@ -G CODE_SLOTS=@CODE_SLOTS@ --top wb_chan_regs_eqy -f @GOLD_FILES@
prep -top wb_chan_regs_eqy
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -U SYNTHESIS -G NUM_CHANNELS=@NUM_CHANNELS@ -G NUM_ARMS=@NUM_ARMS@ -G NUM_BANDS=@NUM_BANDS@ -G CODE_SLOTS=@CODE_SLOTS@ --top wb_chan_regs_eqy -f @GATE_FILES@
prep -top wb_chan_regs_eqy
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# Ports and registers are matched, so the request state and the step count
# are free in every partition. The default of step_needed applies only at a
# step count of EN_STEPS, the largest value of its register in both builds,
# and there REG_EN_READ does not read it.
[match wb_chan_regs_eqy]
nodefault
gold-nomatch u_regs.step_needed
gold-match reg_*,bank_*,head,own,stopping,meas_pending,commit,waiting,cause,band
gold-match enable_*,disable_*,commit_*,hold_*,clk,rst_n
gold-match u_regs.*_q,u_regs.head_q*

[collect wb_chan_regs_eqy]
join *

[strategy sequential]
use sby
engine abc pdr
