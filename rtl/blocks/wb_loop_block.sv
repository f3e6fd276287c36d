// =============================================================================
// wb_loop_block.sv : loop assist with flat ports for layout
// =============================================================================
module wb_loop_block
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = wb_cfg_pkg::NUM_CHANNELS,
    parameter int NUM_ARMS     = wb_cfg_pkg::NUM_ARMS,
    parameter int NUM_BANDS    = wb_cfg_pkg::NUM_BANDS,

    localparam int TRACK_ARMS  = (NUM_ARMS == MAX_ARMS) ? NUM_ARMS - 1 : NUM_ARMS,
    localparam int TRACK_REC_W = $bits(dump_hdr_t) + 2 * TRACK_ARMS * ACC_W
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // loop requests
    input  logic                                     loop_req_valid,
    input  logic      [        CH_W-1:0]             loop_req_ch,
    input  logic                                     loop_req_carr_applied,
    input  logic                                     loop_req_code_applied,
    input  logic      [NUM_CHANNELS-1:0]             loop_stopping,
    output logic                                     loop_done_valid,
    output logic      [        CH_W-1:0]             loop_done_ch,
    // loop rate bank
    output logic                                     loop_rate_req,
    output logic                                     loop_rate_we,
    output logic      [        CH_W-1:0]             loop_rate_ch,
    output rate_row_t                                loop_rate_wdata,
    input  logic                                     loop_rate_gnt,
    input  logic                                     loop_rate_rvalid,
    input  rate_row_t                                loop_rate_rdata,
    // loop row bank
    output logic                                     loop_row_req,
    output logic                                     loop_row_we,
    output logic      [        CH_W-1:0]             loop_row_ch,
    output loop_row_t                                loop_row_wdata,
    input  logic                                     loop_row_gnt,
    input  logic                                     loop_row_rvalid,
    input  loop_row_t                                loop_row_rdata,
    // tracking record
    output logic                                     rec_req,
    output logic      [        CH_W-1:0]             rec_ch,
    input  logic                                     rec_gnt,
    input  logic                                     rec_rvalid,
    input  logic      [ TRACK_REC_W-1:0]             rec_rdata,
    // intermediate frequency words
    input  logic      [   NUM_BANDS-1:0][FREQ_W-1:0] csr_if_word
);

  // ===========================================================================
  // Boundaries
  // ===========================================================================
  wb_loop_req_if #(.NUM_CHANNELS(NUM_CHANNELS)) loop_req ();

  wb_bank_if #(.WIDTH(RATE_ROW_W)) loop_rate ();

  wb_bank_if #(.WIDTH(LOOP_ROW_W)) loop_row ();

  wb_rec_rd_if #(.RECORD_W(TRACK_REC_W)) rec ();

  // ===========================================================================
  // Loop requests
  // ===========================================================================
  assign loop_req.req_valid        = loop_req_valid;
  assign loop_req.req_ch           = loop_req_ch;
  assign loop_req.req_carr_applied = loop_req_carr_applied;
  assign loop_req.req_code_applied = loop_req_code_applied;
  assign loop_req.stopping         = loop_stopping;
  assign loop_done_valid           = loop_req.done_valid;
  assign loop_done_ch              = loop_req.done_ch;

  // ===========================================================================
  // Loop banks
  // ===========================================================================
  assign loop_rate_req             = loop_rate.req;
  assign loop_rate_we              = loop_rate.we;
  assign loop_rate_ch              = loop_rate.ch;
  assign loop_rate_wdata           = loop_rate.wdata;
  assign loop_rate.gnt             = loop_rate_gnt;
  assign loop_rate.rvalid          = loop_rate_rvalid;
  assign loop_rate.rdata           = loop_rate_rdata;

  assign loop_row_req              = loop_row.req;
  assign loop_row_we               = loop_row.we;
  assign loop_row_ch               = loop_row.ch;
  assign loop_row_wdata            = loop_row.wdata;
  assign loop_row.gnt              = loop_row_gnt;
  assign loop_row.rvalid           = loop_row_rvalid;
  assign loop_row.rdata            = loop_row_rdata;

  // ===========================================================================
  // Tracking record
  // ===========================================================================
  assign rec_req                   = rec.req;
  assign rec_ch                    = rec.ch;
  assign rec.gnt                   = rec_gnt;
  assign rec.rvalid                = rec_rvalid;
  assign rec.rdata                 = rec_rdata;

  // ===========================================================================
  // Loop assist
  // ===========================================================================
  wb_loop_assist #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS)
  ) u_loop (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (loop_req.loop),
      .rate_port(loop_rate.master),
      .loop_port(loop_row.master),
      .rec      (rec.client),
      .if_word  (csr_if_word)
  );

endmodule
