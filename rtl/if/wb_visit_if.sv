// =============================================================================
// wb_visit_if.sv : visit context between scheduler and engine
// =============================================================================
interface wb_visit_if #(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_ARMS     = 6
);
  import wb_pkg::*;

  localparam int ACC_ROW_W = NUM_ARMS * 2 * ACC_W;

  // visit start, scheduler to engine
  logic                         start_valid;
  logic                         start_ready;
  logic      [        CH_W-1:0] start_ch;
  logic      [ VISIT_CNT_W-1:0] start_nblk;
  cfg_row_t                     start_cfg;
  rate_row_t                    start_rate;
  dyn_row_t                     start_dyn;
  logic      [   ACC_ROW_W-1:0] start_acc;
  sec_row_t                     start_sec;

  // disable requests, checked before every block issue
  logic      [NUM_CHANNELS-1:0] stop_mask;

  // block issue, engine to scheduler
  logic                         blk_valid;
  logic      [        CH_W-1:0] blk_ch;
  logic      [   BLK_IDX_W-1:0] blk_idx;

  // visit end, engine to scheduler, never back-pressured
  logic                         end_valid;
  logic      [        CH_W-1:0] end_ch;
  logic      [ VISIT_CNT_W-1:0] end_nblk;
  logic                         end_track_dump;
  logic                         end_stopped;
  logic      [   BLK_IDX_W-1:0] end_dump_blk;
  dyn_row_t                     end_dyn;
  logic      [   ACC_ROW_W-1:0] end_acc;

  modport sched(
      output start_valid,
      output start_ch,
      output start_nblk,
      output start_cfg,
      output start_rate,
      output start_dyn,
      output start_acc,
      output start_sec,
      input start_ready,
      output stop_mask,
      input blk_valid,
      input blk_ch,
      input blk_idx,
      input end_valid,
      input end_ch,
      input end_nblk,
      input end_track_dump,
      input end_stopped,
      input end_dump_blk,
      input end_dyn,
      input end_acc
  );

  modport engine(
      input start_valid,
      input start_ch,
      input start_nblk,
      input start_cfg,
      input start_rate,
      input start_dyn,
      input start_acc,
      input start_sec,
      output start_ready,
      input stop_mask,
      output blk_valid,
      output blk_ch,
      output blk_idx,
      output end_valid,
      output end_ch,
      output end_nblk,
      output end_track_dump,
      output end_stopped,
      output end_dump_blk,
      output end_dyn,
      output end_acc
  );

  modport monitor(
      input start_valid,
      input start_ch,
      input start_nblk,
      input start_cfg,
      input start_rate,
      input start_dyn,
      input start_acc,
      input start_sec,
      input start_ready,
      input stop_mask,
      input blk_valid,
      input blk_ch,
      input blk_idx,
      input end_valid,
      input end_ch,
      input end_nblk,
      input end_track_dump,
      input end_stopped,
      input end_dump_blk,
      input end_dyn,
      input end_acc
  );
endinterface
