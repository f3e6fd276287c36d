// =============================================================================
// wb_marker_if.sv : code NCO markers of the block at issue
// =============================================================================
interface wb_marker_if;
  import wb_pkg::*;

  localparam int ADV_W = 2;
  localparam int WORD_BITS = 5;

  // chip advance and epoch of each sample, index 8 is the next block
  logic [  BLOCK_SAMPLES:0][ADV_W-1:0] adv;
  logic [  BLOCK_SAMPLES:1]            epoch;

  // BOC(1,1) phase of each sample
  logic [BLOCK_SAMPLES-1:0]            boc;

  // first chip of the block is L-1 or L-2, and its position in its code word
  logic                                chip_last;
  logic                                chip_second_last;
  logic [    WORD_BITS-1:0]            chip_lsb;

  // prompt epoch and dump decision
  logic                                pe_valid;
  logic [ SAMPLE_OFS_W-1:0]            pe_ofs;
  logic                                dump_track;
  logic                                dump_data;
  logic [        SEQ_W-1:0]            track_seq;
  logic [        SEQ_W-1:0]            data_seq;

  modport nco(
      output adv,
      output epoch,
      output boc,
      output chip_last,
      output chip_second_last,
      output chip_lsb,
      output pe_valid,
      output pe_ofs,
      output dump_track,
      output dump_data,
      output track_seq,
      output data_seq
  );
  modport gen(
      input adv,
      input epoch,
      input boc,
      input chip_last,
      input chip_second_last,
      input chip_lsb,
      input pe_valid,
      input pe_ofs,
      input dump_track,
      input dump_data,
      input track_seq,
      input data_seq
  );
endinterface
