// =============================================================================
// large32.f : file list, large build at 32 channels
// =============================================================================
rtl/cfg/wb_cfg_large32.sv
-f rtl/design.f
