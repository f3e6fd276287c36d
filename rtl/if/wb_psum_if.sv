// =============================================================================
// wb_psum_if.sv : split block sums to the working accumulators
// =============================================================================
interface wb_psum_if #(
    parameter int NUM_ARMS = 6
);
  import wb_pkg::*;

  localparam int TAG_W = 2;

  // token
  logic                                     tok_valid;
  logic                                     tok_block;
  logic [        CH_W-1:0]                  tok_ch;
  logic [   BLK_IDX_W-1:0]                  tok_blk;

  // first token of a visit two stages ahead (read of its accumulators) and
  // one stage ahead (load of its accumulators)
  logic                                     read_first;
  logic [       TAG_W-1:0]                  read_tag;
  logic                                     next_first;

  // pre-epoch and post-epoch sums, arm a, component 0 = I and 1 = Q
  logic [    NUM_ARMS-1:0][1:0][PSUM_W-1:0] pre;
  logic [    NUM_ARMS-1:0][1:0][PSUM_W-1:0] post;

  // dumps closed by the block
  logic [SAMPLE_OFS_W-1:0]                  pe_ofs;
  logic                                     dump_track;
  logic                                     dump_data;
  logic [       SEQ_W-1:0]                  track_seq;
  logic [       SEQ_W-1:0]                  data_seq;

  modport corr(
      output read_first,
      output read_tag,
      output next_first,
      output tok_valid,
      output tok_block,
      output tok_ch,
      output tok_blk,
      output pre,
      output post,
      output pe_ofs,
      output dump_track,
      output dump_data,
      output track_seq,
      output data_seq
  );
  modport accum(
      input read_first,
      input read_tag,
      input next_first,
      input tok_valid,
      input tok_block,
      input tok_ch,
      input tok_blk,
      input pre,
      input post,
      input pe_ofs,
      input dump_track,
      input dump_data,
      input track_seq,
      input data_seq
  );
  modport monitor(
      input read_first,
      input read_tag,
      input next_first,
      input tok_valid,
      input tok_block,
      input tok_ch,
      input tok_blk,
      input pre,
      input post,
      input pe_ofs,
      input dump_track,
      input dump_data,
      input track_seq,
      input data_seq
  );
endinterface
