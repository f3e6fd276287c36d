// =============================================================================
// small.f : file list, small build
// =============================================================================
rtl/cfg/wb_cfg_small.sv
-f rtl/design.f
