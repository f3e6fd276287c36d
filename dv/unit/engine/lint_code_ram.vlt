`verilator_config
// The code RAM alone uses only part of the build and engine packages.
lint_off -rule UNUSEDPARAM -file "*rtl/cfg/*"
lint_off -rule UNUSEDPARAM -file "*rtl/engine/wb_engine_pkg.sv"
// The small build's RAM is shallower than the port address, so the top bits
// have no reader without the engine.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/wb_coderam_if.sv" -match "*addr*"
