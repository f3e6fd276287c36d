// =============================================================================
// wb_final_if.sv : final channel state of a visit for write-back
// =============================================================================
interface wb_final_if #(
    parameter int NUM_ARMS = 6
);
  import wb_pkg::*;

  localparam int ACC_ROW_W = NUM_ARMS * 2 * ACC_W;

  // issue control, valid with end_now
  logic                     end_now;
  logic [         CH_W-1:0] ch;
  logic [  VISIT_CNT_W-1:0] nblk;
  logic                     stopped;
  logic                     track_dump;
  logic [    BLK_IDX_W-1:0] dump_blk;
  logic [    BLK_IDX_W-1:0] blk_pos;

  // code NCO and epochs, valid with end_now
  logic [       FRAC_W-1:0] code_frac;
  logic [       CHIP_W-1:0] code_chip;
  logic                     epoch_next;
  logic [    DLINE_LEN-1:0] dline_epoch;
  logic [   PRIM_CNT_W-1:0] prim_cnt;
  logic [      INTEG_W-1:0] track_cnt;
  logic [      INTEG_W-1:0] data_cnt;
  logic [        SEQ_W-1:0] track_seq;
  logic [        SEQ_W-1:0] data_seq;

  // code generator, valid with end_now
  logic [       LFSR_W-1:0] lfsr_a;
  logic [       LFSR_W-1:0] lfsr_b;
  logic [       LFSR_W-1:0] lfsr_b2;
  logic [       LFSR_W-1:0] cnt_a;
  logic [       LFSR_W-1:0] cnt_b;
  logic [    SEC_IDX_W-1:0] sec_idx;
  logic [2*CODE_WORD_W-1:0] buf_track;
  logic [2*CODE_WORD_W-1:0] buf_data;
  logic                     buf_valid;

  // measurement code part, valid with end_now
  logic                     meas_code_valid;
  logic [       CHIP_W-1:0] meas_chip;
  logic [       FRAC_W-1:0] meas_frac;
  logic [    SEC_IDX_W-1:0] meas_sec_idx;

  // carrier, phase two cycles after end_now, cycle count held until the next
  // visit's token
  logic [      PHASE_W-1:0] carr_phase;
  logic [      CYCLE_W-1:0] carr_cycles;

  // later stages, held until the next visit's token reaches them
  logic [    DLINE_LEN-1:0] dline_track;
  logic [    DLINE_LEN-1:0] dline_data;
  logic [    ACC_ROW_W-1:0] acc;

  modport ctrl(
      output end_now,
      output ch,
      output nblk,
      output stopped,
      output track_dump,
      output dump_blk,
      output blk_pos
  );
  modport nco(
      output code_frac,
      output code_chip,
      output epoch_next,
      output dline_epoch,
      output prim_cnt,
      output track_cnt,
      output data_cnt,
      output track_seq,
      output data_seq
  );
  modport gen(
      output lfsr_a,
      output lfsr_b,
      output lfsr_b2,
      output cnt_a,
      output cnt_b,
      output sec_idx,
      output buf_track,
      output buf_data,
      output buf_valid
  );
  modport carrier(output carr_phase, output carr_cycles);
  modport latch(output meas_code_valid, output meas_chip, output meas_frac, output meas_sec_idx);
  modport corr(output dline_track, output dline_data);
  modport accum(output acc);
  modport collect(
      input end_now,
      input ch,
      input nblk,
      input stopped,
      input track_dump,
      input dump_blk,
      input blk_pos,
      input code_frac,
      input code_chip,
      input epoch_next,
      input dline_epoch,
      input prim_cnt,
      input track_cnt,
      input data_cnt,
      input track_seq,
      input data_seq,
      input lfsr_a,
      input lfsr_b,
      input lfsr_b2,
      input cnt_a,
      input cnt_b,
      input sec_idx,
      input buf_track,
      input buf_data,
      input buf_valid,
      input meas_code_valid,
      input meas_chip,
      input meas_frac,
      input meas_sec_idx,
      input carr_phase,
      input carr_cycles,
      input dline_track,
      input dline_data,
      input acc
  );
endinterface
