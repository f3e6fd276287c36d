// =============================================================================
// wb_engine_block.sv : correlator engine with flat ports for layout
// =============================================================================
module wb_engine_block
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = wb_cfg_pkg::NUM_CHANNELS,
    parameter int NUM_ARMS     = wb_cfg_pkg::NUM_ARMS,
    parameter int NUM_BANDS    = wb_cfg_pkg::NUM_BANDS,
    parameter int CODE_SLOTS   = wb_cfg_pkg::CODE_SLOTS,

    localparam int CODE_ADDR_W = wb_engine_pkg::CODE_ADDR_W,
    localparam int ACC_ROW_W   = NUM_ARMS * 2 * ACC_W,
    localparam int TRACK_ARMS  = (NUM_ARMS > 3) ? NUM_ARMS - 1 : NUM_ARMS,
    localparam int TRACK_VAL_W = TRACK_ARMS * 2 * ACC_W,
    localparam int DATA_VAL_W  = 2 * ACC_W
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // visit
    input  logic                                         visit_start_valid,
    output logic                                         visit_start_ready,
    input  logic      [         CH_W-1:0]                visit_start_ch,
    input  logic      [  VISIT_CNT_W-1:0]                visit_start_nblk,
    input  cfg_row_t                                     visit_start_cfg,
    input  rate_row_t                                    visit_start_rate,
    input  dyn_row_t                                     visit_start_dyn,
    input  logic      [    ACC_ROW_W-1:0]                visit_start_acc,
    input  sec_row_t                                     visit_start_sec,
    input  logic      [ NUM_CHANNELS-1:0]                visit_stop_mask,
    output logic                                         visit_blk_valid,
    output logic      [         CH_W-1:0]                visit_blk_ch,
    output logic      [    BLK_IDX_W-1:0]                visit_blk_idx,
    output logic                                         visit_end_valid,
    output logic      [         CH_W-1:0]                visit_end_ch,
    output logic      [  VISIT_CNT_W-1:0]                visit_end_nblk,
    output logic                                         visit_end_track_dump,
    output logic                                         visit_end_stopped,
    output logic      [    BLK_IDX_W-1:0]                visit_end_dump_blk,
    output dyn_row_t                                     visit_end_dyn,
    output logic      [    ACC_ROW_W-1:0]                visit_end_acc,
    // sample ring
    output logic                                         ring_rd_en,
    output band_e                                        ring_rd_band,
    output logic      [  RING_ADDR_W-1:0]                ring_rd_addr,
    input  sample_t   [BLOCK_SAMPLES-1:0]                ring_rd_data,
    input  logic      [    NUM_BANDS-1:0][BLK_IDX_W-1:0] ring_head,
    // code RAM
    output logic                                         code_req,
    output logic      [  CODE_ADDR_W-1:0]                code_addr,
    input  logic                                         code_gnt,
    input  logic                                         code_rvalid,
    input  logic      [  CODE_WORD_W-1:0]                code_rdata,
    // dump
    output logic                                         dump_ch_valid,
    output logic      [         CH_W-1:0]                dump_ch,
    output logic                                         dump_track_valid,
    output dump_hdr_t                                    dump_track_hdr,
    output logic      [  TRACK_VAL_W-1:0]                dump_track_vals,
    output logic                                         dump_data_valid,
    output dump_hdr_t                                    dump_data_hdr,
    output logic      [   DATA_VAL_W-1:0]                dump_data_vals,
    // measurement
    input  logic      [    BLK_IDX_W-1:0]                meas_blk,
    input  logic      [ SAMPLE_OFS_W-1:0]                meas_sample,
    input  logic      [ NUM_CHANNELS-1:0]                meas_pending,
    output logic                                         meas_code_valid,
    output logic      [         CH_W-1:0]                meas_code_ch,
    output logic                                         meas_rec_valid,
    output logic      [         CH_W-1:0]                meas_rec_ch,
    output logic                                         meas_rec_code_valid,
    output logic      [       CHIP_W-1:0]                meas_rec_chip,
    output logic      [       FRAC_W-1:0]                meas_rec_frac,
    output logic      [    SEC_IDX_W-1:0]                meas_rec_sec_idx,
    output logic      [   PRIM_CNT_W-1:0]                meas_rec_prim_cnt,
    output logic      [      CYCLE_W-1:0]                meas_rec_cycles,
    output logic      [      PHASE_W-1:0]                meas_rec_phase
);

  // ===========================================================================
  // Boundaries
  // ===========================================================================
  wb_visit_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS)
  ) visit ();

  wb_ring_rd_if #(.NUM_BANDS(NUM_BANDS)) ring ();

  wb_coderam_if #(.ADDR_W(CODE_ADDR_W)) code ();

  wb_dump_if #(.NUM_ARMS(NUM_ARMS)) dump ();

  wb_meas_if #(.NUM_CHANNELS(NUM_CHANNELS)) meas ();

  // ===========================================================================
  // Visit
  // ===========================================================================
  assign visit.start_valid    = visit_start_valid;
  assign visit.start_ch       = visit_start_ch;
  assign visit.start_nblk     = visit_start_nblk;
  assign visit.start_cfg      = visit_start_cfg;
  assign visit.start_rate     = visit_start_rate;
  assign visit.start_dyn      = visit_start_dyn;
  assign visit.start_acc      = visit_start_acc;
  assign visit.start_sec      = visit_start_sec;
  assign visit.stop_mask      = visit_stop_mask;
  assign visit_start_ready    = visit.start_ready;
  assign visit_blk_valid      = visit.blk_valid;
  assign visit_blk_ch         = visit.blk_ch;
  assign visit_blk_idx        = visit.blk_idx;
  assign visit_end_valid      = visit.end_valid;
  assign visit_end_ch         = visit.end_ch;
  assign visit_end_nblk       = visit.end_nblk;
  assign visit_end_track_dump = visit.end_track_dump;
  assign visit_end_stopped    = visit.end_stopped;
  assign visit_end_dump_blk   = visit.end_dump_blk;
  assign visit_end_dyn        = visit.end_dyn;
  assign visit_end_acc        = visit.end_acc;

  // ===========================================================================
  // Sample ring
  // ===========================================================================
  assign ring.rd_data         = ring_rd_data;
  assign ring.head            = ring_head;
  assign ring_rd_en           = ring.rd_en;
  assign ring_rd_band         = ring.rd_band;
  assign ring_rd_addr         = ring.rd_addr;

  // ===========================================================================
  // Code RAM
  // ===========================================================================
  assign code.gnt             = code_gnt;
  assign code.rvalid          = code_rvalid;
  assign code.rdata           = code_rdata;
  assign code_req             = code.req;
  assign code_addr            = code.addr;

  // ===========================================================================
  // Dump
  // ===========================================================================
  assign dump_ch_valid        = dump.ch_valid;
  assign dump_ch              = dump.ch;
  assign dump_track_valid     = dump.track_valid;
  assign dump_track_hdr       = dump.track_hdr;
  assign dump_track_vals      = dump.track_vals;
  assign dump_data_valid      = dump.data_valid;
  assign dump_data_hdr        = dump.data_hdr;
  assign dump_data_vals       = dump.data_vals;

  // ===========================================================================
  // Measurement
  // ===========================================================================
  assign meas.blk             = meas_blk;
  assign meas.sample          = meas_sample;
  assign meas.pending         = meas_pending;
  assign meas_code_valid      = meas.code_valid;
  assign meas_code_ch         = meas.code_ch;
  assign meas_rec_valid       = meas.rec_valid;
  assign meas_rec_ch          = meas.rec_ch;
  assign meas_rec_code_valid  = meas.rec_code_valid;
  assign meas_rec_chip        = meas.rec_chip;
  assign meas_rec_frac        = meas.rec_frac;
  assign meas_rec_sec_idx     = meas.rec_sec_idx;
  assign meas_rec_prim_cnt    = meas.rec_prim_cnt;
  assign meas_rec_cycles      = meas.rec_cycles;
  assign meas_rec_phase       = meas.rec_phase;

  // ===========================================================================
  // Engine
  // ===========================================================================
  wb_engine #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS),
      .CODE_SLOTS  (CODE_SLOTS)
  ) u_engine (
      .clk  (clk),
      .rst_n(rst_n),
      .visit(visit.engine),
      .ring (ring.engine),
      .code (code.client),
      .dump (dump.engine),
      .meas (meas.engine)
  );

endmodule
