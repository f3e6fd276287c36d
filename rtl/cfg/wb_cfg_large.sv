// =============================================================================
// wb_cfg_large.sv : build constants, large build
// =============================================================================
package wb_cfg_pkg;
  localparam int NUM_CHANNELS = 64;
  localparam int NUM_ARMS     = 6;
  localparam int NUM_BANDS    = 2;
  localparam int CODE_SLOTS   = 36;
endpackage
