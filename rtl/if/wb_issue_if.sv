// =============================================================================
// wb_issue_if.sv : block issue control of the engine
// =============================================================================
interface wb_issue_if;
  import wb_pkg::*;

  localparam int TAG_W = 2;

  // first cycle of a visit in the issue stage, markers not yet valid
  logic                 prime;

  // token leaving the issue stage: a block, or the only token of an empty visit
  logic                 tok_valid;
  logic                 tok_block;
  logic                 tok_first;
  logic [    TAG_W-1:0] tok_tag;
  logic [     CH_W-1:0] tok_ch;
  logic [BLK_IDX_W-1:0] tok_blk;

  // the block at issue holds a tracking dump
  logic                 dump_track_now;

  modport ctrl(
      output prime,
      output tok_valid,
      output tok_block,
      output tok_first,
      output tok_tag,
      output tok_ch,
      output tok_blk,
      input dump_track_now
  );
  modport nco(
      input prime,
      input tok_valid,
      input tok_block,
      input tok_first,
      input tok_tag,
      input tok_ch,
      input tok_blk,
      output dump_track_now
  );
  modport unit(
      input prime,
      input tok_valid,
      input tok_block,
      input tok_first,
      input tok_tag,
      input tok_ch,
      input tok_blk
  );
endinterface
