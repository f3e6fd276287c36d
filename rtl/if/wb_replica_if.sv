// =============================================================================
// wb_replica_if.sv : leading replica and epoch split to the correlator
// =============================================================================
interface wb_replica_if;
  import wb_pkg::*;

  localparam int TAG_W = 2;

  // token
  logic                     tok_valid;
  logic                     tok_block;
  logic                     tok_first;
  logic [        TAG_W-1:0] tok_tag;
  logic [         CH_W-1:0] tok_ch;
  logic [    BLK_IDX_W-1:0] tok_blk;

  // leading replica, tracking and data components, sample i in bit i
  logic [BLOCK_SAMPLES-1:0] track;
  logic [BLOCK_SAMPLES-1:0] data;

  // prompt epoch and dump decision
  logic                     pe_valid;
  logic [ SAMPLE_OFS_W-1:0] pe_ofs;
  logic                     dump_track;
  logic                     dump_data;
  logic [        SEQ_W-1:0] track_seq;
  logic [        SEQ_W-1:0] data_seq;

  modport gen(
      output tok_valid,
      output tok_block,
      output tok_first,
      output tok_tag,
      output tok_ch,
      output tok_blk,
      output track,
      output data,
      output pe_valid,
      output pe_ofs,
      output dump_track,
      output dump_data,
      output track_seq,
      output data_seq
  );
  modport corr(
      input tok_valid,
      input tok_block,
      input tok_first,
      input tok_tag,
      input tok_ch,
      input tok_blk,
      input track,
      input data,
      input pe_valid,
      input pe_ofs,
      input dump_track,
      input dump_data,
      input track_seq,
      input data_seq
  );
  modport monitor(
      input tok_valid,
      input tok_block,
      input tok_first,
      input tok_tag,
      input tok_ch,
      input tok_blk,
      input track,
      input data,
      input pe_valid,
      input pe_ofs,
      input dump_track,
      input dump_data,
      input track_seq,
      input data_seq
  );
endinterface
