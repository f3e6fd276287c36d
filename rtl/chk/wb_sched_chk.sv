// =============================================================================
// wb_sched_chk.sv : scheduler assertions and channel reference copies
// =============================================================================
module wb_sched_chk
  import wb_pkg::*;
#(
    parameter  int NUM_CHANNELS = 64,
    parameter  int NUM_ARMS     = 6,
    parameter  int NUM_BANDS    = 2,
    parameter  int POS_BITS     = wb_pkg::POS_W,
    parameter  int HALT_LAG     = wb_pkg::OVERRUN_LAG,
    parameter  int AHEAD_MAX    = wb_pkg::FUTURE_LIMIT,
    parameter  int WB_DEPTH     = 4,
    localparam int LAG_W        = $clog2(HALT_LAG),
    localparam int ACC_ROW_W    = NUM_ARMS * 2 * ACC_W
) (
    // Channel numbers are six bits wide on every bus, and a build with fewer
    // channels uses only their low bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic unit_rst_n,

    // visit interface
    input logic                        start_valid,
    input logic                        start_ready,
    input logic      [       CH_W-1:0] start_ch,
    input logic      [VISIT_CNT_W-1:0] start_nblk,
    input cfg_row_t                    start_cfg,
    input rate_row_t                   start_rate,
    input dyn_row_t                    start_dyn,
    input logic      [  ACC_ROW_W-1:0] start_acc,
    input sec_row_t                    start_sec,
    input logic                        blk_valid,
    input logic      [       CH_W-1:0] blk_ch,
    input logic      [  BLK_IDX_W-1:0] blk_idx,
    input logic                        end_valid,
    input logic      [       CH_W-1:0] end_ch,
    input logic      [VISIT_CNT_W-1:0] end_nblk,
    input logic                        end_track_dump,
    input dyn_row_t                    end_dyn,
    input logic      [  ACC_ROW_W-1:0] end_acc,
    input logic                        ctx_valid,

    // status flops
    input own_state_e [NUM_CHANNELS-1:0]               own,
    input logic       [NUM_CHANNELS-1:0]               stopping,
    input logic       [NUM_CHANNELS-1:0]               commit,
    input logic       [NUM_CHANNELS-1:0][POS_BITS-1:0] pos,
    input logic       [NUM_CHANNELS-1:0]               eligible,
    input logic       [NUM_CHANNELS-1:0][   LAG_W-1:0] lag_key,
    input logic       [NUM_CHANNELS-1:0]               buffered,

    // selection and visit pipeline
    input logic                           cand_valid,
    input logic [               CH_W-1:0] cand_ch,
    input logic                           select_valid,
    input logic [               CH_W-1:0] select_ch,
    input logic                           hold_valid,
    input logic [               CH_W-1:0] hold_ch,
    input logic                           read_free,
    input logic                           credit_ok,
    input logic                           engine_slot,
    input logic                           issue_slot,
    input logic                           land_valid,
    input logic [               CH_W-1:0] land_ch,
    input logic                           land_dump,
    input logic                           land_applied,
    input logic [DYN_ROW_W+ACC_ROW_W-1:0] land_row,
    input logic                           land_row_we,
    input logic [ $clog2(WB_DEPTH+1)-1:0] wb_count,
    input logic [ $clog2(WB_DEPTH+1)-1:0] owed,
    input logic                           eng_bank_req,

    // loop requests
    input logic            loop_post_valid,
    input logic [CH_W-1:0] loop_post_ch,
    input logic            loop_done_valid,
    input logic [CH_W-1:0] loop_done_ch,

    // host commands and shadow apply
    input logic  [   NUM_BANDS-1:0][BLK_IDX_W-1:0] head,
    input band_e [NUM_CHANNELS-1:0]                band,
    input logic                                    enable_valid,
    input logic  [        CH_W-1:0]                enable_ch,
    input logic                                    enable_ok,
    input band_e                                   enable_band,
    input logic  [   BLK_IDX_W-1:0]                enable_start,
    input logic                                    commit_check,
    input logic                                    commit_valid,
    input logic  [        CH_W-1:0]                commit_ch,
    input logic  [   BLK_IDX_W-1:0]                commit_target,
    input logic  [   BLK_IDX_W-1:0]                land_dump_blk,
    input logic                                    merge_valid,
    input logic  [   BLK_IDX_W-1:0]                merge_target,
    input logic                                    rate_write,

    // status leaving the block and the values that it copies
    input chan_cause_e [NUM_CHANNELS-1:0] cause,
    input logic        [    POS_BITS-1:0] worst_lag,
    input logic        [    POS_BITS-1:0] worst_ref,
    input logic        [    POS_BITS-1:0] lag_sample,
    input logic        [    POS_BITS-1:0] sample_ref,
    input logic                           ev_overrun,
    input logic                           overrun_ref
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Checked reset
  logic rst_n;

  wb_chk_reset u_reset (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  localparam int IDX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int TREE_LEVELS = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int TREE_DELAY = (TREE_LEVELS + 1) / 2;
  localparam int DYN_ACC_W = DYN_ROW_W + ACC_ROW_W;

  // an oldest eligible channel waits for the tree and the candidate register,
  // then one accept
  localparam int SELECT_BOUND = TREE_DELAY + 2;

  // ---------------------------------------------------------------------------
  // Handshake and buffer
  // ---------------------------------------------------------------------------
  a_start_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !start_ready |=> start_valid && $stable(
      start_ch
  ) && $stable(
      start_nblk
  ) && $stable(
      start_cfg
  ) && $stable(
      start_rate
  ) && $stable(
      start_dyn
  ) && $stable(
      start_acc
  ) && $stable(
      start_sec
  ));

  a_grant_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |-> (start_nblk >= VISIT_CNT_W'(1)) && (start_nblk <= VISIT_CNT_W'(VISIT_MAX)));

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> wb_count < $bits(
      wb_count
  )'(WB_DEPTH));

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) owed <= $bits(owed)'(WB_DEPTH));

  a_buffer_within_credit :
  assert property (@(posedge clk) disable iff (!rst_n) wb_count <= owed);

  a_read_before_landing :
  assert property (@(posedge clk) disable iff (!rst_n) !(select_valid && land_valid));

  a_host_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) !engine_slot |-> !eng_bank_req);

  // ---------------------------------------------------------------------------
  // Loop requests
  // ---------------------------------------------------------------------------
  // A channel is owed a done from the landing of its dump until the loop
  // assist reports its work over.
  logic [NUM_CHANNELS-1:0] loop_owed_q;
  logic                    loop_land;

  assign loop_land = land_valid && land_dump && !stopping[land_ch[IDX_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_owed_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (loop_land && (land_ch == CH_W'(c))) loop_owed_q[c] <= 1'b1;
        else if (loop_done_valid && (loop_done_ch == CH_W'(c))) loop_owed_q[c] <= 1'b0;
      end
    end
  end

  a_post_after_land :
  assert property (@(posedge clk) disable iff (!rst_n) loop_post_valid == ($past(
      rst_n
  ) && $past(
      loop_land
  )) && (!loop_post_valid || (loop_post_ch == $past(
      land_ch
  ))));

  a_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      loop_done_valid |-> loop_owed_q[loop_done_ch[IDX_W-1:0]]);

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  // A reset makes every channel INACTIVE, which is no step.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_own
    a_own_step :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && own[c] != $past(
        own[c]
    ) |-> (($past(
        own[c]
    ) == OWN_INACTIVE) && (own[c] == OWN_IDLE)) || (($past(
        own[c]
    ) == OWN_IDLE) && (own[c] == OWN_INFLIGHT)) || (($past(
        own[c]
    ) == OWN_IDLE) && (own[c] == OWN_INACTIVE)) || (($past(
        own[c]
    ) == OWN_INFLIGHT) && (own[c] == OWN_IDLE)) || (($past(
        own[c]
    ) == OWN_INFLIGHT) && (own[c] == OWN_APPLY)) || (($past(
        own[c]
    ) == OWN_APPLY) && (own[c] == OWN_IDLE)));

    a_retire_clean :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && ($past(
        own[c]
    ) == OWN_IDLE) && (own[c] == OWN_INACTIVE) |-> $past(
        stopping[c]
    ) && !$past(
        buffered[c]
    ));

    a_inactive_holds_nothing :
    assert property (@(posedge clk) disable iff (!rst_n)
        own[c] == OWN_INACTIVE |-> !stopping[c] && !commit[c] && !buffered[c]);

    a_apply_has_work :
    assert property (@(posedge clk) disable iff (!rst_n)
        own[c] == OWN_APPLY |-> buffered[c] || loop_owed_q[c]);

    a_loop_owed_apply :
    assert property (@(posedge clk) disable iff (!rst_n)
        loop_owed_q[c] |-> (own[c] == OWN_APPLY) && !buffered[c]);
  end


  a_dump_to_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && end_track_dump && !stopping[end_ch[IDX_W-1:0]] |=>
      own[$past(
      end_ch[IDX_W-1:0]
  )] == OWN_APPLY);

  a_select_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      select_valid |-> (own[select_ch[IDX_W-1:0]] == OWN_IDLE)
      && !stopping[select_ch[IDX_W-1:0]]);

  a_start_inflight :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |-> own[start_ch[IDX_W-1:0]] == OWN_INFLIGHT);

  a_end_inflight :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> own[end_ch[IDX_W-1:0]] == OWN_INFLIGHT);

  // ---------------------------------------------------------------------------
  // Visits in flight and block order
  // ---------------------------------------------------------------------------
  // A channel has one visit between selection and end, and its blocks follow
  // its position without a gap or a repeat.
  logic [NUM_CHANNELS-1:0]                open_q;
  logic [NUM_CHANNELS-1:0][BLK_IDX_W-1:0] next_blk_q;
  logic [NUM_CHANNELS-1:0][BLK_IDX_W-1:0] first_blk_q;
  logic [NUM_CHANNELS-1:0][VISIT_CNT_W:0] issued_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q   <= '0;
      issued_q <= '0;
    end else begin
      if (start_valid && start_ready) begin
        open_q[start_ch[IDX_W-1:0]]      <= 1'b1;
        next_blk_q[start_ch[IDX_W-1:0]]  <= start_dyn.blk_pos;
        first_blk_q[start_ch[IDX_W-1:0]] <= start_dyn.blk_pos;
        issued_q[start_ch[IDX_W-1:0]]    <= '0;
      end
      if (blk_valid) begin
        next_blk_q[blk_ch[IDX_W-1:0]] <= blk_idx + 1;
        issued_q[blk_ch[IDX_W-1:0]]   <= issued_q[blk_ch[IDX_W-1:0]] + 1'b1;
      end
      if (end_valid) open_q[end_ch[IDX_W-1:0]] <= 1'b0;
    end
  end

  a_start_at_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |-> start_dyn.blk_pos[POS_BITS-1:0] == pos[start_ch[IDX_W-1:0]]);

  a_one_visit :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && start_ready |-> !open_q[start_ch[IDX_W-1:0]]);

  a_block_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_valid |-> open_q[blk_ch[IDX_W-1:0]] && (blk_idx == next_blk_q[blk_ch[IDX_W-1:0]]));

  a_end_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> open_q[end_ch[IDX_W-1:0]]
      && (end_dyn.blk_pos == first_blk_q[end_ch[IDX_W-1:0]] + BLK_IDX_W'(end_nblk))
      && ((VISIT_CNT_W + 1)'(end_nblk) == issued_q[end_ch[IDX_W-1:0]]));

  a_position_follows_end :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |=> pos[$past(
      end_ch[IDX_W-1:0]
  )] == $past(
      end_dyn.blk_pos[POS_BITS-1:0]
  ));

  // ---------------------------------------------------------------------------
  // Latest state at every start
  // ---------------------------------------------------------------------------
  // The copy follows every visit end and every apply. A start must carry it,
  // whether the row came from the bank or from the write-back buffer.
  logic     [NUM_CHANNELS-1:0]                known_q;
  logic     [NUM_CHANNELS-1:0][DYN_ACC_W-1:0] latest_q;
  dyn_row_t                                   end_kept;

  // a build without the data arm does not keep the data fields
  always_comb begin
    end_kept = end_dyn;
    if (NUM_ARMS < MAX_ARMS) begin
      end_kept.dline_data = '0;
      end_kept.buf_data   = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (own[c] == OWN_INACTIVE) known_q[c] <= 1'b0;
      end
      if (start_valid && start_ready) begin
        known_q[start_ch[IDX_W-1:0]]  <= 1'b1;
        latest_q[start_ch[IDX_W-1:0]] <= {start_acc, start_dyn};
      end
      if (end_valid) latest_q[end_ch[IDX_W-1:0]] <= {end_acc, end_kept};
      if (land_valid && land_applied && land_row_we) latest_q[land_ch[IDX_W-1:0]] <= land_row;
    end
  end

  a_start_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && known_q[start_ch[IDX_W-1:0]] |->
      {start_acc, start_dyn} == latest_q[start_ch[IDX_W-1:0]]);

  // ---------------------------------------------------------------------------
  // Shadow commit
  // ---------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0] applied_q;
  logic [NUM_CHANNELS-1:0] commit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      applied_q <= '0;
      commit_q  <= '0;
    end else begin
      commit_q <= commit;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (commit[c] && !commit_q[c]) applied_q[c] <= 1'b0;
      end
      if (land_valid && land_applied) applied_q[land_ch[IDX_W-1:0]] <= 1'b1;
    end
  end

  a_apply_needs_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_valid && land_applied |-> land_dump && commit[land_ch[IDX_W-1:0]]
      && !applied_q[land_ch[IDX_W-1:0]]);

  a_apply_once :
  assert property (@(posedge clk) disable iff (!rst_n) land_valid && land_applied |=> !commit[$past(
      land_ch[IDX_W-1:0]
  )]);

  // ---------------------------------------------------------------------------
  // Shadow apply at its target
  // ---------------------------------------------------------------------------
  // Twins of the shadow proof, and the checks of what its harness assumes:
  // a commit target that the target rule accepts, a shadow row that still
  // holds the committed target at the apply, and enables of inactive channels
  // only with a start block that the harness allows.
  logic [NUM_CHANNELS-1:0][BLK_IDX_W-1:0] target_q;
  logic [   BLK_IDX_W-1:0]                land_behind;
  logic                                   land_at_target;
  logic [   BLK_IDX_W-1:0]                enable_ahead;
  logic                                   enable_band_idx;

  always_ff @(posedge clk) begin
    if (commit_valid) target_q[commit_ch[IDX_W-1:0]] <= commit_target;
  end

  assign enable_band_idx = (NUM_BANDS > 1) ? enable_band : 1'b0;
  assign land_behind     = land_dump_blk - target_q[land_ch[IDX_W-1:0]];
  assign land_at_target  = !land_behind[BLK_IDX_W-1];
  assign enable_ahead    = enable_start - head[enable_band_idx];

  a_apply_at_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_valid && land_applied |-> land_at_target);

  a_apply_first_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_valid && land_dump && commit[land_ch[IDX_W-1:0]] && land_at_target |-> land_applied);

  a_apply_before_loop :
  assert property (@(posedge clk) disable iff (!rst_n)
      land_valid && land_applied |-> !loop_owed_q[land_ch[IDX_W-1:0]]);

  a_rate_write_at_apply :
  assert property (@(posedge clk) disable iff (!rst_n) rate_write |-> land_valid && land_applied);

  // Target rule of the COMMIT check, against the head of the check cycle. The
  // commit is stored in the next cycle, so a target equal to the head of the
  // check can be one block behind the head when it is stored.
  logic [BLK_IDX_W-1:0] check_head_q;
  logic [     CH_W-1:0] check_ch_q;
  logic                 checked_q;
  logic                 check_band_idx;
  logic                 check_live;
  logic [BLK_IDX_W-1:0] check_ahead;
  logic [BLK_IDX_W-1:0] stored_ahead;

  assign check_band_idx = (NUM_BANDS > 1) ? band[hold_ch[IDX_W-1:0]] : 1'b0;
  assign check_live     = (own[hold_ch[IDX_W-1:0]] != OWN_INACTIVE)
                          && !stopping[hold_ch[IDX_W-1:0]] && !commit[hold_ch[IDX_W-1:0]];
  assign check_ahead = commit_target - head[check_band_idx];
  assign stored_ahead = commit_target - check_head_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked_q <= 1'b0;
    end else if (commit_check) begin
      checked_q    <= 1'b1;
      check_head_q <= head[check_band_idx];
      check_ch_q   <= hold_ch;
    end else if (commit_valid) begin
      checked_q <= 1'b0;
    end
  end

  // an accepted target is at or ahead of the head of its check, by less than
  // half the block range
  a_commit_target_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> checked_q && !stored_ahead[BLK_IDX_W-1] && !commit[commit_ch[IDX_W-1:0]]);

  // a target from one block ahead of the head to one short of half the range
  // ahead is accepted, and the mask write follows the check
  a_commit_target_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_check && check_live && (check_ahead != '0) && !check_ahead[BLK_IDX_W-1]
      && (check_ahead != {1'b0, {(BLK_IDX_W - 1) {1'b1}}}) |=> hold_valid);

  // The proofs hold the channel from the check to the store, so no visit of
  // it is decided in that time.
  logic held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) held_q <= 1'b0;
    else if (commit_check) held_q <= hold_valid;
    else if (!hold_valid || (hold_ch != check_ch_q)) held_q <= 1'b0;
  end

  a_commit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> held_q && (commit_ch == check_ch_q));

  a_shadow_target_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_valid && commit[land_ch[IDX_W-1:0]] |-> merge_target == target_q[land_ch[IDX_W-1:0]]);

  a_enable_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_valid && enable_ok |-> own[enable_ch[IDX_W-1:0]] == OWN_INACTIVE);

  // The check used the head of its own cycle, so the present head may be one
  // block further on and a start block exactly HALT_LAG behind it, also while
  // the head steps every cycle.
  a_enable_start_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_valid && enable_ok |-> (enable_ahead <= BLK_IDX_W'(AHEAD_MAX))
      || (enable_ahead >= BLK_IDX_W'(-HALT_LAG)));

  // ---------------------------------------------------------------------------
  // Status copies for other blocks
  // ---------------------------------------------------------------------------
  // Every copy is loaded from the next state, so it equals the status in every
  // cycle and a read just after a command sees the new value.
  a_copy_start_valid :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid == ctx_valid);

  a_copy_worst_lag :
  assert property (@(posedge clk) disable iff (!rst_n)
      (worst_lag == worst_ref) && (lag_sample == sample_ref) && (ev_overrun == overrun_ref));

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  // Reference argmax over the status flops, delayed by the tree latency.
  logic                  best_valid;
  logic [      CH_W-1:0] best_ch;
  logic [TREE_DELAY-1:0] ref_valid_q;
  logic [      CH_W-1:0] ref_ch_q    [TREE_DELAY];

  always_comb begin
    logic [LAG_W-1:0] best_key;
    best_valid = 1'b0;
    best_ch    = '0;
    best_key   = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (eligible[c] && (!best_valid || (lag_key[c] > best_key))) begin
        best_valid = 1'b1;
        best_ch    = CH_W'(c);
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

  a_oldest_first :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, TREE_DELAY
  ) |-> (cand_valid == ref_valid_q[TREE_DELAY-1]) &&
      (!cand_valid || (cand_ch == ref_ch_q[TREE_DELAY-1])));

  // Visit bound: the oldest eligible channel is selected within SELECT_BOUND
  // cycles in which the visit pipeline can take it.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_bound
    logic [7:0] wait_q;
    logic       oldest;
    logic       ready;

    assign oldest = best_valid && (best_ch == CH_W'(c));
    assign ready  = read_free && credit_ok && issue_slot && !(hold_valid && (hold_ch == CH_W'(c)));

    always_ff @(posedge clk) begin
      if (!rst_n || !oldest || (select_valid && (select_ch == CH_W'(c)))) wait_q <= '0;
      else if (ready && (wait_q != '1)) wait_q <= wait_q + 1'b1;
    end

    a_visit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q <= 8'(SELECT_BOUND));
  end

endmodule
