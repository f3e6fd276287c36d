// =============================================================================
// wb_sched_core_block.sv : scheduler without its bank macros, flat ports
// =============================================================================
module wb_sched_core_block
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = wb_cfg_pkg::NUM_CHANNELS,
    parameter int NUM_ARMS     = wb_cfg_pkg::NUM_ARMS,
    parameter int NUM_BANDS    = wb_cfg_pkg::NUM_BANDS,
    parameter int CODE_SLOTS   = wb_cfg_pkg::CODE_SLOTS,

    localparam int ACC_ROW_W   = NUM_ARMS * 2 * ACC_W,
    localparam int STORE_ROW_W = dyn_store_w(NUM_ARMS) + acc_row_w(NUM_ARMS)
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
    // loop assist grants and read valids
    input  logic                                        loop_rate_req,
    input  logic                                        loop_rate_we,
    output logic                                        loop_rate_gnt,
    output logic                                        loop_rate_rvalid,
    input  logic                                        loop_row_req,
    input  logic                                        loop_row_we,
    output logic                                        loop_row_gnt,
    output logic                                        loop_row_rvalid,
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
    output logic      [NUM_CHANNELS-1:0][    POS_W-1:0] meas_pos,
    // cfg bank
    output logic                                        bank_cfg_req,
    output logic                                        bank_cfg_we,
    output logic      [        CH_W-1:0]                bank_cfg_ch,
    output logic      [   CFG_ROW_W-1:0]                bank_cfg_wdata,
    input  logic      [   CFG_ROW_W-1:0]                bank_cfg_rdata,
    // rate bank
    output logic                                        bank_rate_req,
    output logic                                        bank_rate_we,
    output logic      [        CH_W-1:0]                bank_rate_ch,
    output logic      [  RATE_ROW_W-1:0]                bank_rate_wdata,
    input  logic      [  RATE_ROW_W-1:0]                bank_rate_rdata,
    // dyn bank
    output logic                                        bank_dyn_req,
    output logic                                        bank_dyn_we,
    output logic      [        CH_W-1:0]                bank_dyn_ch,
    output logic      [ STORE_ROW_W-1:0]                bank_dyn_wdata,
    input  logic      [ STORE_ROW_W-1:0]                bank_dyn_rdata,
    // shadow bank
    output logic                                        bank_shadow_req,
    output logic                                        bank_shadow_we,
    output logic      [        CH_W-1:0]                bank_shadow_ch,
    output logic      [SHADOW_ROW_W-1:0]                bank_shadow_wdata,
    input  logic      [SHADOW_ROW_W-1:0]                bank_shadow_rdata,
    // loop bank
    output logic                                        bank_loop_req,
    output logic                                        bank_loop_we,
    output logic      [        CH_W-1:0]                bank_loop_ch,
    output logic      [  LOOP_ROW_W-1:0]                bank_loop_wdata,
    input  logic      [  LOOP_ROW_W-1:0]                bank_loop_rdata,
    // sec bank
    output logic                                        bank_sec_req,
    output logic                                        bank_sec_we,
    output logic      [        CH_W-1:0]                bank_sec_ch,
    output logic      [   SEC_ROW_W-1:0]                bank_sec_wdata,
    input  logic      [   SEC_ROW_W-1:0]                bank_sec_rdata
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

  wb_bank_if #(.WIDTH(CFG_ROW_W)) bank_cfg ();

  wb_bank_if #(.WIDTH(RATE_ROW_W)) bank_rate ();

  wb_bank_if #(.WIDTH(STORE_ROW_W)) bank_dyn ();

  wb_bank_if #(.WIDTH(SHADOW_ROW_W)) bank_shadow ();

  wb_bank_if #(.WIDTH(LOOP_ROW_W)) bank_loop ();

  wb_bank_if #(.WIDTH(SEC_ROW_W)) bank_sec ();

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
  // Loop assist grants
  // ===========================================================================
  assign loop_rate.req         = loop_rate_req;
  assign loop_rate.we          = loop_rate_we;
  assign loop_rate_gnt         = loop_rate.gnt;
  assign loop_rate_rvalid      = loop_rate.rvalid;
  assign loop_row.req          = loop_row_req;
  assign loop_row.we           = loop_row_we;
  assign loop_row_gnt          = loop_row.gnt;
  assign loop_row_rvalid       = loop_row.rvalid;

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
  // State banks
  // ===========================================================================
  assign bank_cfg_req          = bank_cfg.req;
  assign bank_cfg_we           = bank_cfg.we;
  assign bank_cfg_ch           = bank_cfg.ch;
  assign bank_cfg_wdata        = bank_cfg.wdata;
  assign bank_cfg.rdata        = bank_cfg_rdata;

  assign bank_rate_req         = bank_rate.req;
  assign bank_rate_we          = bank_rate.we;
  assign bank_rate_ch          = bank_rate.ch;
  assign bank_rate_wdata       = bank_rate.wdata;
  assign bank_rate.rdata       = bank_rate_rdata;

  assign bank_dyn_req          = bank_dyn.req;
  assign bank_dyn_we           = bank_dyn.we;
  assign bank_dyn_ch           = bank_dyn.ch;
  assign bank_dyn_wdata        = bank_dyn.wdata;
  assign bank_dyn.rdata        = bank_dyn_rdata;

  assign bank_shadow_req       = bank_shadow.req;
  assign bank_shadow_we        = bank_shadow.we;
  assign bank_shadow_ch        = bank_shadow.ch;
  assign bank_shadow_wdata     = bank_shadow.wdata;
  assign bank_shadow.rdata     = bank_shadow_rdata;

  assign bank_loop_req         = bank_loop.req;
  assign bank_loop_we          = bank_loop.we;
  assign bank_loop_ch          = bank_loop.ch;
  assign bank_loop_wdata       = bank_loop.wdata;
  assign bank_loop.rdata       = bank_loop_rdata;

  assign bank_sec_req          = bank_sec.req;
  assign bank_sec_we           = bank_sec.we;
  assign bank_sec_ch           = bank_sec.ch;
  assign bank_sec_wdata        = bank_sec.wdata;
  assign bank_sec.rdata        = bank_sec_rdata;

  // ===========================================================================
  // Scheduler
  // ===========================================================================
  wb_sched_core #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS),
      .CODE_SLOTS  (CODE_SLOTS)
  ) u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .visit      (visit.sched),
      .csr        (csr.sched),
      .regs       (regs.slave),
      .loop_rate  (loop_rate.bank),
      .loop_row   (loop_row.bank),
      .loop_req   (loop_req.sched),
      .meas       (meas.sched),
      .bank_cfg   (bank_cfg.master),
      .bank_rate  (bank_rate.master),
      .bank_dyn   (bank_dyn.master),
      .bank_shadow(bank_shadow.master),
      .bank_loop  (bank_loop.master),
      .bank_sec   (bank_sec.master)
  );

endmodule
