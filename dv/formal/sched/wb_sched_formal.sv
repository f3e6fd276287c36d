// =============================================================================
// wb_sched_formal.sv : scheduler core in a free engine and host environment
// =============================================================================
module wb_sched_formal
  import wb_pkg::*;
#(
    parameter  int NUM_CHANNELS = 4,
    parameter  int NUM_ARMS     = 3,
    parameter  int VISIT_LEN    = 4,
    parameter  int HALT_LAG     = 12,
    parameter  int POS_BITS     = 6,
    parameter  int AHEAD_MAX    = 8,
    parameter  int WB_DEPTH     = 2,
    // the engine's end pipeline holds at most two ended visits unreported
    parameter  int END_HELD     = 2,
    parameter  int THRESH_MAX   = 3,
    // leaves of the selection tree, which set its register stages: 16 for
    // the two stages of the small build, 64 for the three of the large one
    parameter  int SELECT_WIDTH = NUM_CHANNELS,
    // the head never runs this far past a channel, because the ring keeps 12
    // blocks past the halt lag readable, as in the builds
    parameter  int LAG_CAP      = HALT_LAG + 12,
    localparam int LAG_W        = $clog2(HALT_LAG),
    localparam int IDX_W        = $clog2(NUM_CHANNELS),
    localparam int ACC_ROW_W    = NUM_ARMS * 2 * ACC_W,
    localparam int DYN_ACC_W    = DYN_ROW_W + ACC_ROW_W,
    localparam int STORE_ROW_W  = dyn_store_w(NUM_ARMS) + ACC_ROW_W,
    // positions stay within a window of the head, so low bits identify them
    localparam int TRACK_W      = POS_BITS + 2
) (
    input logic clk,

    // time base and host commands
    input logic                head_step,
    input logic [THRESH_W-1:0] any_threshold,
    input logic                any_enable,
    input logic [   IDX_W-1:0] any_enable_ch,
    input logic                any_enable_ok,
    input logic [ TRACK_W-1:0] any_start,
    input logic                any_disable,
    input logic [   IDX_W-1:0] any_disable_ch,
    input logic                any_commit,
    input logic [   IDX_W-1:0] any_commit_ch,
    input logic [ TRACK_W-1:0] any_target,
    input logic                any_hold,
    input logic [   IDX_W-1:0] any_hold_ch,
    input logic                any_worst_clr,

    // engine
    input logic any_ready,
    input logic any_issue,
    input logic any_dump,
    input logic any_end_go,

    // loop assist
    input logic             any_loop_done,
    input logic [IDX_W-1:0] any_loop_done_ch,

    // bank contents that the properties do not follow
    input logic        [DYN_ACC_W-1:0] any_row,
    input cfg_row_t                    any_cfg,
    input rate_row_t                   any_rate,
    input shadow_row_t                 any_shadow,
    input loop_row_t                   any_loop,
    input sec_row_t                    any_sec
);

  localparam int TREE_DELAY = ($clog2(SELECT_WIDTH) + 1) / 2;
  localparam int SELECT_BOUND = TREE_DELAY + 2;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  wb_visit_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS)
  ) visit ();

  wb_bank_if #(.WIDTH(CFG_ROW_W)) cfg_port ();
  wb_bank_if #(.WIDTH(RATE_ROW_W)) rate_port ();
  wb_bank_if #(.WIDTH(STORE_ROW_W)) dyn_port ();
  wb_bank_if #(.WIDTH(SHADOW_ROW_W)) shadow_port ();
  wb_bank_if #(.WIDTH(LOOP_ROW_W)) loop_port ();
  wb_bank_if #(.WIDTH(SEC_ROW_W)) sec_port ();

  logic        [      TRACK_W-1:0]               head;
  logic        [     THRESH_W-1:0]               threshold;
  logic        [              0:0][POS_BITS-1:0] head_next;
  own_state_e  [ NUM_CHANNELS-1:0]               own;
  logic        [ NUM_CHANNELS-1:0]               stopping;
  logic        [ NUM_CHANNELS-1:0]               commit;
  logic        [ NUM_CHANNELS-1:0]               waiting;
  chan_cause_e [ NUM_CHANNELS-1:0]               cause;
  band_e       [ NUM_CHANNELS-1:0]               band;
  logic        [ NUM_CHANNELS-1:0][POS_BITS-1:0] pos;
  logic        [ NUM_CHANNELS-1:0]               eligible;
  logic        [ NUM_CHANNELS-1:0][   LAG_W-1:0] lag_key;
  logic        [ NUM_CHANNELS-1:0]               buffered;
  logic        [     POS_BITS-1:0]               worst_lag;
  logic        [     POS_BITS-1:0]               lag_sample;
  logic                                          overrun_event;
  logic                                          cand_valid;
  logic        [         CH_W-1:0]               cand_ch;
  logic        [        LAG_W-1:0]               cand_key;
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
  logic                                          enable_valid;
  logic                                          disable_valid;
  logic                                          commit_valid;
  logic        [        IDX_W-1:0]               commit_ch;
  logic                                          hold_valid;
  logic        [        IDX_W-1:0]               hold_ch;

  logic        [COMMIT_MASK_W-1:0]               land_mask;
  logic                                          loop_done;
  logic        [ NUM_CHANNELS-1:0]               loop_owed_q;

  wb_sched_status #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANDS   (1),
      .POS_BITS    (POS_BITS),
      .HALT_LAG    (HALT_LAG)
  ) u_status (
      .clk          (clk),
      .rst_n        (rst_n),
      .head         (BLK_IDX_W'(head)),
      .threshold    (threshold),
      .head_next    (head_next),
      .enable_valid (enable_valid),
      .enable_ch    (CH_W'(any_enable_ch)),
      .enable_ok    (any_enable_ok),
      .enable_cause (CAUSE_START_BLK),
      .enable_pos   (any_start[POS_BITS-1:0]),
      .enable_band  (BAND_L1),
      .disable_valid(disable_valid),
      .disable_ch   (CH_W'(any_disable_ch)),
      .commit_valid (commit_valid),
      .commit_ch    (CH_W'(commit_ch)),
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
      .done_valid   (loop_done),
      .done_ch      (CH_W'(any_loop_done_ch)),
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
      .worst_lag_clr(any_worst_clr),
      .worst_lag    (worst_lag),
      .lag_sample   (lag_sample),
      .overrun_event(overrun_event)
  );

  // Leaves past the harness channels are never eligible.
  logic [SELECT_WIDTH-1:0]            tree_eligible;
  logic [SELECT_WIDTH-1:0][LAG_W-1:0] tree_key;

  assign tree_eligible = SELECT_WIDTH'(eligible);
  assign tree_key      = (SELECT_WIDTH * LAG_W)'(lag_key);

  wb_sched_select #(
      .NUM_CHANNELS(SELECT_WIDTH),
      .KEY_W       (LAG_W)
  ) u_select (
      .clk       (clk),
      .rst_n     (rst_n),
      .eligible  (tree_eligible),
      .key       (tree_key),
      .cand_valid(cand_valid),
      .cand_ch   (cand_ch),
      .cand_key  (cand_key)
  );

  wb_sched_visit #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (1),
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
      .hold_ch     (CH_W'(hold_ch)),
      .visit       (visit.sched),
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
      .cfg_port    (cfg_port.master),
      .rate_port   (rate_port.master),
      .dyn_port    (dyn_port.master),
      .shadow_port (shadow_port.master),
      .loop_port   (loop_port.master),
      .sec_port    (sec_port.master)
  );

  // ---------------------------------------------------------------------------
  // Loop assist
  // ---------------------------------------------------------------------------
  // A channel whose dump landed while it was running is owed a done, which
  // comes at any later time.
  assign loop_done = any_loop_done && loop_owed_q[any_loop_done_ch];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_owed_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (land_valid && land_dump && !stopping[c] && (land_ch == CH_W'(c)))
          loop_owed_q[c] <= 1'b1;
        else if (loop_done && (any_loop_done_ch == IDX_W'(c))) loop_owed_q[c] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Time base and host
  // ---------------------------------------------------------------------------
  // Enables follow the checks of the channel page: only an inactive channel,
  // with a start block inside the limits. The host wrote the start block into
  // the dynamic row before the enable. The check uses a head up to two cycles
  // old, so a start block HALT_LAG behind the present head can pass.
  logic [TRACK_W-1:0] start_ahead;
  logic [TRACK_W-1:0] start_behind;
  logic               start_legal;

  assign start_ahead = any_start - head;
  assign start_behind = head - any_start;
  assign start_legal = (start_ahead <= TRACK_W'(AHEAD_MAX)) || (start_behind <= TRACK_W'(HALT_LAG));

  assign enable_valid  = rst_n && any_enable && (own[any_enable_ch] == OWN_INACTIVE)
                         && (!any_enable_ok || start_legal);
  assign disable_valid = rst_n && any_disable;

  // The channel page holds a channel from its COMMIT check to the store. A
  // passed check is modelled from the check cycle, which takes the target,
  // and any_commit stores it in a later cycle. Holds of failed checks come
  // from any_hold.
  logic               check_now;
  logic               store_now;
  logic               cmt_q;
  logic [  IDX_W-1:0] cmt_ch_q;
  logic [TRACK_W-1:0] cmt_target_q;
  logic [TRACK_W-1:0] cmt_head_q;

  assign check_now    = rst_n && any_commit && !cmt_q;
  assign store_now    = rst_n && any_commit && cmt_q;
  assign commit_valid = store_now;
  assign commit_ch    = cmt_ch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmt_q <= 1'b0;
    end else begin
      if (check_now) begin
        cmt_q        <= 1'b1;
        cmt_ch_q     <= any_commit_ch;
        cmt_target_q <= any_target;
        cmt_head_q   <= head;
      end else if (store_now) begin
        cmt_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (check_now) begin
      hold_valid = 1'b1;
      hold_ch    = any_commit_ch;
    end else if (cmt_q && !store_now) begin
      hold_valid = 1'b1;
      hold_ch    = cmt_ch_q;
    end else begin
      hold_valid = any_hold;
      hold_ch    = any_hold_ch;
    end
  end

  logic [TRACK_W-1:0] head_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head      <= '0;
      head_prev <= '0;
      threshold <= THRESH_W'(1);
    end else begin
      head_prev <= head;
      head <= head + TRACK_W'(head_step);
      if ((any_threshold != '0) && (any_threshold <= THRESH_W'(THRESH_MAX)))
        threshold <= any_threshold;
    end
  end

  // ---------------------------------------------------------------------------
  // Banks: only the position of the dynamic row is kept
  // ---------------------------------------------------------------------------
  logic [TRACK_W-1:0] bank_pos[NUM_CHANNELS];
  logic [TRACK_W-1:0] bank_rd_pos;

  always_ff @(posedge clk) begin
    if (enable_valid && any_enable_ok) bank_pos[any_enable_ch] <= any_start;
    if (dyn_port.req && dyn_port.we)
      bank_pos[dyn_port.ch[IDX_W-1:0]] <= dyn_port.wdata[TRACK_W-1:0];
    if (dyn_port.req && !dyn_port.we) bank_rd_pos <= bank_pos[dyn_port.ch[IDX_W-1:0]];
  end

  assign dyn_port.rdata     = {any_row[STORE_ROW_W-1:TRACK_W], bank_rd_pos};
  assign cfg_port.rdata     = any_cfg;
  assign rate_port.rdata    = any_rate;
`ifndef PROVE_SHADOW
  assign shadow_port.rdata  = any_shadow;
`endif
  assign loop_port.rdata    = any_loop;
  assign sec_port.rdata     = any_sec;

  assign cfg_port.gnt       = cfg_port.req;
  assign rate_port.gnt      = rate_port.req;
  assign dyn_port.gnt       = dyn_port.req;
  assign shadow_port.gnt    = shadow_port.req;
  assign loop_port.gnt      = loop_port.req;
  assign sec_port.gnt       = sec_port.req;
  assign cfg_port.rvalid    = 1'b0;
  assign rate_port.rvalid   = 1'b0;
  assign dyn_port.rvalid    = 1'b0;
  assign shadow_port.rvalid = 1'b0;
  assign loop_port.rvalid   = 1'b0;
  assign sec_port.rvalid    = 1'b0;

  // ---------------------------------------------------------------------------
  // Engine: one setup slot, one visit issuing, ends in visit order
  // ---------------------------------------------------------------------------
  // Ended visits wait for their report, oldest first, while later visits
  // issue, as the engine's end pipeline allows. Each report waits for
  // any_end_go, and the oldest is released at the latest when another visit
  // ends with END_HELD reports waiting.
  logic                   setup_q;
  logic [      IDX_W-1:0] setup_ch_q;
  logic [    TRACK_W-1:0] setup_pos_q;
  logic [VISIT_CNT_W-1:0] setup_nblk_q;
  logic                   busy_q;
  logic [      IDX_W-1:0] cur_ch_q;
  logic [    TRACK_W-1:0] cur_pos_q;
  logic [    TRACK_W-1:0] first_q;
  logic [VISIT_CNT_W-1:0] left_q;
  logic [   END_HELD-1:0] end_q;
  logic [      IDX_W-1:0] end_ch_q     [END_HELD];
  logic [    TRACK_W-1:0] end_pos_q    [END_HELD];
  logic [VISIT_CNT_W-1:0] end_nblk_q   [END_HELD];
  logic [   END_HELD-1:0] end_dump_q;
  logic [   END_HELD-1:0] end_stop_q;
  logic [   END_HELD-1:0] end_keep;
  logic                   start_take;
  logic                   issue_now;
  logic                   stop_now;
  logic                   last_now;
  logic                   end_new;
  logic                   end_fire;
  logic                   setup_ready;

  assign visit.start_ready = rst_n && any_ready && !setup_q;
  assign start_take        = visit.start_valid && visit.start_ready;
  assign stop_now          = busy_q && visit.stop_mask[cur_ch_q];
  assign issue_now         = busy_q && !stop_now && any_issue;
  assign last_now          = issue_now && (any_dump || (left_q == VISIT_CNT_W'(1)));
  assign end_new           = stop_now || last_now;
`ifdef PROMPT_END
  // end reported in the cycle after the last block, for the shorter bound proof
  assign end_fire = end_q[0];
`else
  assign end_fire = end_q[0] && (any_end_go || (end_q[END_HELD-1] && end_new));
`endif

  // ends still waiting after this cycle's report, in their new places
  assign end_keep = end_fire ? (end_q >> 1) : end_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
      busy_q  <= 1'b0;
      end_q   <= '0;
    end else begin
      end_q <= end_keep;
      for (int k = 0; k < END_HELD; k++) begin
        if (end_new && (k == $countones(end_keep))) begin
          end_q[k]      <= 1'b1;
          end_ch_q[k]   <= cur_ch_q;
          end_pos_q[k]  <= cur_pos_q + TRACK_W'(issue_now);
          end_nblk_q[k] <= VISIT_CNT_W'(cur_pos_q - first_q) + VISIT_CNT_W'(issue_now);
          end_dump_q[k] <= last_now && any_dump;
          end_stop_q[k] <= stop_now;
        end else if (end_fire && (k < END_HELD - 1)) begin
          end_ch_q[k]   <= end_ch_q[k+1];
          end_pos_q[k]  <= end_pos_q[k+1];
          end_nblk_q[k] <= end_nblk_q[k+1];
          end_dump_q[k] <= end_dump_q[k+1];
          end_stop_q[k] <= end_stop_q[k+1];
        end
      end

      if (start_take) begin
        setup_q      <= 1'b1;
        setup_ch_q   <= visit.start_ch[IDX_W-1:0];
        setup_pos_q  <= visit.start_dyn.blk_pos[TRACK_W-1:0];
        setup_nblk_q <= visit.start_nblk;
      end

      if (issue_now) begin
        cur_pos_q <= cur_pos_q + 1;
        left_q    <= left_q - 1'b1;
      end

      if (end_new) begin
        busy_q <= 1'b0;
      end else if (!busy_q && setup_q && !start_take && setup_ready) begin
        busy_q    <= 1'b1;
        setup_q   <= 1'b0;
        cur_ch_q  <= setup_ch_q;
        cur_pos_q <= setup_pos_q;
        first_q   <= setup_pos_q;
        left_q    <= setup_nblk_q;
      end
    end
  end

  assign visit.blk_valid      = issue_now;
  assign visit.blk_ch         = CH_W'(cur_ch_q);
  assign visit.blk_idx        = {any_row[BLK_IDX_W-1:TRACK_W], cur_pos_q};
  assign visit.end_valid      = end_fire;
  assign visit.end_ch         = CH_W'(end_ch_q[0]);
  assign visit.end_nblk       = end_nblk_q[0];
  assign visit.end_track_dump = end_dump_q[0];
  assign visit.end_stopped    = end_stop_q[0];
  assign visit.end_dump_blk   = {any_row[BLK_IDX_W-1:TRACK_W], end_pos_q[0] - TRACK_W'(1)};
  assign visit.end_dyn        = dyn_row_t'({any_row[DYN_ROW_W-1:TRACK_W], end_pos_q[0]});
  assign visit.end_acc        = any_row[DYN_ACC_W-1:DYN_ROW_W];

  // ---------------------------------------------------------------------------
  // Property 1: every block of a channel once, in order
  // ---------------------------------------------------------------------------
  // The reference position counts the blocks issued since the enable. Every
  // visit must start there and every block must be the next one.
  logic [     TRACK_W-1:0] ref_pos[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      if (enable_valid && any_enable_ok) ref_pos[any_enable_ch] <= any_start;
      if (issue_now) ref_pos[cur_ch_q] <= ref_pos[cur_ch_q] + 1;
      if (start_take) open_q[visit.start_ch[IDX_W-1:0]] <= 1'b1;
      if (end_fire) open_q[end_ch_q[0]] <= 1'b0;
    end
  end

  // Visits are short against the head rate, so the head never runs more than
  // LAG_CAP blocks past an active channel.
  logic head_may_step;

  always_comb begin
    head_may_step = 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic [TRACK_W-1:0] behind;
      behind = head - ref_pos[c];
      if ((own[c] != OWN_INACTIVE) && !behind[TRACK_W-1] && (behind >= TRACK_W'(LAG_CAP)))
        head_may_step = 1'b0;
    end
    assume (!head_step || head_may_step);
  end

`ifdef PROVE_BLOCKS
  // The bound proofs take these facts as assumptions, which is sound because
  // blocks_prove proves them on the same harness without them.
`ifdef ASSUME_BLOCKS
`define BLOCKS_FACT assume
`else
`define BLOCKS_FACT assert
`endif

  always_comb begin
    if (rst_n && start_take) begin
      `BLOCKS_FACT (visit.start_dyn.blk_pos[TRACK_W-1:0] == ref_pos[visit.start_ch[IDX_W-1:0]]);
      `BLOCKS_FACT (visit.start_dyn.blk_pos[POS_BITS-1:0] == pos[visit.start_ch[IDX_W-1:0]]);
      `BLOCKS_FACT (!open_q[visit.start_ch[IDX_W-1:0]]);
      `BLOCKS_FACT (!((head - visit.start_dyn.blk_pos[TRACK_W-1:0] - TRACK_W'(visit.start_nblk))
                      >> (TRACK_W - 1)));
    end
    if (rst_n && issue_now) begin
      `BLOCKS_FACT (cur_pos_q == ref_pos[cur_ch_q]);
      `BLOCKS_FACT ((cur_pos_q - head) >> (TRACK_W - 1));
    end
  end

  // ---------------------------------------------------------------------------
  // Induction strengthening
  // ---------------------------------------------------------------------------
  // Where every visit of a channel is, and which copy of its position is the
  // latest: the youngest buffered write-back, else the bank.
  localparam int PTR_W = (WB_DEPTH > 1) ? $clog2(WB_DEPTH) : 1;

  logic [NUM_CHANNELS-1:0] at_issue;
  logic [NUM_CHANNELS-1:0] at_rsp;
  logic [NUM_CHANNELS-1:0] at_ctx;
  logic [NUM_CHANNELS-1:0] at_setup;
  logic [NUM_CHANNELS-1:0] at_busy;
  logic [NUM_CHANNELS-1:0] at_end;
  logic [NUM_CHANNELS-1:0] young_valid;
  logic [     TRACK_W-1:0] young_pos      [NUM_CHANNELS];
  logic [             7:0] inflight_count;
  logic [       PTR_W-1:0] fwd_idx;
  logic [     TRACK_W-1:0] fwd_pos;
  logic [     TRACK_W-1:0] head_row_pos;
  logic [     TRACK_W-1:0] buf_rd_pos;

  assign fwd_idx      = u_visit.issue_fwd_idx_q;
  assign fwd_pos      = u_visit.u_buffer.g_flops.mem[fwd_idx][TRACK_W-1:0];
  assign head_row_pos = u_visit.u_buffer.g_flops.mem[u_visit.rd_ptr_q][TRACK_W-1:0];
  assign buf_rd_pos   = u_visit.buf_rdata[TRACK_W-1:0];

  always_comb begin
    inflight_count = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      at_issue[c]    = u_visit.issue_q && (u_visit.issue_ch_q == CH_W'(c));
      at_rsp[c]      = u_visit.rsp_q && (u_visit.rsp_ch_q == CH_W'(c));
      at_ctx[c]      = u_visit.ctx_valid_q && (u_visit.ctx_ch_q == CH_W'(c));
      at_setup[c]    = setup_q && (setup_ch_q == IDX_W'(c));
      at_busy[c]     = busy_q && (cur_ch_q == IDX_W'(c));
      at_end[c]      = 1'b0;
      for (int k = 0; k < END_HELD; k++) begin
        if (end_q[k] && (end_ch_q[k] == IDX_W'(c))) at_end[c] = 1'b1;
      end
      young_valid[c] = 1'b0;
      young_pos[c]   = '0;
      for (int k = 0; k < WB_DEPTH; k++) begin
        logic [PTR_W-1:0] idx;
        idx = u_visit.rd_ptr_q + PTR_W'(k);
        if ((k < int'(u_visit.count_q)) && (u_visit.buf_tag[idx].ch == CH_W'(c))) begin
          young_valid[c] = 1'b1;
          young_pos[c]   = u_visit.u_buffer.g_flops.mem[idx][TRACK_W-1:0];
        end
      end
      if (own[c] == OWN_INFLIGHT) inflight_count = inflight_count + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      `BLOCKS_FACT (8'(u_visit.owed_q) == inflight_count + 8'(u_visit.count_q));
      `BLOCKS_FACT (32'(u_visit.count_q) <= WB_DEPTH);
      `BLOCKS_FACT (PTR_W'(u_visit.rd_ptr_q + PTR_W'(u_visit.count_q)) == u_visit.wr_ptr_q);
      `BLOCKS_FACT (32'(u_visit.owed_q) <= WB_DEPTH);
      `BLOCKS_FACT (!(u_visit.rsp_q && u_visit.ctx_valid_q));
      `BLOCKS_FACT (!(u_visit.issue_q && (u_visit.rsp_q || u_visit.ctx_valid_q)));
      `BLOCKS_FACT (!u_visit.head_ok_q
                    || ((u_visit.count_q != '0) && (buf_rd_pos == head_row_pos)));
      `BLOCKS_FACT (!(u_visit.rsp_q && u_visit.rsp_fwd_q && u_visit.head_ok_q));
      `BLOCKS_FACT (!u_visit.issue_q || ((u_visit.issue_nblk_q != '0)
                                         && (u_visit.issue_nblk_q <= VISIT_CNT_W'(VISIT_LEN))));
      `BLOCKS_FACT (!u_visit.issue_q || (u_visit.issue_ch_q < CH_W'(NUM_CHANNELS)));
      `BLOCKS_FACT (u_status.head_q[0] == head_prev[POS_BITS-1:0]);
      `BLOCKS_FACT ((head - head_prev) <= TRACK_W'(1));
      `BLOCKS_FACT (!(busy_q && (left_q == '0)));
      `BLOCKS_FACT (!u_visit.rsp_q || ((u_visit.rsp_nblk_q != '0)
                                       && (u_visit.rsp_nblk_q <= VISIT_CNT_W'(VISIT_LEN))));
      `BLOCKS_FACT (!u_visit.ctx_valid_q || ((u_visit.ctx_nblk_q != '0)
                                             && (u_visit.ctx_nblk_q <= VISIT_CNT_W'(VISIT_LEN))));
      `BLOCKS_FACT (!setup_q
                    || ((setup_nblk_q != '0) && (setup_nblk_q <= VISIT_CNT_W'(VISIT_LEN))));
      `BLOCKS_FACT (!busy_q || (left_q <= VISIT_CNT_W'(VISIT_LEN)));
      for (int k = 0; k < END_HELD; k++) begin
        if (end_q[k]) `BLOCKS_FACT (end_nblk_q[k] <= VISIT_CNT_W'(VISIT_LEN));
        if (k > 0) begin
          if (end_q[k]) begin
            `BLOCKS_FACT (end_q[k-1]);
            `BLOCKS_FACT (end_ch_q[k] != end_ch_q[k-1]);
          end
        end
      end
      `BLOCKS_FACT (!u_visit.rsp_q || (u_visit.rsp_ch_q < CH_W'(NUM_CHANNELS)));
      `BLOCKS_FACT (!u_visit.ctx_valid_q || (u_visit.ctx_ch_q < CH_W'(NUM_CHANNELS)));
      for (int i = 0; i < WB_DEPTH; i++) begin
        if (u_visit.slot_valid[i]) `BLOCKS_FACT (u_visit.buf_tag[i].ch < CH_W'(NUM_CHANNELS));
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        logic [TRACK_W-1:0] behind;
        behind = head - ref_pos[c];
        if (own[c] == OWN_INFLIGHT)
          `BLOCKS_FACT (3'(at_rsp[c]) + 3'(at_ctx[c]) + 3'(at_setup[c]) + 3'(at_busy[c])
                  + 3'(at_end[c]) == 3'd1);
          else `BLOCKS_FACT ({at_rsp[c], at_ctx[c], at_setup[c], at_busy[c], at_end[c]} == '0);
        `BLOCKS_FACT (open_q[c] == (at_setup[c] || at_busy[c] || at_end[c]));
        if (own[c] == OWN_INACTIVE) `BLOCKS_FACT (!young_valid[c]);
        if (u_visit.cand_q && (u_visit.cand_ch_q == CH_W'(c)) && (own[c] == OWN_IDLE))
          `BLOCKS_FACT (u_visit.cand_pos_q == pos[c]);
        if (at_issue[c]) begin
          `BLOCKS_FACT (own[c] == OWN_IDLE);
          `BLOCKS_FACT (!((head_prev - ref_pos[c] - TRACK_W'(u_visit.issue_nblk_q))
                          >> (TRACK_W - 1)));
          if (u_visit.issue_fwd_q)
            `BLOCKS_FACT (fwd_pos == ref_pos[c]);
            else `BLOCKS_FACT (!young_valid[c]);
        end
        if (own[c] != OWN_INACTIVE)
          `BLOCKS_FACT (behind + TRACK_W'(AHEAD_MAX) <= TRACK_W'(AHEAD_MAX + LAG_CAP));
        if ((own[c] == OWN_IDLE) || (own[c] == OWN_APPLY)) begin
          `BLOCKS_FACT (pos[c] == ref_pos[c][POS_BITS-1:0]);
          if (young_valid[c])
            `BLOCKS_FACT (young_pos[c] == ref_pos[c]);
            else `BLOCKS_FACT (bank_pos[c] == ref_pos[c]);
        end
        if (at_rsp[c]) begin
          `BLOCKS_FACT (pos[c] == ref_pos[c][POS_BITS-1:0]);
          `BLOCKS_FACT (!((head_prev - ref_pos[c] - TRACK_W'(u_visit.rsp_nblk_q))
                          >> (TRACK_W - 1)));
          if (u_visit.rsp_fwd_q) begin
            `BLOCKS_FACT (buf_rd_pos == ref_pos[c]);
          end else begin
            `BLOCKS_FACT (!young_valid[c]);
            `BLOCKS_FACT (bank_rd_pos == ref_pos[c]);
          end
        end
        if (at_ctx[c]) begin
          `BLOCKS_FACT (u_visit.ctx_dyn_q[TRACK_W-1:0] == ref_pos[c]);
          `BLOCKS_FACT (pos[c] == ref_pos[c][POS_BITS-1:0]);
          `BLOCKS_FACT (!((head - ref_pos[c] - TRACK_W'(u_visit.ctx_nblk_q)) >> (TRACK_W - 1)));
        end
        if (at_setup[c]) begin
          `BLOCKS_FACT (setup_pos_q == ref_pos[c]);
          `BLOCKS_FACT (pos[c] == ref_pos[c][POS_BITS-1:0]);
          `BLOCKS_FACT (!((head - ref_pos[c] - TRACK_W'(setup_nblk_q)) >> (TRACK_W - 1)));
        end
        if (at_busy[c]) begin
          `BLOCKS_FACT (cur_pos_q == ref_pos[c]);
          `BLOCKS_FACT (pos[c] == first_q[POS_BITS-1:0]);
          `BLOCKS_FACT (!((head - cur_pos_q - TRACK_W'(left_q)) >> (TRACK_W - 1)));
          `BLOCKS_FACT (TRACK_W'(cur_pos_q - first_q) < TRACK_W'(VISIT_LEN));
          `BLOCKS_FACT (TRACK_W'(cur_pos_q - first_q) + TRACK_W'(left_q) <= TRACK_W'(VISIT_LEN));
        end
        for (int k = 0; k < END_HELD; k++) begin
          if (end_q[k] && (end_ch_q[k] == IDX_W'(c))) begin
            `BLOCKS_FACT (end_pos_q[k] == ref_pos[c]);
            `BLOCKS_FACT (POS_BITS'(pos[c] + POS_BITS'(end_nblk_q[k])) == ref_pos[c][POS_BITS-1:0]);
          end
        end
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Property 2: visit bound
  // ---------------------------------------------------------------------------
  // The candidate is the oldest eligible channel of TREE_DELAY cycles ago, and
  // the oldest eligible channel is selected within SELECT_BOUND cycles in
  // which the visit pipeline can take a context.
  logic                  best_valid;
  logic [     IDX_W-1:0] best_ch;
  logic [     LAG_W-1:0] best_key;
  logic [TREE_DELAY-1:0] ref_valid_q;
  logic [     IDX_W-1:0] ref_ch_q    [TREE_DELAY];

  always_comb begin
    best_valid = 1'b0;
    best_ch    = '0;
    best_key   = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (eligible[c] && (!best_valid || (lag_key[c] > best_key))) begin
        best_valid = 1'b1;
        best_ch    = IDX_W'(c);
        best_key   = lag_key[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_valid_q <= '0;
    end else begin
      ref_valid_q[0] <= best_valid;
      ref_ch_q[0]    <= best_ch;
      for (int i = 1; i < TREE_DELAY; i++) begin
        ref_valid_q[i] <= ref_valid_q[i-1];
        ref_ch_q[i]    <= ref_ch_q[i-1];
      end
    end
  end

  logic [3:0] wait_q[NUM_CHANNELS];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_wait
    logic ready;

    assign ready = u_visit.read_free && u_visit.credit_ok && u_visit.issue_slot
                   && !(hold_valid && (hold_ch == IDX_W'(c)));

    always_ff @(posedge clk) begin
      if (!rst_n || !(best_valid && (best_ch == IDX_W'(c)))
          || (select_valid && (select_ch == CH_W'(c))))
        wait_q[c] <= '0;
      else if (ready && (wait_q[c] != '1)) wait_q[c] <= wait_q[c] + 1'b1;
    end
  end

`ifdef PROVE_BOUND
  always_comb begin
    if (rst_n) begin
      assert (cand_valid == ref_valid_q[TREE_DELAY-1]);
      assert (!cand_valid || (cand_ch[IDX_W-1:0] == ref_ch_q[TREE_DELAY-1]));
      for (int c = 0; c < NUM_CHANNELS; c++) assert (wait_q[c] <= 4'(SELECT_BOUND));
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Reachability of the proof conditions
  // ---------------------------------------------------------------------------
`ifdef COVER_SCHED
  logic [NUM_CHANNELS-1:0] visited_q;

  always_ff @(posedge clk) begin
    if (!rst_n) visited_q <= '0;
    else if (end_fire) visited_q[end_ch_q[0]] <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      cover (start_take && visited_q[visit.start_ch[IDX_W-1:0]]);
      cover (u_visit.rsp_q && u_visit.rsp_fwd_q);
      cover (end_fire && end_stop_q[0]);
      cover (end_fire && busy_q && (cur_pos_q != first_q));
      cover (land_valid && land_dump);
      cover (u_status.overrun_event);
      cover (wait_q[0] == 4'(SELECT_BOUND - 1));
      cover (start_take && busy_q && (cur_pos_q == first_q) && end_q[0] && end_stop_q[0]
             && (end_nblk_q[0] == '0));
      cover (end_q[END_HELD-1]);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Write-back forward
  // ---------------------------------------------------------------------------
`ifdef COVER_FORWARD
  always_comb begin
    if (rst_n) cover (u_visit.rsp_q && u_visit.rsp_fwd_q);
  end
`endif

`ifdef FORWARD_PLAIN
  // No host command after the enables, a fixed THRESHOLD, a head step at
  // most once in HEAD_GAP cycles, and the engine's own timing: a visit taken
  // into the setup slot runs four cycles later at the earliest, runs without
  // a gap, and its end is reported five cycles after its last block.
  localparam int END_LATENCY = 5;
  localparam int HEAD_GAP = 16;

  logic [1:0] setup_age_q;
  logic [2:0] end_age_q   [END_HELD];
  logic [4:0] head_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n || head_step) head_age_q <= '0;
    else if (head_age_q != '1) head_age_q <= head_age_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start_take) setup_age_q <= '0;
    else if (setup_q && (setup_age_q != '1)) setup_age_q <= setup_age_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < END_HELD; k++) begin
      if (end_new && (k == $countones(end_keep))) end_age_q[k] <= '0;
      else if (end_fire && (k < END_HELD - 1)) end_age_q[k] <= end_age_q[k+1] + 1'b1;
      else if (end_age_q[k] != '1) end_age_q[k] <= end_age_q[k] + 1'b1;
    end
  end

  assign setup_ready = (setup_age_q >= 2'd2);

  always_comb begin
    assume (!any_disable && !any_commit && !any_hold && (any_threshold == '0));
    assume (any_ready && any_issue);
    assume (!head_step || (head_age_q >= 5'(HEAD_GAP - 1)));
    if (rst_n) assume (end_fire == (end_q[0] && (end_age_q[0] == 3'(END_LATENCY - 1))));
  end
`else
  assign setup_ready = 1'b1;
`endif

  // ---------------------------------------------------------------------------
  // Property 3: a shadow commit applies at exactly one dump
  // ---------------------------------------------------------------------------
`ifdef PROVE_SHADOW
  // A commit passes the target check of the channel page: no commit pending,
  // and a target at or ahead of the head of the check. The head can step
  // once more before the commit is stored, so the target may be one block
  // behind the head at the store. A channel that stops between the check
  // and the store ignores the commit.
  localparam int TARGET_AHEAD = 8;
  localparam int TARGET_PAST = 32;
  localparam int SHADOW_PTR_W = (WB_DEPTH > 1) ? $clog2(WB_DEPTH) : 1;

  logic [     TRACK_W-1:0] target_q   [NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] pending_q;
  logic [     TRACK_W-1:0] check_ahead;
  logic [     TRACK_W-1:0] commit_ahead;
  logic                    target_may_pass;

  assign check_ahead  = any_target - head;
  assign commit_ahead = cmt_target_q - head + TRACK_W'(1);

  always_comb begin
    assume (!check_now || (!commit[any_commit_ch] && (check_ahead <= TRACK_W'(TARGET_AHEAD))));
    assume (!(head_step && cmt_q) || (commit_ahead != '0));
  end

  // Block indices are followed in TRACK_W bits, so the head stays within
  // TARGET_PAST blocks of a pending target to keep the compare exact.
  always_comb begin
    target_may_pass = 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic [TRACK_W-1:0] past;
      past = head - target_q[c];
      if (pending_q[c] && !past[TRACK_W-1] && (past >= TRACK_W'(TARGET_PAST)))
        target_may_pass = 1'b0;
    end
    assume (!head_step || target_may_pass);
  end

  // reference commit, cleared by its apply or by a stop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (u_status.overrun[c] || (disable_valid && (any_disable_ch == IDX_W'(c))
                                    && (own[c] != OWN_INACTIVE)))
          pending_q[c] <= 1'b0;
        else if (land_valid && land_applied && (land_ch == CH_W'(c))) pending_q[c] <= 1'b0;
        else if (commit_valid && (commit_ch == IDX_W'(c)) && (own[c] != OWN_INACTIVE)
                 && !stopping[c])
          pending_q[c] <= 1'b1;
        if (commit_valid && (commit_ch == IDX_W'(c)) && (own[c] != OWN_INACTIVE)
            && !stopping[c])
          target_q[c] <= cmt_target_q;
      end
    end
  end

  // Shadow bank. The row read at a landing carries the committed target at
  // full width, rebuilt from its distance to the dump block.
  logic        [  TRACK_W-1:0] land_rel;
  logic                        land_at_target;
  shadow_row_t                 shadow_rd;

  assign land_rel = u_visit.head_tag.dump_blk[TRACK_W-1:0] - target_q[u_visit.head_idx];
  assign land_at_target = !land_rel[TRACK_W-1];

  always_comb begin
    shadow_rd = any_shadow;
    shadow_rd.commit_target = u_visit.head_tag.dump_blk
                              - {{(BLK_IDX_W - TRACK_W) {land_rel[TRACK_W-1]}}, land_rel};
  end

  assign shadow_port.rdata = shadow_rd;

  // dump block of the landing in the harness's block window
  logic [TRACK_W-1:0] land_blk;
  logic               land_live;

  assign land_blk  = u_visit.head_tag.dump_blk[TRACK_W-1:0];
  assign land_live = land_valid && land_dump && pending_q[land_ch[IDX_W-1:0]];

  // channel and target between the check and the store
  logic               window_valid;
  logic [  IDX_W-1:0] window_ch;
  logic [TRACK_W-1:0] window_target;
  logic [TRACK_W-1:0] window_rel;

  assign window_valid  = check_now || cmt_q;
  assign window_ch     = check_now ? any_commit_ch : cmt_ch_q;
  assign window_target = check_now ? any_target : cmt_target_q;
  assign window_rel    = land_blk - window_target;

  always_comb begin
    if (rst_n) begin
      // only a pending commit applies, once, at a dump at or after its target
      if (land_valid && land_applied) begin
        assert (pending_q[land_ch[IDX_W-1:0]]);
        assert (land_dump);
        assert (land_at_target);
        assert (!loop_owed_q[land_ch[IDX_W-1:0]]);
      end

      // the first dump at or after the target applies it
      if (land_live && land_at_target) assert (land_applied);

      // no dump at or after the target lands between the check and the store
      if (window_valid && land_valid && land_dump && (land_ch == CH_W'(window_ch)))
        assert (window_rel[TRACK_W-1]);

      // the scheduler writes the rate row only in an apply
      if (rate_port.req && rate_port.we) assert (land_valid && land_applied);

      for (int c = 0; c < NUM_CHANNELS; c++) begin
        assert (commit[c] == pending_q[c]);
        if (pending_q[c]) assert (own[c] != OWN_INACTIVE);
      end

      // induction strengthening: a merge holds a dump entry whose commit is
      // pending or cancelled, and the loop is owed only with nothing buffered
      if (u_visit.land_q != 2'd0) begin
        assert (u_visit.count_q != '0);
        assert (u_visit.head_tag.dump);
        assert (u_visit.head_tag.ch < CH_W'(NUM_CHANNELS));
        assert (commit[u_visit.head_idx] || stopping[u_visit.head_idx]);
      end
      if (u_visit.land_q == 2'd2) assert (u_visit.due_q == land_at_target);
      assert (u_visit.land_q != 2'd3);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (loop_owed_q[c]) assert ((own[c] == OWN_APPLY) && !buffered[c]);
        if (own[c] == OWN_INACTIVE) assert (!buffered[c]);
        if (stopping[c]) assert (!pending_q[c]);
      end

`ifdef PROVE_BLOCKS
      // Every block of the held channel that is in flight or buffered lies
      // before the head of the check, because no visit of it is decided
      // after the check.
      if (cmt_q) begin
        assert (!pending_q[cmt_ch_q]);
        if (buffered[cmt_ch_q] || (own[cmt_ch_q] == OWN_INFLIGHT))
          assert (!((cmt_head_q - ref_pos[cmt_ch_q]) >> (TRACK_W - 1)));
        assert ((head - cmt_head_q) <= TRACK_W'(TARGET_AHEAD + 1));
        assert ((cmt_target_q - cmt_head_q) <= TRACK_W'(TARGET_AHEAD));
        assert (commit_ahead <= TRACK_W'(TARGET_AHEAD + 1));
        if (at_issue[cmt_ch_q])
          assert (!((cmt_head_q - ref_pos[cmt_ch_q] - TRACK_W'(u_visit.issue_nblk_q))
                    >> (TRACK_W - 1)));
        if (at_rsp[cmt_ch_q])
          assert (!((cmt_head_q - ref_pos[cmt_ch_q] - TRACK_W'(u_visit.rsp_nblk_q))
                    >> (TRACK_W - 1)));
        if (at_ctx[cmt_ch_q])
          assert (!((cmt_head_q - ref_pos[cmt_ch_q] - TRACK_W'(u_visit.ctx_nblk_q))
                    >> (TRACK_W - 1)));
        if (at_setup[cmt_ch_q])
          assert (!((cmt_head_q - ref_pos[cmt_ch_q] - TRACK_W'(setup_nblk_q)) >> (TRACK_W - 1)));
        if (at_busy[cmt_ch_q])
          assert (!((cmt_head_q - cur_pos_q - TRACK_W'(left_q)) >> (TRACK_W - 1)));
        for (int k = 0; k < END_HELD; k++) begin
          if (end_q[k] && (end_ch_q[k] == cmt_ch_q))
            assert (!((cmt_head_q - end_pos_q[k]) >> (TRACK_W - 1)));
        end
        for (int i = 0; i < WB_DEPTH; i++) begin
          if (u_visit.slot_valid[i] && (u_visit.buf_tag[i].ch == CH_W'(cmt_ch_q)))
            assert ((u_visit.buf_tag[i].dump_blk[TRACK_W-1:0] - cmt_head_q) >> (TRACK_W - 1));
        end
      end

      // A buffered end lies a few visits before its channel's next block,
      // which is not ahead of the head while the channel is served. A visit
      // that began at a buffered end began at the youngest one.
      for (int i = 0; i < WB_DEPTH; i++) begin
        logic [SHADOW_PTR_W-1:0] older;
        logic [     TRACK_W-1:0] older_pos;
        older     = SHADOW_PTR_W'(u_visit.rd_ptr_q + SHADOW_PTR_W'(i));
        older_pos = u_visit.u_buffer.g_flops.mem[older][TRACK_W-1:0];
        if (i < int'(u_visit.count_q)) begin
          assert (u_visit.buf_tag[older].dump_blk[TRACK_W-1:0] + TRACK_W'(1) == older_pos);
          assert ((ref_pos[u_visit.buf_tag[older].ch[IDX_W-1:0]] - older_pos)
                  <= TRACK_W'((int'(u_visit.count_q) - i) * VISIT_LEN));
          for (int j = i + 1; j < WB_DEPTH; j++) begin
            logic [SHADOW_PTR_W-1:0] younger;
            younger = SHADOW_PTR_W'(u_visit.rd_ptr_q + SHADOW_PTR_W'(j));
            if ((j < int'(u_visit.count_q))
                && (u_visit.buf_tag[younger].ch == u_visit.buf_tag[older].ch))
              assert ((u_visit.u_buffer.g_flops.mem[younger][TRACK_W-1:0] - older_pos)
                      <= TRACK_W'((j - i) * VISIT_LEN));
          end
        end
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (buffered[c] || (own[c] == OWN_INFLIGHT))
          assert (!((head - ref_pos[c]) >> (TRACK_W - 1)));
        if (young_valid[c]) begin
          assert ((ref_pos[c] - young_pos[c]) <= TRACK_W'(VISIT_LEN));
          if (at_issue[c] || at_rsp[c] || at_ctx[c] || at_setup[c])
            assert (young_pos[c] == ref_pos[c]);
          if (at_busy[c]) assert (young_pos[c] == first_q);
          for (int k = 0; k < END_HELD; k++) begin
            if (end_q[k] && (end_ch_q[k] == IDX_W'(c)))
              assert (young_pos[c] == end_pos_q[k] - TRACK_W'(end_nblk_q[k]));
          end
        end
      end
`endif

      // a buffered dump is its channel's youngest entry, and a running
      // channel waits in APPLY while it is buffered
      for (int k = 0; k < WB_DEPTH; k++) begin
        logic [SHADOW_PTR_W-1:0] older;
        older = SHADOW_PTR_W'(u_visit.rd_ptr_q + SHADOW_PTR_W'(k));
        if ((k < int'(u_visit.count_q)) && u_visit.buf_tag[older].dump) begin
          assert ((own[u_visit.buf_tag[older].ch[IDX_W-1:0]] == OWN_APPLY)
                  || ((own[u_visit.buf_tag[older].ch[IDX_W-1:0]] == OWN_IDLE)
                      && stopping[u_visit.buf_tag[older].ch[IDX_W-1:0]]));
          for (int j = k + 1; j < WB_DEPTH; j++) begin
            logic [SHADOW_PTR_W-1:0] younger;
            younger = SHADOW_PTR_W'(u_visit.rd_ptr_q + SHADOW_PTR_W'(j));
            if (j < int'(u_visit.count_q))
              assert (u_visit.buf_tag[younger].ch != u_visit.buf_tag[older].ch);
          end
        end
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Property 4: a retired channel keeps no stop request
  // ---------------------------------------------------------------------------
`ifdef PROVE_RETIRE
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (own[c] == OWN_INACTIVE) assert (!stopping[c] && !commit[c]);
        // a stop request cancels the commit and blocks a new one
        if (stopping[c]) assert (!commit[c]);
      end
    end
  end
`endif

`ifdef COVER_SHADOW
  // commits stored one block behind the head
  logic [NUM_CHANNELS-1:0] behind_q;

  always_ff @(posedge clk) begin
    if (!rst_n) behind_q <= '0;
    else if (commit_valid) behind_q[commit_ch] <= (commit_ahead == '0);
  end

  always_comb begin
    if (rst_n) begin
      cover (land_valid && land_applied && behind_q[land_ch[IDX_W-1:0]]);
      cover (window_valid && land_valid && land_dump && (land_ch == CH_W'(window_ch)));
      cover (land_valid && land_applied && (land_rel == '0));
      cover (land_valid && land_applied && (land_rel != '0));
      cover (land_valid && land_dump && !land_applied && (land_ch == CH_W'(0))
             && !land_at_target);
      cover (land_valid && land_dump && u_visit.due_q && !land_applied);
      cover (loop_done && (any_loop_done_ch == IDX_W'(0)) && !commit[0] && (target_q[0] != '0));
    end
  end
`endif

endmodule
