// =============================================================================
// wb_mix_if.sv : mixed I and Q samples to the correlator
// =============================================================================
interface wb_mix_if;
  import wb_pkg::*;

  logic                     tok_valid;
  mix_t [BLOCK_SAMPLES-1:0] i;
  mix_t [BLOCK_SAMPLES-1:0] q;

  modport mixer(output tok_valid, output i, output q);
  modport corr(input tok_valid, input i, input q);
  modport monitor(input tok_valid, input i, input q);
endinterface
