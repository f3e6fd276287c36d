// =============================================================================
// wb_meas_block.sv : measurement unit with flat ports for layout
// =============================================================================
module wb_meas_block
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = wb_cfg_pkg::NUM_CHANNELS,
    parameter int NUM_BANDS    = wb_cfg_pkg::NUM_BANDS
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // registers
    input  logic                                   regs_req,
    input  logic                                   regs_we,
    input  logic [     HADDR_W-1:0]                regs_addr,
    input  logic [            31:0]                regs_wdata,
    output logic                                   regs_done,
    output logic                                   regs_err,
    output logic [            31:0]                regs_rdata,
    // status
    input  logic [   NUM_BANDS-1:0][BLK_IDX_W-1:0] csr_head,
    output logic                                   csr_ev_meas,
    // engine
    output logic [   BLK_IDX_W-1:0]                meas_blk,
    output logic [SAMPLE_OFS_W-1:0]                meas_sample,
    output logic [NUM_CHANNELS-1:0]                meas_pending,
    input  logic                                   meas_code_valid,
    input  logic [        CH_W-1:0]                meas_code_ch,
    input  logic                                   meas_rec_valid,
    input  logic [        CH_W-1:0]                meas_rec_ch,
    input  logic                                   meas_rec_code_valid,
    input  logic [      CHIP_W-1:0]                meas_rec_chip,
    input  logic [      FRAC_W-1:0]                meas_rec_frac,
    input  logic [   SEC_IDX_W-1:0]                meas_rec_sec_idx,
    input  logic [  PRIM_CNT_W-1:0]                meas_rec_prim_cnt,
    input  logic [     CYCLE_W-1:0]                meas_rec_cycles,
    input  logic [     PHASE_W-1:0]                meas_rec_phase,
    // scheduler
    input  logic [NUM_CHANNELS-1:0]                meas_active,
    input  logic [NUM_CHANNELS-1:0]                meas_overrun,
    input  logic [NUM_CHANNELS-1:0][    POS_W-1:0] meas_pos
);

  // ===========================================================================
  // Boundaries
  // ===========================================================================
  wb_reg_if regs ();

  wb_csr_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANDS   (NUM_BANDS)
  ) csr ();

  wb_meas_if #(.NUM_CHANNELS(NUM_CHANNELS)) meas ();

  // ===========================================================================
  // Registers
  // ===========================================================================
  assign regs.req            = regs_req;
  assign regs.we             = regs_we;
  assign regs.addr           = regs_addr;
  assign regs.wdata          = regs_wdata;
  assign regs_done           = regs.done;
  assign regs_err            = regs.err;
  assign regs_rdata          = regs.rdata;

  // ===========================================================================
  // Status
  // ===========================================================================
  assign csr.head            = csr_head;
  assign csr_ev_meas         = csr.ev_meas;

  // ===========================================================================
  // Engine
  // ===========================================================================
  assign meas_blk            = meas.blk;
  assign meas_sample         = meas.sample;
  assign meas_pending        = meas.pending;
  assign meas.code_valid     = meas_code_valid;
  assign meas.code_ch        = meas_code_ch;
  assign meas.rec_valid      = meas_rec_valid;
  assign meas.rec_ch         = meas_rec_ch;
  assign meas.rec_code_valid = meas_rec_code_valid;
  assign meas.rec_chip       = meas_rec_chip;
  assign meas.rec_frac       = meas_rec_frac;
  assign meas.rec_sec_idx    = meas_rec_sec_idx;
  assign meas.rec_prim_cnt   = meas_rec_prim_cnt;
  assign meas.rec_cycles     = meas_rec_cycles;
  assign meas.rec_phase      = meas_rec_phase;

  // ===========================================================================
  // Scheduler
  // ===========================================================================
  assign meas.active         = meas_active;
  assign meas.overrun        = meas_overrun;
  assign meas.pos            = meas_pos;

  // ===========================================================================
  // Measurement unit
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
