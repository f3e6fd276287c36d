// =============================================================================
// wb_meas_if.sv : measurement unit, engine and scheduler status
// =============================================================================
interface wb_meas_if #(
    parameter int NUM_CHANNELS = 64
);
  import wb_pkg::*;

  // measurement index and armed channels, measurement unit to engine
  logic [   BLK_IDX_W-1:0]            blk;
  logic [SAMPLE_OFS_W-1:0]            sample;
  logic [NUM_CHANNELS-1:0]            pending;

  // code part latched at m - d_P, engine to measurement unit; the latch event
  // and the code flag of a record are read by the checkers only
  // verilator lint_off UNUSEDSIGNAL
  logic                               code_valid;
  logic [        CH_W-1:0]            code_ch;
  logic                               rec_code_valid;
  // verilator lint_on UNUSEDSIGNAL

  // record at m, engine to measurement unit, never back-pressured
  logic                               rec_valid;
  logic [        CH_W-1:0]            rec_ch;
  logic [      CHIP_W-1:0]            rec_chip;
  logic [      FRAC_W-1:0]            rec_frac;
  logic [   SEC_IDX_W-1:0]            rec_sec_idx;
  logic [  PRIM_CNT_W-1:0]            rec_prim_cnt;
  logic [     CYCLE_W-1:0]            rec_cycles;
  logic [     PHASE_W-1:0]            rec_phase;

  // channel status, scheduler to measurement unit, and the armed channels back
  logic [NUM_CHANNELS-1:0]            active;
  logic [NUM_CHANNELS-1:0]            overrun;
  logic [NUM_CHANNELS-1:0][POS_W-1:0] pos;

  modport meas(
      output blk,
      output sample,
      output pending,
      input code_valid,
      input code_ch,
      input rec_valid,
      input rec_ch,
      input rec_code_valid,
      input rec_chip,
      input rec_frac,
      input rec_sec_idx,
      input rec_prim_cnt,
      input rec_cycles,
      input rec_phase,
      input active,
      input overrun,
      input pos
  );

  modport engine(
      input blk,
      input sample,
      input pending,
      output code_valid,
      output code_ch,
      output rec_valid,
      output rec_ch,
      output rec_code_valid,
      output rec_chip,
      output rec_frac,
      output rec_sec_idx,
      output rec_prim_cnt,
      output rec_cycles,
      output rec_phase
  );

  modport sched(input pending, output active, output overrun, output pos);

  modport monitor(
      input blk,
      input sample,
      input pending,
      input code_valid,
      input code_ch,
      input rec_valid,
      input rec_ch,
      input rec_code_valid,
      input rec_chip,
      input rec_frac,
      input rec_sec_idx,
      input rec_prim_cnt,
      input rec_cycles,
      input rec_phase,
      input active,
      input overrun,
      input pos
  );
endinterface
