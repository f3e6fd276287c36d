// =============================================================================
// wb_cfg_large.sv : build constants, large build
// =============================================================================
// Each build has its own file for the one build package, so the file name
// cannot match the package name.
// verilator lint_off DECLFILENAME
package wb_cfg_pkg;
  localparam int NUM_CHANNELS = 64;
  localparam int NUM_ARMS = 6;
  localparam int NUM_BANDS = 2;
  localparam int CODE_SLOTS = 36;
endpackage
// verilator lint_on DECLFILENAME
