// =============================================================================
// wb_host_block.sv : host interface with flat ports for layout
// =============================================================================
module wb_host_block
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = wb_cfg_pkg::NUM_CHANNELS,
    parameter int NUM_ARMS     = wb_cfg_pkg::NUM_ARMS,
    parameter int NUM_BANDS    = wb_cfg_pkg::NUM_BANDS,
    parameter int CODE_SLOTS   = wb_cfg_pkg::CODE_SLOTS
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    // AHB-Lite
    input  logic                                       HSEL,
    input  logic     [            31:0]                HADDR,
    input  logic     [             1:0]                HTRANS,
    input  logic                                       HWRITE,
    input  logic     [             2:0]                HSIZE,
    input  logic     [             2:0]                HBURST,
    input  logic     [             3:0]                HPROT,
    input  logic     [            31:0]                HWDATA,
    input  logic                                       HREADY,
    output logic                                       HREADYOUT,
    output logic                                       HRESP,
    output logic     [            31:0]                HRDATA,
    // status
    output logic                                       csr_run,
    input  logic                                       csr_capture_ready,
    output adc_fmt_e [   NUM_BANDS-1:0]                csr_fmt,
    input  logic     [   NUM_BANDS-1:0]                csr_ev_overflow,
    input  logic     [   NUM_BANDS-1:0]                csr_ev_gap,
    input  logic     [   NUM_BANDS-1:0][BLK_IDX_W-1:0] csr_head,
    output logic     [    THRESH_W-1:0]                csr_threshold,
    output logic                                       csr_worst_lag_clr,
    input  logic     [       POS_W-1:0]                csr_worst_lag,
    input  logic     [       POS_W-1:0]                csr_worst_lag_sample,
    input  logic                                       csr_ev_overrun,
    input  logic     [NUM_CHANNELS-1:0]                csr_active,
    input  logic                                       csr_ev_result,
    output logic     [   NUM_BANDS-1:0][   FREQ_W-1:0] csr_if_word,
    input  logic                                       csr_ev_meas,
    input  logic                                       csr_ev_acq,
    input  logic                                       csr_ev_acq_error,
    // channel registers
    output logic                                       regs_chan_req,
    output logic                                       regs_chan_we,
    output logic     [     HADDR_W-1:0]                regs_chan_addr,
    output logic     [            31:0]                regs_chan_wdata,
    input  logic                                       regs_chan_done,
    input  logic                                       regs_chan_err,
    input  logic     [            31:0]                regs_chan_rdata,
    // result registers
    output logic                                       regs_results_req,
    output logic                                       regs_results_we,
    output logic     [     HADDR_W-1:0]                regs_results_addr,
    output logic     [            31:0]                regs_results_wdata,
    input  logic                                       regs_results_done,
    input  logic                                       regs_results_err,
    input  logic     [            31:0]                regs_results_rdata,
    // code RAM registers
    output logic                                       regs_code_req,
    output logic                                       regs_code_we,
    output logic     [     HADDR_W-1:0]                regs_code_addr,
    output logic     [            31:0]                regs_code_wdata,
    input  logic                                       regs_code_done,
    input  logic                                       regs_code_err,
    input  logic     [            31:0]                regs_code_rdata,
    // measurement registers
    output logic                                       regs_meas_req,
    output logic                                       regs_meas_we,
    output logic     [     HADDR_W-1:0]                regs_meas_addr,
    output logic     [            31:0]                regs_meas_wdata,
    input  logic                                       regs_meas_done,
    input  logic                                       regs_meas_err,
    input  logic     [            31:0]                regs_meas_rdata,
    // acquisition registers
    output logic                                       regs_acq_req,
    output logic                                       regs_acq_we,
    output logic     [     HADDR_W-1:0]                regs_acq_addr,
    output logic     [            31:0]                regs_acq_wdata,
    input  logic                                       regs_acq_done,
    input  logic                                       regs_acq_err,
    input  logic     [            31:0]                regs_acq_rdata,
    // interrupts
    output logic                                       irq_result,
    output logic                                       irq_meas,
    output logic                                       irq_acq,
    output logic                                       irq_error
);

  // ===========================================================================
  // Boundaries
  // ===========================================================================
  wb_csr_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANDS   (NUM_BANDS)
  ) csr ();

  wb_reg_if chan_regs ();
  wb_reg_if results_regs ();
  wb_reg_if code_regs ();
  wb_reg_if meas_regs ();
  wb_reg_if acq_regs ();

  // ===========================================================================
  // Status
  // ===========================================================================
  assign csr_run              = csr.run;
  assign csr.capture_ready    = csr_capture_ready;
  assign csr_fmt              = csr.fmt;
  assign csr.ev_overflow      = csr_ev_overflow;
  assign csr.ev_gap           = csr_ev_gap;
  assign csr.head             = csr_head;
  assign csr_threshold        = csr.threshold;
  assign csr_worst_lag_clr    = csr.worst_lag_clr;
  assign csr.worst_lag        = csr_worst_lag;
  assign csr.worst_lag_sample = csr_worst_lag_sample;
  assign csr.ev_overrun       = csr_ev_overrun;
  assign csr.active           = csr_active;
  assign csr.ev_result        = csr_ev_result;
  assign csr_if_word          = csr.if_word;
  assign csr.ev_meas          = csr_ev_meas;
  assign csr.ev_acq           = csr_ev_acq;
  assign csr.ev_acq_error     = csr_ev_acq_error;

  // ===========================================================================
  // Channel registers
  // ===========================================================================
  assign regs_chan_req        = chan_regs.req;
  assign regs_chan_we         = chan_regs.we;
  assign regs_chan_addr       = chan_regs.addr;
  assign regs_chan_wdata      = chan_regs.wdata;
  assign chan_regs.done       = regs_chan_done;
  assign chan_regs.err        = regs_chan_err;
  assign chan_regs.rdata      = regs_chan_rdata;

  // ===========================================================================
  // Result registers
  // ===========================================================================
  assign regs_results_req     = results_regs.req;
  assign regs_results_we      = results_regs.we;
  assign regs_results_addr    = results_regs.addr;
  assign regs_results_wdata   = results_regs.wdata;
  assign results_regs.done    = regs_results_done;
  assign results_regs.err     = regs_results_err;
  assign results_regs.rdata   = regs_results_rdata;

  // ===========================================================================
  // Code RAM registers
  // ===========================================================================
  assign regs_code_req        = code_regs.req;
  assign regs_code_we         = code_regs.we;
  assign regs_code_addr       = code_regs.addr;
  assign regs_code_wdata      = code_regs.wdata;
  assign code_regs.done       = regs_code_done;
  assign code_regs.err        = regs_code_err;
  assign code_regs.rdata      = regs_code_rdata;

  // ===========================================================================
  // Measurement registers
  // ===========================================================================
  assign regs_meas_req        = meas_regs.req;
  assign regs_meas_we         = meas_regs.we;
  assign regs_meas_addr       = meas_regs.addr;
  assign regs_meas_wdata      = meas_regs.wdata;
  assign meas_regs.done       = regs_meas_done;
  assign meas_regs.err        = regs_meas_err;
  assign meas_regs.rdata      = regs_meas_rdata;

  // ===========================================================================
  // Acquisition registers
  // ===========================================================================
  assign regs_acq_req         = acq_regs.req;
  assign regs_acq_we          = acq_regs.we;
  assign regs_acq_addr        = acq_regs.addr;
  assign regs_acq_wdata       = acq_regs.wdata;
  assign acq_regs.done        = regs_acq_done;
  assign acq_regs.err         = regs_acq_err;
  assign acq_regs.rdata       = regs_acq_rdata;

  // ===========================================================================
  // Host
  // ===========================================================================
  wb_host #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS),
      .CODE_SLOTS  (CODE_SLOTS)
  ) u_host (
      .clk       (clk),
      .rst_n     (rst_n),
      .HSEL      (HSEL),
      .HADDR     (HADDR),
      .HTRANS    (HTRANS),
      .HWRITE    (HWRITE),
      .HSIZE     (HSIZE),
      .HBURST    (HBURST),
      .HPROT     (HPROT),
      .HWDATA    (HWDATA),
      .HREADY    (HREADY),
      .HREADYOUT (HREADYOUT),
      .HRESP     (HRESP),
      .HRDATA    (HRDATA),
      .csr       (csr.host),
      .chan      (chan_regs.master),
      .results   (results_regs.master),
      .code      (code_regs.master),
      .meas      (meas_regs.master),
      .acq       (acq_regs.master),
      .irq_result(irq_result),
      .irq_meas  (irq_meas),
      .irq_acq   (irq_acq),
      .irq_error (irq_error)
  );

endmodule
