// =============================================================================
// wb_sched_lint.sv : flat-port shell of the scheduler for lint
// =============================================================================
module wb_sched_lint
  import wb_pkg::*;
#(
    parameter  int NUM_CHANNELS = wb_cfg_pkg::NUM_CHANNELS,
    parameter  int NUM_ARMS     = wb_cfg_pkg::NUM_ARMS,
    parameter  int NUM_BANDS    = wb_cfg_pkg::NUM_BANDS,
    parameter  int CODE_SLOTS   = wb_cfg_pkg::CODE_SLOTS,
    localparam int ACC_ROW_W    = NUM_ARMS * 2 * ACC_W
) (
    input logic clk,
    input logic rst_n,

    // visit
    output logic                         start_valid,
    input  logic                         start_ready,
    output logic      [        CH_W-1:0] start_ch,
    output logic      [ VISIT_CNT_W-1:0] start_nblk,
    output cfg_row_t                     start_cfg,
    output rate_row_t                    start_rate,
    output dyn_row_t                     start_dyn,
    output logic      [   ACC_ROW_W-1:0] start_acc,
    output sec_row_t                     start_sec,
    output logic      [NUM_CHANNELS-1:0] stop_mask,
    input  logic                         blk_valid,
    input  logic      [        CH_W-1:0] blk_ch,
    input  logic      [   BLK_IDX_W-1:0] blk_idx,
    input  logic                         end_valid,
    input  logic      [        CH_W-1:0] end_ch,
    input  logic      [ VISIT_CNT_W-1:0] end_nblk,
    input  logic                         end_track_dump,
    input  logic                         end_stopped,
    input  logic      [   BLK_IDX_W-1:0] end_dump_blk,
    input  dyn_row_t                     end_dyn,
    input  logic      [   ACC_ROW_W-1:0] end_acc,

    // control and status
    input  logic [   NUM_BANDS-1:0][BLK_IDX_W-1:0] head,
    input  logic [    THRESH_W-1:0]                threshold,
    input  logic                                   worst_lag_clr,
    output logic [       POS_W-1:0]                worst_lag,
    output logic                                   ev_overrun,
    output logic [NUM_CHANNELS-1:0]                active,
    input  logic [NUM_CHANNELS-1:0]                meas_pending,

    // channel page
    input  logic               reg_req,
    input  logic               reg_we,
    input  logic [HADDR_W-1:0] reg_addr,
    input  logic [       31:0] reg_wdata,
    output logic               reg_done,
    output logic               reg_err,
    output logic [       31:0] reg_rdata,

    // loop assist ports
    input  logic                 rate_req,
    input  logic                 rate_we,
    input  logic      [CH_W-1:0] rate_ch,
    input  rate_row_t            rate_wdata,
    output logic                 rate_gnt,
    output logic                 rate_rvalid,
    output rate_row_t            rate_rdata,
    input  logic                 loop_req,
    input  logic                 loop_we,
    input  logic      [CH_W-1:0] loop_ch,
    input  loop_row_t            loop_wdata,
    output logic                 loop_gnt,
    output logic                 loop_rvalid,
    output loop_row_t            loop_rdata
);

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

  // ---------------------------------------------------------------------------
  // Flat ports
  // ---------------------------------------------------------------------------
  assign start_valid          = visit.start_valid;
  assign visit.start_ready    = start_ready;
  assign start_ch             = visit.start_ch;
  assign start_nblk           = visit.start_nblk;
  assign start_cfg            = visit.start_cfg;
  assign start_rate           = visit.start_rate;
  assign start_dyn            = visit.start_dyn;
  assign start_acc            = visit.start_acc;
  assign start_sec            = visit.start_sec;
  assign stop_mask            = visit.stop_mask;
  assign visit.blk_valid      = blk_valid;
  assign visit.blk_ch         = blk_ch;
  assign visit.blk_idx        = blk_idx;
  assign visit.end_valid      = end_valid;
  assign visit.end_ch         = end_ch;
  assign visit.end_nblk       = end_nblk;
  assign visit.end_track_dump = end_track_dump;
  assign visit.end_stopped    = end_stopped;
  assign visit.end_dump_blk   = end_dump_blk;
  assign visit.end_dyn        = end_dyn;
  assign visit.end_acc        = end_acc;

  assign csr.head             = head;
  assign csr.threshold        = threshold;
  assign csr.worst_lag_clr    = worst_lag_clr;
  assign worst_lag            = csr.worst_lag;
  assign ev_overrun           = csr.ev_overrun;
  assign active               = csr.active;

  // Ingest, host and dump fields of the bus belong to other units.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;

  assign csr.run         = 1'b0;
  assign csr.fmt         = '0;
  assign csr.ev_overflow = '0;
  assign csr.ev_gap      = '0;
  assign csr.ev_result   = 1'b0;
  assign unused          = ^{csr.run, csr.fmt, csr.ev_overflow, csr.ev_gap, csr.ev_result};
  /* verilator lint_on UNUSEDSIGNAL */

  assign regs.req        = reg_req;
  assign regs.we         = reg_we;
  assign regs.addr       = reg_addr;
  assign regs.wdata      = reg_wdata;
  assign reg_done        = regs.done;
  assign reg_err         = regs.err;
  assign reg_rdata       = regs.rdata;

  assign loop_rate.req   = rate_req;
  assign loop_rate.we    = rate_we;
  assign loop_rate.ch    = rate_ch;
  assign loop_rate.wdata = rate_wdata;
  assign rate_gnt        = loop_rate.gnt;
  assign rate_rvalid     = loop_rate.rvalid;
  assign rate_rdata      = loop_rate.rdata;

  assign loop_row.req    = loop_req;
  assign loop_row.we     = loop_we;
  assign loop_row.ch     = loop_ch;
  assign loop_row.wdata  = loop_wdata;
  assign loop_gnt        = loop_row.gnt;
  assign loop_rvalid     = loop_row.rvalid;
  assign loop_rdata      = loop_row.rdata;

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------
  wb_meas_if #(.NUM_CHANNELS(NUM_CHANNELS)) meas_status ();

  assign meas_status.pending = meas_pending;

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
      .meas     (meas_status.sched)
  );

endmodule
