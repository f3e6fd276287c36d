// =============================================================================
// wb_sched_block.sv : channel scheduler with flat ports for layout
// =============================================================================
module wb_sched_block
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = wb_cfg_pkg::NUM_CHANNELS,
    parameter int NUM_ARMS     = wb_cfg_pkg::NUM_ARMS,
    parameter int NUM_BANDS    = wb_cfg_pkg::NUM_BANDS,
    parameter int CODE_SLOTS   = wb_cfg_pkg::CODE_SLOTS,

    localparam int ACC_ROW_W = NUM_ARMS * 2 * ACC_W
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // visit
    output logic                                        visit_start_valid,
    input  logic                                        visit_start_ready,
    output logic      [        CH_W-1:0]                visit_start_ch,
    output logic      [ VISIT_CNT_W-1:0]                visit_start_nblk,
    output cfg_row_t                                    visit_start_cfg,
    output rate_row_t                                   visit_start_rate,
    output dyn_row_t                                    visit_start_dyn,
    output logic      [   ACC_ROW_W-1:0]                visit_start_acc,
    output sec_row_t                                    visit_start_sec,
    output logic      [NUM_CHANNELS-1:0]                visit_stop_mask,
    input  logic                                        visit_blk_valid,
    input  logic      [        CH_W-1:0]                visit_blk_ch,
    input  logic      [   BLK_IDX_W-1:0]                visit_blk_idx,
    input  logic                                        visit_end_valid,
    input  logic      [        CH_W-1:0]                visit_end_ch,
    input  logic      [ VISIT_CNT_W-1:0]                visit_end_nblk,
    input  logic                                        visit_end_track_dump,
    input  logic                                        visit_end_stopped,
    input  logic      [   BLK_IDX_W-1:0]                visit_end_dump_blk,
    input  dyn_row_t                                    visit_end_dyn,
    input  logic      [   ACC_ROW_W-1:0]                visit_end_acc,
    // status
    input  logic      [   NUM_BANDS-1:0][BLK_IDX_W-1:0] csr_head,
    input  logic      [    THRESH_W-1:0]                csr_threshold,
    input  logic                                        csr_worst_lag_clr,
    output logic      [       POS_W-1:0]                csr_worst_lag,
    output logic      [       POS_W-1:0]                csr_worst_lag_sample,
    output logic                                        csr_ev_overrun,
    output logic      [NUM_CHANNELS-1:0]                csr_active,
    // registers
    input  logic                                        regs_req,
    input  logic                                        regs_we,
    input  logic      [     HADDR_W-1:0]                regs_addr,
    input  logic      [            31:0]                regs_wdata,
    output logic                                        regs_done,
    output logic                                        regs_err,
    output logic      [            31:0]                regs_rdata,
    // loop rate bank
    input  logic                                        loop_rate_req,
    input  logic                                        loop_rate_we,
    input  logic      [        CH_W-1:0]                loop_rate_ch,
    input  logic      [  RATE_ROW_W-1:0]                loop_rate_wdata,
    output logic                                        loop_rate_gnt,
    output logic                                        loop_rate_rvalid,
    output logic      [  RATE_ROW_W-1:0]                loop_rate_rdata,
    // loop row bank
    input  logic                                        loop_row_req,
    input  logic                                        loop_row_we,
    input  logic      [        CH_W-1:0]                loop_row_ch,
    input  logic      [  LOOP_ROW_W-1:0]                loop_row_wdata,
    output logic                                        loop_row_gnt,
    output logic                                        loop_row_rvalid,
    output logic      [  LOOP_ROW_W-1:0]                loop_row_rdata,
    // loop requests
    output logic                                        loop_req_valid,
    output logic      [        CH_W-1:0]                loop_req_ch,
    output logic                                        loop_req_carr_applied,
    output logic                                        loop_req_code_applied,
    output logic      [NUM_CHANNELS-1:0]                loop_stopping,
    input  logic                                        loop_done_valid,
    input  logic      [        CH_W-1:0]                loop_done_ch,
    // measurement
    input  logic      [NUM_CHANNELS-1:0]                meas_pending,
    output logic      [NUM_CHANNELS-1:0]                meas_active,
    output logic      [NUM_CHANNELS-1:0]                meas_overrun,
    output logic      [NUM_CHANNELS-1:0][    POS_W-1:0] meas_pos
);

  // ===========================================================================
  // Boundaries
  // ===========================================================================
  wb_visit_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS)
  ) visit ();

  wb_csr_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANDS   (NUM_BANDS)
  ) csr ();

  wb_reg_if regs ();

  wb_bank_if #(.WIDTH(RATE_ROW_W)) loop_rate ();

  wb_bank_if #(.WIDTH(LOOP_ROW_W)) loop_row ();

  wb_loop_req_if #(.NUM_CHANNELS(NUM_CHANNELS)) loop_req ();

  wb_meas_if #(.NUM_CHANNELS(NUM_CHANNELS)) meas ();

  // ===========================================================================
  // Visit
  // ===========================================================================
  assign visit.start_ready     = visit_start_ready;
  assign visit.blk_valid       = visit_blk_valid;
  assign visit.blk_ch          = visit_blk_ch;
  assign visit.blk_idx         = visit_blk_idx;
  assign visit.end_valid       = visit_end_valid;
  assign visit.end_ch          = visit_end_ch;
  assign visit.end_nblk        = visit_end_nblk;
  assign visit.end_track_dump  = visit_end_track_dump;
  assign visit.end_stopped     = visit_end_stopped;
  assign visit.end_dump_blk    = visit_end_dump_blk;
  assign visit.end_dyn         = visit_end_dyn;
  assign visit.end_acc         = visit_end_acc;
  assign visit_start_valid     = visit.start_valid;
  assign visit_start_ch        = visit.start_ch;
  assign visit_start_nblk      = visit.start_nblk;
  assign visit_start_cfg       = visit.start_cfg;
  assign visit_start_rate      = visit.start_rate;
  assign visit_start_dyn       = visit.start_dyn;
  assign visit_start_acc       = visit.start_acc;
  assign visit_start_sec       = visit.start_sec;
  assign visit_stop_mask       = visit.stop_mask;

  // ===========================================================================
  // Status
  // ===========================================================================
  assign csr.head              = csr_head;
  assign csr.threshold         = csr_threshold;
  assign csr.worst_lag_clr     = csr_worst_lag_clr;
  assign csr_worst_lag         = csr.worst_lag;
  assign csr_worst_lag_sample  = csr.worst_lag_sample;
  assign csr_ev_overrun        = csr.ev_overrun;
  assign csr_active            = csr.active;

  // ===========================================================================
  // Registers
  // ===========================================================================
  assign regs.req              = regs_req;
  assign regs.we               = regs_we;
  assign regs.addr             = regs_addr;
  assign regs.wdata            = regs_wdata;
  assign regs_done             = regs.done;
  assign regs_err              = regs.err;
  assign regs_rdata            = regs.rdata;

  // ===========================================================================
  // Loop banks
  // ===========================================================================
  assign loop_rate.req         = loop_rate_req;
  assign loop_rate.we          = loop_rate_we;
  assign loop_rate.ch          = loop_rate_ch;
  assign loop_rate.wdata       = loop_rate_wdata;
  assign loop_rate_gnt         = loop_rate.gnt;
  assign loop_rate_rvalid      = loop_rate.rvalid;
  assign loop_rate_rdata       = loop_rate.rdata;

  assign loop_row.req          = loop_row_req;
  assign loop_row.we           = loop_row_we;
  assign loop_row.ch           = loop_row_ch;
  assign loop_row.wdata        = loop_row_wdata;
  assign loop_row_gnt          = loop_row.gnt;
  assign loop_row_rvalid       = loop_row.rvalid;
  assign loop_row_rdata        = loop_row.rdata;

  // ===========================================================================
  // Loop requests
  // ===========================================================================
  assign loop_req.done_valid   = loop_done_valid;
  assign loop_req.done_ch      = loop_done_ch;
  assign loop_req_valid        = loop_req.req_valid;
  assign loop_req_ch           = loop_req.req_ch;
  assign loop_req_carr_applied = loop_req.req_carr_applied;
  assign loop_req_code_applied = loop_req.req_code_applied;
  assign loop_stopping         = loop_req.stopping;

  // ===========================================================================
  // Measurement
  // ===========================================================================
  assign meas.pending          = meas_pending;
  assign meas_active           = meas.active;
  assign meas_overrun          = meas.overrun;
  assign meas_pos              = meas.pos;

  // ===========================================================================
  // Scheduler
  // ===========================================================================
  wb_sched #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS),
      .CODE_SLOTS  (CODE_SLOTS)
  ) u_sched (
      .clk      (clk),
      .rst_n    (rst_n),
      .visit    (visit.sched),
      .csr      (csr.sched),
      .regs     (regs.slave),
      .loop_rate(loop_rate.bank),
      .loop_row (loop_row.bank),
      .loop_req (loop_req.sched),
      .meas     (meas.sched)
  );

endmodule
