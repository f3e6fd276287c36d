// =============================================================================
// wb_acq.sv : acquisition unit
// =============================================================================
module wb_acq
  import wb_pkg::*;
  import wb_acq_pkg::*;
#(
    parameter int NUM_BANDS   = 2,
    parameter int CODE_SLOTS  = 36,
    parameter int CODE_ADDR_W = 13
) (
    input logic                clk,
    input logic                rst_n,
          wb_reg_if.slave      regs,
          wb_csr_if.acq        csr,
          wb_snap_if.acq       snap,
          wb_coderam_if.client code
);

  // ===========================================================================
  // Registers and state
  // ===========================================================================
  logic                        start;
  logic                        abort;
  logic                        acq_start;
  logic                        acq_abort;
  acq_state_e                  state;
  // the small build captures band L1 only
  // verilator lint_off UNUSEDSIGNAL
  logic       [ MAX_BANDS-1:0] capture_bands;
  // verilator lint_on UNUSEDSIGNAL
  band_e                       search_band;
  logic                        data_sel;
  logic       [ BLK_IDX_W-1:0] start_blk;
  logic       [    FRAC_W-1:0] code_rate;
  logic       [  PERIOD_W-1:0] hyp_start;
  logic       [    STEP_W-1:0] hyp_step;
  logic       [     HYP_W-1:0] hyp_count;
  logic       [    FREQ_W-1:0] dopp_start;
  logic       [    FREQ_W-1:0] dopp_step;
  logic       [     BIN_W-1:0] dopp_count;
  logic       [ COH_LEN_W-1:0] coh_len;
  logic       [  NONCOH_W-1:0] noncoh;
  logic       [WIN_CODE_W-1:0] win_code;
  logic       [WIN_BINS_W-1:0] win_bins;
  logic       [  PERIOD_W-1:0] period;
  cfg_row_t                    code_cfg;
  logic       [    CHIP_W-1:0] code_len;
  logic                        boc_en;
  logic       [ NUM_BANDS-1:0] snap_complete;
  logic                        capture_done;
  logic                        capture_gap;
  logic                        capture_overflow;
  logic                        search_done;
  logic       [     POW_W-1:0] peak_power;
  logic       [     BIN_W-1:0] peak_bin;
  logic       [     HYP_W-1:0] peak_hyp;
  logic       [     POW_W-1:0] second_power;
  logic       [     BIN_W-1:0] second_bin;
  logic       [     HYP_W-1:0] second_hyp;
  logic       [     SUM_W-1:0] power_sum;

  wb_acq_regs #(
      .NUM_BANDS (NUM_BANDS),
      .CODE_SLOTS(CODE_SLOTS)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs            (regs),
      .head            (csr.head[0]),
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
      .state           (state),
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
      .ev_acq          (csr.ev_acq),
      .ev_acq_error    (csr.ev_acq_error)
  );

  // ===========================================================================
  // Capture and snapshot RAMs
  // ===========================================================================
  logic                        data_valid;
  // the snapshot write strobe is read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic                        snap_we;
  // verilator lint_on UNUSEDSIGNAL
  logic    [   SNAP_BLK_W-1:0] data_block;
  logic                        data_first;
  sample_t [BLOCK_SAMPLES-1:0] samples;

  wb_acq_capture #(
      .NUM_BANDS(NUM_BANDS)
  ) u_capture (
      .clk             (clk),
      .rst_n           (rst_n),
      .snap            (snap),
      .ev_gap          (csr.ev_gap),
      .ev_overflow     (csr.ev_overflow),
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

  // ===========================================================================
  // Code fill and pass phases
  // ===========================================================================
  logic                          fill_ready;
  logic                          buf_we;
  logic        [ BUF_WORD_W-1:0] buf_word;
  logic        [CODE_WORD_W-1:0] buf_wdata;
  logic        [     WARM_W-1:0] warm_blocks;
  logic                          phase_ready;
  logic                          pass_take;
  logic                          pass_new_bin;
  code_phase_t                   pass_phase;

  wb_acq_code_fill #(
      .CODE_ADDR_W(CODE_ADDR_W)
  ) u_fill (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .abort    (abort),
      .cfg      (code_cfg),
      .data_sel (data_sel),
      .code     (code),
      .buf_we   (buf_we),
      .buf_word (buf_word),
      .buf_wdata(buf_wdata),
      .ready    (fill_ready)
  );

  wb_acq_phase u_phase (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (acq_start),
      .abort       (acq_abort),
      .code_rate   (code_rate),
      .code_len    (code_len),
      .hyp_start   (hyp_start),
      .hyp_step    (hyp_step),
      .warm_blocks (warm_blocks),
      .ready       (phase_ready),
      .pass_take   (pass_take),
      .pass_new_bin(pass_new_bin),
      .pass_phase  (pass_phase)
  );

  // ===========================================================================
  // Search control
  // ===========================================================================
  logic search_run;
  logic go;

  assign go = (state == ACQ_SEARCHING) && !search_run && fill_ready && phase_ready && !acq_start;

  always_ff @(posedge clk) begin
    if (!rst_n) search_run <= 1'b0;
    else if (acq_start || acq_abort || search_done) search_run <= 1'b0;
    else if (go) search_run <= 1'b1;
  end

  logic       [STREAMS-1:0]                             lead_valid;
  logic       [STREAMS-1:0]                             lead_first;
  blk_flags_t                                           data_flags;
  pass_ctx_t                                            data_ctx;
  logic       [STREAMS-1:0][FREQ_MULTS-1:0][FREQ_W-1:0] stream_mult;

  wb_acq_seq u_seq (
      .clk         (clk),
      .rst_n       (rst_n),
      .go          (go),
      .abort       (acq_abort),
      .hyp_count   (hyp_count),
      .dopp_count  (dopp_count),
      .coh_len     (coh_len),
      .noncoh      (noncoh),
      .warm_blocks (warm_blocks),
      .dopp_start  (dopp_start),
      .dopp_step   (dopp_step),
      .lead_valid  (lead_valid),
      .lead_first  (lead_first),
      .pass_take   (pass_take),
      .pass_new_bin(pass_new_bin),
      .data_valid  (data_valid),
      .data_block  (data_block),
      .data_first  (data_first),
      .data_flags  (data_flags),
      .data_ctx    (data_ctx),
      .stream_mult (stream_mult)
  );

  // ===========================================================================
  // Replica, mixer and correlators
  // ===========================================================================
  logic       [        STREAMS-1:0][ACQ_CORRELATORS-1:0][BLOCK_SAMPLES-1:0] taps;
  logic                                                                     mix_valid;
  blk_flags_t                                                               mix_flags;
  pass_ctx_t                                                                mix_ctx;
  mix_t       [  BLOCK_SAMPLES-1:0]                                         mix_i;
  mix_t       [  BLOCK_SAMPLES-1:0]                                         mix_q;
  logic                                                                     dump;
  blk_flags_t                                                               dump_flags;
  pass_ctx_t                                                                dump_ctx;
  logic       [ACQ_CORRELATORS-1:0][          COH_W-1:0]                    hold_i;
  logic       [ACQ_CORRELATORS-1:0][          COH_W-1:0]                    hold_q;

  wb_acq_replica u_replica (
      .clk       (clk),
      .buf_we    (buf_we),
      .buf_word  (buf_word),
      .buf_wdata (buf_wdata),
      .code_rate (code_rate),
      .code_len  (code_len),
      .boc_en    (boc_en),
      .hyp_step  (hyp_step),
      .lead_valid(lead_valid),
      .lead_first(lead_first),
      .pass_phase(pass_phase),
      .taps      (taps)
  );

  wb_acq_mix u_mix (
      .clk        (clk),
      .rst_n      (rst_n),
      .data_valid (data_valid),
      .data_first (data_first),
      .data_flags (data_flags),
      .data_ctx   (data_ctx),
      .stream_mult(stream_mult),
      .samples    (samples),
      .mix_valid  (mix_valid),
      .mix_flags  (mix_flags),
      .mix_ctx    (mix_ctx),
      .mix_i      (mix_i),
      .mix_q      (mix_q)
  );

  wb_acq_corr u_corr (
      .clk       (clk),
      .rst_n     (rst_n),
      .mix_valid (mix_valid),
      .mix_flags (mix_flags),
      .mix_ctx   (mix_ctx),
      .mix_i     (mix_i),
      .mix_q     (mix_q),
      .taps      (taps),
      .dump      (dump),
      .dump_flags(dump_flags),
      .dump_ctx  (dump_ctx),
      .hold_i    (hold_i),
      .hold_q    (hold_q)
  );

  // ===========================================================================
  // Power, peaks and sum
  // ===========================================================================
  logic                        cell_valid;
  logic      [      POW_W-1:0] cell_power;
  logic      [HYP_LOCAL_W-1:0] cell_hyp;
  pass_ctx_t                   cell_ctx;

  wb_acq_power u_power (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (!search_run),
      .dump      (dump),
      .dump_flags(dump_flags),
      .dump_ctx  (dump_ctx),
      .hold_i    (hold_i),
      .hold_q    (hold_q),
      .cell_valid(cell_valid),
      .cell_power(cell_power),
      .cell_hyp  (cell_hyp),
      .cell_ctx  (cell_ctx)
  );

  wb_acq_peak u_peak (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (acq_start),
      .hyp_count   (hyp_count),
      .hyp_start   (hyp_start),
      .hyp_step    (hyp_step),
      .period      (period),
      .win_code    (win_code),
      .win_bins    (win_bins),
      .cell_valid  (cell_valid),
      .cell_power  (cell_power),
      .cell_hyp    (cell_hyp),
      .cell_ctx    (cell_ctx),
      .peak_power  (peak_power),
      .peak_bin    (peak_bin),
      .peak_hyp    (peak_hyp),
      .second_power(second_power),
      .second_bin  (second_bin),
      .second_hyp  (second_hyp),
      .power_sum   (power_sum),
      .search_done (search_done)
  );

endmodule
