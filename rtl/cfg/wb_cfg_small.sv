// =============================================================================
// wb_cfg_small.sv : build constants, small build
// =============================================================================
package wb_cfg_pkg;
  localparam int NUM_CHANNELS = 16;
  localparam int NUM_ARMS     = 3;
  localparam int NUM_BANDS    = 1;
  localparam int CODE_SLOTS   = 16;
endpackage
