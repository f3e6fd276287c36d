// =============================================================================
// wb_cfg_large32.sv : build constants, large build at 32 channels
// =============================================================================
package wb_cfg_pkg;
  localparam int NUM_CHANNELS = 32;
  localparam int NUM_ARMS     = 6;
  localparam int NUM_BANDS    = 2;
  localparam int CODE_SLOTS   = 36;
endpackage
