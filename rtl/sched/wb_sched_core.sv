// =============================================================================
// wb_sched_core.sv : channel scheduler without its bank macros
// =============================================================================
module wb_sched_core
  import wb_pkg::*;
#(
    parameter  int NUM_CHANNELS = 64,
    parameter  int NUM_ARMS     = 6,
    parameter  int NUM_BANDS    = 2,
    parameter  int CODE_SLOTS   = 36,
    parameter  int VISIT_LEN    = wb_pkg::VISIT_MAX,
    parameter  int HALT_LAG     = wb_pkg::OVERRUN_LAG,
    parameter  int POS_BITS     = wb_pkg::POS_W,
    parameter  int AHEAD_MAX    = wb_pkg::FUTURE_LIMIT,
    parameter  int WB_DEPTH     = 4,
    localparam int LAG_W        = $clog2(HALT_LAG)
) (
    input logic                clk,
    input logic                rst_n,
          wb_visit_if.sched    visit,
          wb_csr_if.sched      csr,
          wb_reg_if.slave      regs,
          wb_bank_if.bank      loop_rate,
          wb_bank_if.bank      loop_row,
          wb_loop_req_if.sched loop_req,
          wb_meas_if.sched     meas,
          wb_bank_if.master    bank_cfg,
          wb_bank_if.master    bank_rate,
          wb_bank_if.master    bank_dyn,
          wb_bank_if.master    bank_shadow,
          wb_bank_if.master    bank_loop,
          wb_bank_if.master    bank_sec
);

  localparam int STORE_ROW_W = dyn_store_w(NUM_ARMS) + acc_row_w(NUM_ARMS);
  localparam int IDX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  // ---------------------------------------------------------------------------
  // Internal connections
  // ---------------------------------------------------------------------------
  wb_bank_if #(.WIDTH(CFG_ROW_W)) eng_cfg ();
  wb_bank_if #(.WIDTH(RATE_ROW_W)) eng_rate ();
  wb_bank_if #(.WIDTH(STORE_ROW_W)) eng_dyn ();
  wb_bank_if #(.WIDTH(SHADOW_ROW_W)) eng_shadow ();
  wb_bank_if #(.WIDTH(LOOP_ROW_W)) eng_loop ();
  wb_bank_if #(.WIDTH(SEC_ROW_W)) eng_sec ();
  wb_bank_word_if host_word ();

  wb_visit_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS)
  ) visit_unit ();

  own_state_e  [ NUM_CHANNELS-1:0]               own;
  logic        [ NUM_CHANNELS-1:0]               stopping;
  logic        [ NUM_CHANNELS-1:0]               commit;
  logic        [ NUM_CHANNELS-1:0]               waiting;
  chan_cause_e [ NUM_CHANNELS-1:0]               cause;
  band_e       [ NUM_CHANNELS-1:0]               band;
  logic        [ NUM_CHANNELS-1:0][POS_BITS-1:0] pos;
  logic        [ NUM_CHANNELS-1:0][POS_BITS-1:0] meas_pos;
  logic        [    NUM_BANDS-1:0][POS_BITS-1:0] head_next;
  logic        [ NUM_CHANNELS-1:0]               eligible;
  logic        [ NUM_CHANNELS-1:0][   LAG_W-1:0] lag_key;
  logic        [ NUM_CHANNELS-1:0]               buffered;

  logic                                          cand_valid;
  logic        [         CH_W-1:0]               cand_ch;
  logic        [        LAG_W-1:0]               cand_key;

  logic                                          enable_valid;
  logic        [         CH_W-1:0]               enable_ch;
  logic                                          enable_ok;
  chan_cause_e                                   enable_cause;
  logic        [     POS_BITS-1:0]               enable_pos;
  band_e                                         enable_band;
  logic                                          disable_valid;
  logic        [         CH_W-1:0]               disable_ch;
  logic                                          commit_valid;
  logic        [         CH_W-1:0]               commit_ch;
  logic                                          hold_valid;
  logic        [         CH_W-1:0]               hold_ch;

  logic                                          select_valid;
  logic        [         CH_W-1:0]               select_ch;
  logic                                          finish_valid;
  logic        [         CH_W-1:0]               finish_ch;
  logic        [  VISIT_CNT_W-1:0]               finish_nblk;
  logic                                          finish_dump;
  logic                                          land_valid;
  logic        [         CH_W-1:0]               land_ch;
  logic                                          land_dump;
  logic                                          land_applied;
  logic                                          land_band_we;
  band_e                                         land_band;

  logic        [COMMIT_MASK_W-1:0]               land_mask;

  // ---------------------------------------------------------------------------
  // Channel status
  // ---------------------------------------------------------------------------
  wb_sched_status #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANDS   (NUM_BANDS),
      .POS_BITS    (POS_BITS),
      .HALT_LAG    (HALT_LAG)
  ) u_status (
      .clk          (clk),
      .rst_n        (rst_n),
      .head         (csr.head),
      .threshold    (csr.threshold),
      .head_next    (head_next),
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
      .select_valid (select_valid),
      .select_ch    (select_ch),
      .finish_valid (finish_valid),
      .finish_ch    (finish_ch),
      .finish_nblk  (finish_nblk),
      .finish_dump  (finish_dump),
      .land_valid   (land_valid),
      .land_ch      (land_ch),
      .land_dump    (land_dump),
      .land_applied (land_applied),
      .land_band_we (land_band_we),
      .land_band    (land_band),
      .buffered     (buffered),
      .done_valid   (loop_req.done_valid),
      .done_ch      (loop_req.done_ch),
      .eligible     (eligible),
      .lag_key      (lag_key),
      .cand_valid   (cand_valid),
      .cand_key     (cand_key),
      .own          (own),
      .stopping     (stopping),
      .commit       (commit),
      .waiting      (waiting),
      .cause        (cause),
      .band         (band),
      .pos          (pos),
      .host_active  (csr.active),
      .meas_active  (meas.active),
      .meas_overrun (meas.overrun),
      .meas_pos     (meas_pos),
      .loop_stopping(loop_req.stopping),
      .worst_lag_clr(csr.worst_lag_clr),
      .worst_lag    (csr.worst_lag),
      .lag_sample   (csr.worst_lag_sample),
      .overrun_event(csr.ev_overrun)
  );

  // status seen by the measurement unit
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_meas
    assign meas.pos[c] = POS_W'(meas_pos[c]);
  end

  // ---------------------------------------------------------------------------
  // Deadline selection
  // ---------------------------------------------------------------------------
  wb_sched_select #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .KEY_W       (LAG_W)
  ) u_select (
      .clk       (clk),
      .rst_n     (rst_n),
      .eligible  (eligible),
      .key       (lag_key),
      .cand_valid(cand_valid),
      .cand_ch   (cand_ch),
      .cand_key  (cand_key)
  );

  // ---------------------------------------------------------------------------
  // Visits and write-back
  // ---------------------------------------------------------------------------
  wb_sched_visit #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS),
      .POS_BITS    (POS_BITS),
      .VISIT_LEN   (VISIT_LEN),
      .HALT_LAG    (HALT_LAG),
      .WB_DEPTH    (WB_DEPTH)
  ) u_visit (
      .clk         (clk),
      .rst_n       (rst_n),
      .cand_valid  (cand_valid),
      .cand_ch     (cand_ch),
      .own         (own),
      .stopping    (stopping),
      .commit      (commit),
      .band        (band),
      .pos         (pos),
      .head_next   (head_next),
      .hold_valid  (hold_valid),
      .hold_ch     (hold_ch),
      .visit       (visit_unit.sched),
      .select_valid(select_valid),
      .select_ch   (select_ch),
      .finish_valid(finish_valid),
      .finish_ch   (finish_ch),
      .finish_nblk (finish_nblk),
      .finish_dump (finish_dump),
      .land_valid  (land_valid),
      .land_ch     (land_ch),
      .land_dump   (land_dump),
      .land_applied(land_applied),
      .land_mask   (land_mask),
      .land_band_we(land_band_we),
      .land_band   (land_band),
      .buffered    (buffered),
      .cfg_port    (eng_cfg.master),
      .rate_port   (eng_rate.master),
      .dyn_port    (eng_dyn.master),
      .shadow_port (eng_shadow.master),
      .loop_port   (eng_loop.master),
      .sec_port    (eng_sec.master)
  );

  // ---------------------------------------------------------------------------
  // Visit port
  // ---------------------------------------------------------------------------
  assign visit.start_valid         = visit_unit.start_valid;
  assign visit.start_ch            = visit_unit.start_ch;
  assign visit.start_nblk          = visit_unit.start_nblk;
  assign visit.start_cfg           = visit_unit.start_cfg;
  assign visit.start_rate          = visit_unit.start_rate;
  assign visit.start_dyn           = visit_unit.start_dyn;
  assign visit.start_acc           = visit_unit.start_acc;
  assign visit.start_sec           = visit_unit.start_sec;
  assign visit.stop_mask           = visit_unit.stop_mask;
  assign visit_unit.start_ready    = visit.start_ready;
  assign visit_unit.blk_valid      = visit.blk_valid;
  assign visit_unit.blk_ch         = visit.blk_ch;
  assign visit_unit.blk_idx        = visit.blk_idx;
  assign visit_unit.end_valid      = visit.end_valid;
  assign visit_unit.end_ch         = visit.end_ch;
  assign visit_unit.end_nblk       = visit.end_nblk;
  assign visit_unit.end_track_dump = visit.end_track_dump;
  assign visit_unit.end_stopped    = visit.end_stopped;
  assign visit_unit.end_dump_blk   = visit.end_dump_blk;
  assign visit_unit.end_dyn        = visit.end_dyn;
  assign visit_unit.end_acc        = visit.end_acc;

  // ---------------------------------------------------------------------------
  // Loop requests
  // ---------------------------------------------------------------------------
  // The request follows the landing by one cycle, so the loop assist never
  // reads a row before the dump's write-back and shadow apply are in it.
  logic            post_q;
  logic [CH_W-1:0] post_ch_q;
  logic            post_carr_q;
  logic            post_code_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_q <= 1'b0;
    end else begin
      post_q <= land_valid && land_dump && !stopping[land_ch[IDX_W-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    if (land_valid) begin
      post_ch_q   <= land_ch;
      post_carr_q <= land_applied && land_mask[GRP_CARR_FREQ];
      post_code_q <= land_applied && land_mask[GRP_CODE_RATE];
    end
  end

  assign loop_req.req_valid        = post_q;
  assign loop_req.req_ch           = post_ch_q;
  assign loop_req.req_carr_applied = post_carr_q;
  assign loop_req.req_code_applied = post_code_q;

  // ---------------------------------------------------------------------------
  // State bank access
  // ---------------------------------------------------------------------------
  wb_state_access #(
      .NUM_ARMS(NUM_ARMS)
  ) u_access (
      .clk        (clk),
      .rst_n      (rst_n),
      .eng_cfg    (eng_cfg.bank),
      .eng_rate   (eng_rate.bank),
      .eng_dyn    (eng_dyn.bank),
      .eng_shadow (eng_shadow.bank),
      .eng_loop   (eng_loop.bank),
      .eng_sec    (eng_sec.bank),
      .host       (host_word.bank),
      .loop_rate  (loop_rate),
      .loop_row   (loop_row),
      .bank_cfg   (bank_cfg),
      .bank_rate  (bank_rate),
      .bank_dyn   (bank_dyn),
      .bank_shadow(bank_shadow),
      .bank_loop  (bank_loop),
      .bank_sec   (bank_sec)
  );

  // ---------------------------------------------------------------------------
  // Channel page
  // ---------------------------------------------------------------------------
  wb_chan_regs #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS),
      .CODE_SLOTS  (CODE_SLOTS),
      .POS_BITS    (POS_BITS),
      .HALT_LAG    (HALT_LAG),
      .AHEAD_MAX   (AHEAD_MAX)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs         (regs),
      .bank         (host_word.master),
      .head         (csr.head),
      .own          (own),
      .stopping     (stopping),
      .meas_pending (meas.pending),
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
