// =============================================================================
// wb_dump_block.sv : dump and results with flat ports for layout
// =============================================================================
module wb_dump_block
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = wb_cfg_pkg::NUM_CHANNELS,
    parameter int NUM_ARMS     = wb_cfg_pkg::NUM_ARMS,

    localparam int TRACK_ARMS  = (NUM_ARMS > 3) ? NUM_ARMS - 1 : NUM_ARMS,
    localparam int TRACK_VAL_W = TRACK_ARMS * 2 * ACC_W,
    localparam int DATA_VAL_W  = 2 * ACC_W,
    localparam int TRACK_REC_W = $bits(dump_hdr_t) + TRACK_VAL_W
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // dump
    input  logic                        dump_ch_valid,
    input  logic      [       CH_W-1:0] dump_ch,
    input  logic                        dump_track_valid,
    input  dump_hdr_t                   dump_track_hdr,
    input  logic      [TRACK_VAL_W-1:0] dump_track_vals,
    input  logic                        dump_data_valid,
    input  dump_hdr_t                   dump_data_hdr,
    input  logic      [ DATA_VAL_W-1:0] dump_data_vals,
    // loop assist record read
    input  logic                        rec_req,
    input  logic      [       CH_W-1:0] rec_ch,
    output logic                        rec_gnt,
    output logic                        rec_rvalid,
    output logic      [TRACK_REC_W-1:0] rec_rdata,
    // registers
    input  logic                        regs_req,
    input  logic                        regs_we,
    input  logic      [    HADDR_W-1:0] regs_addr,
    input  logic      [           31:0] regs_wdata,
    output logic                        regs_done,
    output logic                        regs_err,
    output logic      [           31:0] regs_rdata,
    // status
    output logic                        csr_ev_result
);

  // ===========================================================================
  // Boundaries
  // ===========================================================================
  wb_dump_if #(.NUM_ARMS(NUM_ARMS)) dump ();

  wb_rec_rd_if #(.RECORD_W(TRACK_REC_W)) rec ();

  wb_reg_if regs ();

  wb_csr_if #(.NUM_CHANNELS(NUM_CHANNELS)) csr ();

  // ===========================================================================
  // Dump
  // ===========================================================================
  assign dump.ch_valid    = dump_ch_valid;
  assign dump.ch          = dump_ch;
  assign dump.track_valid = dump_track_valid;
  assign dump.track_hdr   = dump_track_hdr;
  assign dump.track_vals  = dump_track_vals;
  assign dump.data_valid  = dump_data_valid;
  assign dump.data_hdr    = dump_data_hdr;
  assign dump.data_vals   = dump_data_vals;

  // ===========================================================================
  // Record read
  // ===========================================================================
  assign rec.req          = rec_req;
  assign rec.ch           = rec_ch;
  assign rec_gnt          = rec.gnt;
  assign rec_rvalid       = rec.rvalid;
  assign rec_rdata        = rec.rdata;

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
  // Status
  // ===========================================================================
  assign csr_ev_result    = csr.ev_result;

  // ===========================================================================
  // Dump and results
  // ===========================================================================
  wb_dump_results #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS)
  ) u_dump (
      .clk  (clk),
      .rst_n(rst_n),
      .dump (dump.dump),
      .loop (rec.server),
      .regs (regs.slave),
      .csr  (csr.dump)
  );

endmodule
