// =============================================================================
// large.f : file list, large build
// =============================================================================
rtl/cfg/wb_cfg_large.sv
-f rtl/design.f
