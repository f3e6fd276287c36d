// =============================================================================
// wb_chan_regs_eqy.sv : channel registers with flat ports for eqy
// =============================================================================
module wb_chan_regs_eqy
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_ARMS     = 6,
    parameter int NUM_BANDS    = 2,
    parameter int CODE_SLOTS   = 36
) (
    input logic clk,
    input logic rst_n,

    // register bus
    input  logic               reg_req,
    input  logic               reg_we,
    input  logic [HADDR_W-1:0] reg_addr,
    input  logic [       31:0] reg_wdata,
    output logic               reg_done,
    output logic               reg_err,
    output logic [       31:0] reg_rdata,

    // bank words
    output logic             bank_req,
    output logic             bank_we,
    output bank_e            bank_sel,
    output logic  [CH_W-1:0] bank_ch,
    output logic  [     4:0] bank_word,
    output logic  [    31:0] bank_wdata,
    input  logic             bank_ack,
    input  logic  [    31:0] bank_rdata,

    // time base and channel status
    input logic        [   NUM_BANDS-1:0][BLK_IDX_W-1:0] head,
    input own_state_e  [NUM_CHANNELS-1:0]                own,
    input logic        [NUM_CHANNELS-1:0]                stopping,
    input logic        [NUM_CHANNELS-1:0]                meas_pending,
    input logic        [NUM_CHANNELS-1:0]                commit,
    input logic        [NUM_CHANNELS-1:0]                waiting,
    input chan_cause_e [NUM_CHANNELS-1:0]                cause,
    input band_e       [NUM_CHANNELS-1:0]                band,

    // requests to the scheduler
    output logic                    enable_valid,
    output logic        [ CH_W-1:0] enable_ch,
    output logic                    enable_ok,
    output chan_cause_e             enable_cause,
    output logic        [POS_W-1:0] enable_pos,
    output band_e                   enable_band,
    output logic                    disable_valid,
    output logic        [ CH_W-1:0] disable_ch,
    output logic                    commit_valid,
    output logic        [ CH_W-1:0] commit_ch,
    output logic                    hold_valid,
    output logic        [ CH_W-1:0] hold_ch
);

  wb_reg_if regs ();
  wb_bank_word_if bank ();

  // ===========================================================================
  // Flat ports to interfaces
  // ===========================================================================
  assign regs.req = reg_req;
  assign regs.we = reg_we;
  assign regs.addr = reg_addr;
  assign regs.wdata = reg_wdata;
  assign reg_done = regs.done;
  assign reg_err = regs.err;
  assign reg_rdata = regs.rdata;

  assign bank_req = bank.req;
  assign bank_we = bank.we;
  assign bank_sel = bank.bank_sel;
  assign bank_ch = bank.ch;
  assign bank_word = bank.word;
  assign bank_wdata = bank.wdata;
  assign bank.ack = bank_ack;
  assign bank.rdata = bank_rdata;

  // ===========================================================================
  // Unit
  // ===========================================================================
  wb_chan_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS),
      .CODE_SLOTS  (CODE_SLOTS)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs         (regs.slave),
      .bank         (bank.master),
      .head         (head),
      .own          (own),
      .stopping     (stopping),
      .meas_pending (meas_pending),
      .commit       (commit),
      .waiting      (waiting),
      .cause        (cause),
      .band         (band),
      .enable_valid (enable_valid),
      .enable_ch    (enable_ch),
      .enable_ok    (enable_ok),
      .enable_cause (enable_cause),
      .enable_pos   (enable_pos),
      .enable_band  (enable_band),
      .disable_valid(disable_valid),
      .disable_ch   (disable_ch),
      .commit_valid (commit_valid),
      .commit_ch    (commit_ch),
      .hold_valid   (hold_valid),
      .hold_ch      (hold_ch)
  );

endmodule
