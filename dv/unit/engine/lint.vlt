`verilator_config
// The build constant packages are named after the build, not the file.
lint_off -rule DECLFILENAME -file "*rtl/cfg/*"
// The engine trusts the scheduler's grant and never reads the ring heads.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wb_ring_rd_if.sv" -match "*head*"
// The scheduler status of the measurement interface has no reader in the engine.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wb_meas_if.sv" -match "*active*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wb_meas_if.sv" -match "*overrun*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wb_meas_if.sv" -match "*pos*"
