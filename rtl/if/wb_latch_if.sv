// =============================================================================
// wb_latch_if.sv : measurement taps of the engine units
// =============================================================================
interface wb_latch_if;
  import wb_pkg::*;

  // visit constants, valid with setup.load
  logic [SAMPLE_OFS_W-1:0] set_code_ofs;
  logic [SAMPLE_OFS_W-1:0] set_sample;

  // leading code phase at the code offset of the block at issue
  logic [      CHIP_W-1:0] cand_chip;
  logic [      FRAC_W-1:0] cand_frac;
  logic [   SEC_IDX_W-1:0] cand_sec_idx;

  // prompt epochs up to and including the sample of m, block at issue
  logic [  PRIM_CNT_W-1:0] cand_prim_cnt;

  // carrier at the sample of m, one stage behind issue
  logic [     PHASE_W-1:0] b1_phase;
  logic [     CYCLE_W-1:0] b1_cycles;

  modport latch(
      output set_code_ofs,
      output set_sample,
      input cand_chip,
      input cand_frac,
      input cand_sec_idx,
      input cand_prim_cnt,
      input b1_phase,
      input b1_cycles
  );
  modport nco(
      input set_code_ofs,
      input set_sample,
      output cand_chip,
      output cand_frac,
      output cand_prim_cnt
  );
  modport gen(input set_code_ofs, output cand_sec_idx);
  modport carrier(input set_sample, output b1_phase, output b1_cycles);
endinterface
