// =============================================================================
// wb_acq_block.sv : acquisition unit with flat ports for layout
// =============================================================================
module wb_acq_block
  import wb_pkg::*;
#(
    parameter int NUM_BANDS  = wb_cfg_pkg::NUM_BANDS,
    parameter int CODE_SLOTS = wb_cfg_pkg::CODE_SLOTS,

    localparam int CODE_ADDR_W = wb_engine_pkg::CODE_ADDR_W
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // registers
    input  logic                                         regs_req,
    input  logic                                         regs_we,
    input  logic    [    HADDR_W-1:0]                    regs_addr,
    input  logic    [           31:0]                    regs_wdata,
    output logic                                         regs_done,
    output logic                                         regs_err,
    output logic    [           31:0]                    regs_rdata,
    // ingest status
    input  logic    [  NUM_BANDS-1:0][    BLK_IDX_W-1:0] csr_head,
    input  logic    [  NUM_BANDS-1:0]                    csr_ev_overflow,
    input  logic    [  NUM_BANDS-1:0]                    csr_ev_gap,
    output logic                                         csr_ev_acq,
    output logic                                         csr_ev_acq_error,
    // snapshot samples
    input  logic                                         snap_valid,
    input  logic    [  BLK_IDX_W-1:0]                    snap_blk,
    input  sample_t [  NUM_BANDS-1:0][BLOCK_SAMPLES-1:0] snap_data,
    // code RAM
    output logic                                         code_req,
    output logic    [CODE_ADDR_W-1:0]                    code_addr,
    input  logic                                         code_gnt,
    input  logic                                         code_rvalid,
    input  logic    [CODE_WORD_W-1:0]                    code_rdata
);

  // ===========================================================================
  // Boundaries
  // ===========================================================================
  wb_reg_if regs ();

  wb_csr_if #(.NUM_BANDS(NUM_BANDS)) csr ();

  wb_snap_if #(.NUM_BANDS(NUM_BANDS)) snap ();

  wb_coderam_if #(.ADDR_W(CODE_ADDR_W)) code ();

  // ===========================================================================
  // Registers
  // ===========================================================================
  assign regs.req         = regs_req;
  assign regs.we          = regs_we;
  assign regs.addr        = regs_addr;
  assign regs.wdata       = regs_wdata;
  assign regs_done        = regs.done;
  assign regs_err         = regs.err;
  assign regs_rdata       = regs.rdata;

  // ===========================================================================
  // Ingest status
  // ===========================================================================
  assign csr.head         = csr_head;
  assign csr.ev_overflow  = csr_ev_overflow;
  assign csr.ev_gap       = csr_ev_gap;
  assign csr_ev_acq       = csr.ev_acq;
  assign csr_ev_acq_error = csr.ev_acq_error;

  // ===========================================================================
  // Snapshot samples
  // ===========================================================================
  assign snap.valid       = snap_valid;
  assign snap.blk         = snap_blk;
  assign snap.data        = snap_data;

  // ===========================================================================
  // Code RAM
  // ===========================================================================
  assign code.gnt         = code_gnt;
  assign code.rvalid      = code_rvalid;
  assign code.rdata       = code_rdata;
  assign code_req         = code.req;
  assign code_addr        = code.addr;

  // ===========================================================================
  // Acquisition
  // ===========================================================================
  wb_acq #(
      .NUM_BANDS  (NUM_BANDS),
      .CODE_SLOTS (CODE_SLOTS),
      .CODE_ADDR_W(CODE_ADDR_W)
  ) u_acq (
      .clk  (clk),
      .rst_n(rst_n),
      .regs (regs.slave),
      .csr  (csr.acq),
      .snap (snap.acq),
      .code (code.client)
  );

endmodule
