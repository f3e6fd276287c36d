# =============================================================================
# M84.f : sources of the M84 proof
# =============================================================================
rtl/pkg/wb_pkg.sv
rtl/pkg/wb_regs_pkg.sv
rtl/if/wb_reg_if.sv
rtl/if/wb_csr_if.sv
rtl/if/wb_meas_if.sv
rtl/common/wb_ram_1r1w.sv
rtl/common/wb_blk_diff.sv
rtl/meas/wb_meas.sv
dv/mutants/eqy/wb_meas_eqy.sv
