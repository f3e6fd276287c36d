// =============================================================================
// wb_acq_front_block.sv : acquisition registers, code fill and capture
// =============================================================================
module wb_acq_front_block
  import wb_pkg::*;
  import wb_acq_pkg::*;
#(
    parameter int NUM_BANDS  = wb_cfg_pkg::NUM_BANDS,
    parameter int CODE_SLOTS = wb_cfg_pkg::CODE_SLOTS,

    localparam int CODE_ADDR_W = wb_engine_pkg::CODE_ADDR_W
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // registers
    input  logic                                              regs_req,
    input  logic                                              regs_we,
    input  logic       [      HADDR_W-1:0]                    regs_addr,
    input  logic       [             31:0]                    regs_wdata,
    output logic                                              regs_done,
    output logic                                              regs_err,
    output logic       [             31:0]                    regs_rdata,
    // ingest status
    input  logic       [    NUM_BANDS-1:0][    BLK_IDX_W-1:0] csr_head,
    input  logic       [    NUM_BANDS-1:0]                    csr_ev_overflow,
    input  logic       [    NUM_BANDS-1:0]                    csr_ev_gap,
    output logic                                              csr_ev_acq,
    output logic                                              csr_ev_acq_error,
    // snapshot samples
    input  logic                                              snap_valid,
    input  logic       [    BLK_IDX_W-1:0]                    snap_blk,
    input  sample_t    [    NUM_BANDS-1:0][BLOCK_SAMPLES-1:0] snap_data,
    // code RAM
    output logic                                              code_req,
    output logic       [  CODE_ADDR_W-1:0]                    code_addr,
    input  logic                                              code_gnt,
    input  logic                                              code_rvalid,
    input  logic       [  CODE_WORD_W-1:0]                    code_rdata,
    // search control and configuration
    output logic                                              acq_start,
    output logic                                              acq_abort,
    output acq_state_e                                        acq_state,
    output logic       [       FRAC_W-1:0]                    code_rate,
    output logic       [     PERIOD_W-1:0]                    hyp_start,
    output logic       [       STEP_W-1:0]                    hyp_step,
    output logic       [        HYP_W-1:0]                    hyp_count,
    output logic       [       FREQ_W-1:0]                    dopp_start,
    output logic       [       FREQ_W-1:0]                    dopp_step,
    output logic       [        BIN_W-1:0]                    dopp_count,
    output logic       [    COH_LEN_W-1:0]                    coh_len,
    output logic       [     NONCOH_W-1:0]                    noncoh,
    output logic       [   WIN_CODE_W-1:0]                    win_code,
    output logic       [   WIN_BINS_W-1:0]                    win_bins,
    output logic       [     PERIOD_W-1:0]                    period,
    output logic       [       CHIP_W-1:0]                    code_len,
    output logic                                              boc_en,
    // search results
    input  logic                                              search_done,
    input  logic       [        POW_W-1:0]                    peak_power,
    input  logic       [        BIN_W-1:0]                    peak_bin,
    input  logic       [        HYP_W-1:0]                    peak_hyp,
    input  logic       [        POW_W-1:0]                    second_power,
    input  logic       [        BIN_W-1:0]                    second_bin,
    input  logic       [        HYP_W-1:0]                    second_hyp,
    input  logic       [        SUM_W-1:0]                    power_sum,
    // code buffer writes
    output logic                                              fill_ready,
    output logic                                              buf_we,
    output logic       [   BUF_WORD_W-1:0]                    buf_word,
    output logic       [  CODE_WORD_W-1:0]                    buf_wdata,
    // snapshot replay
    input  logic                                              data_valid,
    input  logic       [   SNAP_BLK_W-1:0]                    data_block,
    output sample_t    [BLOCK_SAMPLES-1:0]                    samples
);

  // ===========================================================================
  // Boundaries
  // ===========================================================================
  wb_reg_if regs ();

  wb_snap_if #(.NUM_BANDS(NUM_BANDS)) snap ();

  wb_coderam_if #(.ADDR_W(CODE_ADDR_W)) code ();

  // ===========================================================================
  // Registers
  // ===========================================================================
  assign regs.req    = regs_req;
  assign regs.we     = regs_we;
  assign regs.addr   = regs_addr;
  assign regs.wdata  = regs_wdata;
  assign regs_done   = regs.done;
  assign regs_err    = regs.err;
  assign regs_rdata  = regs.rdata;

  // ===========================================================================
  // Snapshot samples
  // ===========================================================================
  assign snap.valid  = snap_valid;
  assign snap.blk    = snap_blk;
  assign snap.data   = snap_data;

  // ===========================================================================
  // Code RAM
  // ===========================================================================
  assign code.gnt    = code_gnt;
  assign code.rvalid = code_rvalid;
  assign code.rdata  = code_rdata;
  assign code_req    = code.req;
  assign code_addr   = code.addr;

  // ===========================================================================
  // Units
  // ===========================================================================
  logic     [MAX_BANDS-1:0] capture_bands;
  band_e                    search_band;
  logic                     data_sel;
  logic     [BLK_IDX_W-1:0] start_blk;
  logic     [NUM_BANDS-1:0] snap_complete;
  logic                     capture_done;
  logic                     capture_gap;
  logic                     capture_overflow;
  logic                     start;
  logic                     abort;
  cfg_row_t                 code_cfg;
  // the snapshot write strobe feeds the unit's checker only
  logic                     snap_we;

  wb_acq_regs #(
      .NUM_BANDS (NUM_BANDS),
      .CODE_SLOTS(CODE_SLOTS)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs            (regs.slave),
      .head            (csr_head[0]),
      .snap_complete   (snap_complete),
      .capture_done    (capture_done),
      .capture_gap     (capture_gap),
      .capture_overflow(capture_overflow),
      .search_done     (search_done),
      .peak_power      (peak_power),
      .peak_bin        (peak_bin),
      .peak_hyp        (peak_hyp),
      .second_power    (second_power),
      .second_bin      (second_bin),
      .second_hyp      (second_hyp),
      .power_sum       (power_sum),
      .start           (start),
      .abort           (abort),
      .start_q         (acq_start),
      .abort_q         (acq_abort),
      .state           (acq_state),
      .capture_bands   (capture_bands),
      .search_band     (search_band),
      .data_sel        (data_sel),
      .start_blk       (start_blk),
      .code_rate       (code_rate),
      .hyp_start       (hyp_start),
      .hyp_step        (hyp_step),
      .hyp_count       (hyp_count),
      .dopp_start      (dopp_start),
      .dopp_step       (dopp_step),
      .dopp_count      (dopp_count),
      .coh_len         (coh_len),
      .noncoh          (noncoh),
      .win_code        (win_code),
      .win_bins        (win_bins),
      .period          (period),
      .code_cfg        (code_cfg),
      .code_len        (code_len),
      .boc_en          (boc_en),
      .ev_acq          (csr_ev_acq),
      .ev_acq_error    (csr_ev_acq_error)
  );

  wb_acq_capture #(
      .NUM_BANDS(NUM_BANDS)
  ) u_capture (
      .clk             (clk),
      .rst_n           (rst_n),
      .snap            (snap.acq),
      .ev_gap          (csr_ev_gap),
      .ev_overflow     (csr_ev_overflow),
      .start           (start),
      .abort           (abort),
      .capture_bands   (capture_bands[NUM_BANDS-1:0]),
      .start_blk       (start_blk),
      .capture_done    (capture_done),
      .capture_gap     (capture_gap),
      .capture_overflow(capture_overflow),
      .snap_complete   (snap_complete),
      .snap_we         (snap_we),
      .rd_en           (data_valid),
      .rd_band         (search_band),
      .rd_block        (data_block),
      .rd_data         (samples)
  );

  wb_acq_code_fill #(
      .CODE_ADDR_W(CODE_ADDR_W)
  ) u_fill (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .abort    (abort),
      .cfg      (code_cfg),
      .data_sel (data_sel),
      .code     (code.client),
      .buf_we   (buf_we),
      .buf_word (buf_word),
      .buf_wdata(buf_wdata),
      .ready    (fill_ready)
  );

endmodule
