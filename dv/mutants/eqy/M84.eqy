# =============================================================================
# M84.eqy : ARM difference loaded in every idle cycle
# =============================================================================
# Both designs start from the state after one reset cycle. A register without
# reset starts unknown in the gold design, where an unknown output bit is not
# compared, and at any value in the gate design.
[gold]
read_slang -U SYNTHESIS -G NUM_CHANNELS=@NUM_CHANNELS@ -G NUM_BANDS=@NUM_BANDS@ --top wb_meas_eqy -f @GOLD_FILES@
prep -top wb_meas_eqy
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -U SYNTHESIS -G NUM_CHANNELS=@NUM_CHANNELS@ -G NUM_BANDS=@NUM_BANDS@ --top wb_meas_eqy -f @GATE_FILES@
prep -top wb_meas_eqy
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# Ports, registers and the record RAM are matched. The ARM difference
# registers and everything they feed up to a register differ between the
# designs in idle cycles, and the bus state is left out of the match so that
# the partitions that read them hold the state machine that orders the load
# before the BUS_ARM cycle.
[match wb_meas_eqy]
nodefault
gold-nomatch u_meas.arm_load,u_meas.arm_diff,u_meas.arm_near,u_meas.arm_behind
gold-nomatch u_meas.arm_high_zero,u_meas.arm_ok,u_meas.arm_far,u_meas.arm_accept
gold-nomatch u_meas.g_arm_diff*
gold-nomatch u_meas.bus_state_q
gold-match reg_*,head,ev_meas,meas_*,code_*,rec_*,active,overrun,pos,clk,rst_n
gold-match u_meas.*_q
gold-match u_meas.g_half*.u_rec_ram.rd_data,u_meas.g_half*.u_rec_ram.g_flops.mem
gold-match u_meas.wr_en,u_meas.wr_addr,u_meas.wr_data,u_meas.rd_en,u_meas.rd_addr

[collect wb_meas_eqy]
join *

[strategy sequential]
use sby
engine abc pdr
