// =============================================================================
// wb_phase_if.sv : carrier table index per sample to the mixer
// =============================================================================
interface wb_phase_if;
  import wb_pkg::*;

  localparam int LUT_W = 3;

  logic                                tok_valid;
  logic [BLOCK_SAMPLES-1:0][LUT_W-1:0] phase;

  modport carrier(output tok_valid, output phase);
  modport mixer(input tok_valid, input phase);
endinterface
