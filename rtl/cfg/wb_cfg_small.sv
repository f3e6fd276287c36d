// =============================================================================
// wb_cfg_small.sv : build constants, small build
// =============================================================================
// Each build has its own file for the one build package, so the file name
// cannot match the package name.
// verilator lint_off DECLFILENAME
package wb_cfg_pkg;
  localparam int NUM_CHANNELS = 16;
  localparam int NUM_ARMS = 3;
  localparam int NUM_BANDS = 1;
  localparam int CODE_SLOTS = 16;
endpackage
// verilator lint_on DECLFILENAME
