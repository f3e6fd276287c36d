// =============================================================================
// wb_meas_eqy.sv : measurement unit with flat ports for eqy
// =============================================================================
module wb_meas_eqy
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_BANDS    = 2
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

    // control and status
    input  logic [NUM_BANDS-1:0][BLK_IDX_W-1:0] head,
    output logic                                ev_meas,

    // engine
    output logic [   BLK_IDX_W-1:0] meas_blk,
    output logic [SAMPLE_OFS_W-1:0] meas_sample,
    output logic [NUM_CHANNELS-1:0] meas_pending,
    input  logic                    code_valid,
    input  logic [        CH_W-1:0] code_ch,
    input  logic                    rec_valid,
    input  logic [        CH_W-1:0] rec_ch,
    input  logic                    rec_code_valid,
    input  logic [      CHIP_W-1:0] rec_chip,
    input  logic [      FRAC_W-1:0] rec_frac,
    input  logic [   SEC_IDX_W-1:0] rec_sec_idx,
    input  logic [  PRIM_CNT_W-1:0] rec_prim_cnt,
    input  logic [     CYCLE_W-1:0] rec_cycles,
    input  logic [     PHASE_W-1:0] rec_phase,

    // scheduler
    input logic [NUM_CHANNELS-1:0]            active,
    input logic [NUM_CHANNELS-1:0]            overrun,
    input logic [NUM_CHANNELS-1:0][POS_W-1:0] pos
);

  wb_reg_if regs ();

  wb_csr_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANDS   (NUM_BANDS)
  ) csr ();

  wb_meas_if #(.NUM_CHANNELS(NUM_CHANNELS)) meas ();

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

  assign csr.head = head;
  assign ev_meas = csr.ev_meas;

  assign meas_blk = meas.blk;
  assign meas_sample = meas.sample;
  assign meas_pending = meas.pending;
  assign meas.code_valid = code_valid;
  assign meas.code_ch = code_ch;
  assign meas.rec_valid = rec_valid;
  assign meas.rec_ch = rec_ch;
  assign meas.rec_code_valid = rec_code_valid;
  assign meas.rec_chip = rec_chip;
  assign meas.rec_frac = rec_frac;
  assign meas.rec_sec_idx = rec_sec_idx;
  assign meas.rec_prim_cnt = rec_prim_cnt;
  assign meas.rec_cycles = rec_cycles;
  assign meas.rec_phase = rec_phase;
  assign meas.active = active;
  assign meas.overrun = overrun;
  assign meas.pos = pos;

  // ===========================================================================
  // Unit
  // ===========================================================================
  wb_meas #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANDS   (NUM_BANDS)
  ) u_meas (
      .clk  (clk),
      .rst_n(rst_n),
      .regs (regs.slave),
      .csr  (csr.meas),
      .meas (meas.meas)
  );

endmodule
