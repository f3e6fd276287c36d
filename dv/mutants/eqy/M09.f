# =============================================================================
# M09.f : sources of the M09 proof
# =============================================================================
rtl/pkg/wb_pkg.sv
rtl/pkg/wb_regs_pkg.sv
rtl/if/wb_reg_if.sv
rtl/if/wb_bank_word_if.sv
rtl/common/wb_blk_diff.sv
rtl/sched/wb_chan_regs.sv
dv/mutants/eqy/wb_chan_regs_eqy.sv
