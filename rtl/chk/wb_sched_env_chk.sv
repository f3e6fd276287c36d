// =============================================================================
// wb_sched_env_chk.sv : scheduler proof assumptions checked on the real environment
// =============================================================================
module wb_sched_env_chk
  import wb_pkg::*;
#(
    parameter  int NUM_CHANNELS = 64,
    parameter  int NUM_BANDS    = 2,
    // the ring keeps the blocks up to this far behind the head readable
    parameter  int LAG_CAP      = RING_BLOCKS - 4,
    localparam int IDX_W        = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1
) (
    // Channel numbers are six bits wide on every bus, and a build with fewer
    // channels uses only their low bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic unit_rst_n,

    // time base and threshold
    input logic [NUM_BANDS-1:0][BLK_IDX_W-1:0] head,
    input logic [ THRESH_W-1:0]                threshold,

    // channel status
    input own_state_e [NUM_CHANNELS-1:0] own,
    input logic       [NUM_CHANNELS-1:0] commit,
    input band_e      [NUM_CHANNELS-1:0] band,

    // host commands after the channel page checks
    input logic                 enable_valid,
    input logic [     CH_W-1:0] enable_ch,
    input logic                 enable_ok,
    input logic [BLK_IDX_W-1:0] enable_start,
    input logic                 commit_valid,
    input logic [     CH_W-1:0] commit_ch,
    input logic [BLK_IDX_W-1:0] commit_target,

    // engine side of the visit interface
    input logic                    start_valid,
    input logic                    start_ready,
    input logic [        CH_W-1:0] start_ch,
    input logic [ VISIT_CNT_W-1:0] start_nblk,
    input logic [NUM_CHANNELS-1:0] stop_mask,
    input logic                    blk_valid,
    input logic [        CH_W-1:0] blk_ch,
    input logic [   BLK_IDX_W-1:0] blk_idx,
    input logic                    end_valid,
    input logic [        CH_W-1:0] end_ch,
    input logic [ VISIT_CNT_W-1:0] end_nblk,
    input logic                    end_track_dump,
    input logic                    end_stopped,
    input logic [   BLK_IDX_W-1:0] end_dump_blk,

    // engine ports of the state banks: cfg, rate, dyn, shadow, loop, sec
    input logic [NUM_BANKS-1:0] bank_req,
    input logic [NUM_BANKS-1:0] bank_we,
    input logic [NUM_BANKS-1:0] bank_gnt,
    input logic [NUM_BANKS-1:0] bank_rvalid
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Checked reset
  logic rst_n;

  wb_chk_reset u_reset (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  localparam int OPEN_W = $clog2(NUM_CHANNELS + 1);
  localparam int ORDER_W = OPEN_W + 1;
  localparam logic [BLK_IDX_W-1:0] HALF_RANGE = BLK_IDX_W'(1) << (BLK_IDX_W - 1);

  // ---------------------------------------------------------------------------
  // Head and threshold
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_head
    a_env_head_step :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> (head[b] == $past(
        head[b]
    )) || (head[b] == $past(
        head[b]
    ) + 1'b1));
  end

  // The harness has one band. Both bands share the packer and the pop, so
  // their heads are equal.
  if (NUM_BANDS > 1) begin : g_bands
    a_env_head_bands :
    assert property (@(posedge clk) disable iff (!rst_n) head[1] == head[0]);
  end

  a_env_threshold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (threshold >= THRESH_W'(1)) && (threshold <= THRESH_W'(VISIT_MAX)));

  // ---------------------------------------------------------------------------
  // Enables as the channel page passes them on
  // ---------------------------------------------------------------------------
  // The start block limits and the commit target rule are asserted by
  // wb_sched_chk (a_enable_start_limits, a_commit_target_ahead).
  a_env_enable_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_valid |-> own[enable_ch[IDX_W-1:0]] == OWN_INACTIVE);

  // The harness takes a stored target from one block behind the head to
  // less than half the range ahead. The check uses a head at most one block
  // behind the head of its cycle and the store follows it by one cycle, so
  // this holds also while the head steps every cycle.
  logic                 commit_band_idx;
  logic [BLK_IDX_W-1:0] commit_reach;

  assign commit_band_idx = (NUM_BANDS > 1) ? band[commit_ch[IDX_W-1:0]] : 1'b0;
  assign commit_reach    = commit_target - head[commit_band_idx] + 1'b1;

  a_env_commit_target :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> commit_reach <= HALF_RANGE);

  // ---------------------------------------------------------------------------
  // Head against every active channel and every pending target
  // ---------------------------------------------------------------------------
  // The reference position is the next block of the channel: its start block,
  // then one past every block issued. A pending target counts the head steps
  // past it in 33 bits, so a wrap of the block index cannot hide it. A lag
  // grows only when the head steps, so the channels are checked in those
  // cycles alone, to keep the checker cheap.
  logic [   BLK_IDX_W-1:0]                ref_pos_q   [NUM_CHANNELS];
  logic [   BLK_IDX_W-1:0]                target_q    [NUM_CHANNELS];
  logic [     BLK_IDX_W:0]                past_q      [NUM_CHANNELS];
  logic [   NUM_BANDS-1:0][BLK_IDX_W-1:0] head_q;
  logic [NUM_CHANNELS-1:0]                lag_over_q;
  logic [NUM_CHANNELS-1:0]                past_over_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) past_q[c] <= '0;
      head_q      <= head;
      lag_over_q  <= '0;
      past_over_q <= '0;
    end else begin
      head_q <= head;
      if (enable_valid && enable_ok) ref_pos_q[enable_ch[IDX_W-1:0]] <= enable_start;
      if (blk_valid) ref_pos_q[blk_ch[IDX_W-1:0]] <= blk_idx + 1'b1;
      if (commit_valid) begin
        target_q[commit_ch[IDX_W-1:0]] <= commit_target;
        past_q[commit_ch[IDX_W-1:0]]   <= '0;
      end

      if (head != head_q) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          logic                 band_idx;
          logic [BLK_IDX_W-1:0] ref_next;
          logic [BLK_IDX_W-1:0] behind;
          logic [BLK_IDX_W-1:0] past;
          band_idx = (NUM_BANDS > 1) ? band[c] : 1'b0;
          ref_next = (blk_valid && (blk_ch[IDX_W-1:0] == IDX_W'(c))) ? blk_idx + 1'b1
                                                                    : ref_pos_q[c];
          behind = head[band_idx] - ref_next;
          past = head[band_idx] - target_q[c];
          lag_over_q[c] <= (own[c] != OWN_INACTIVE) && !behind[BLK_IDX_W-1]
                           && (behind > BLK_IDX_W'(LAG_CAP));
          past_over_q[c] <= commit[c] && (past_q[c] >= (BLK_IDX_W + 1)'(HALF_RANGE));
          if (commit[c] && !past[BLK_IDX_W-1] && (past_q[c] != '1)
              && !(commit_valid && (commit_ch[IDX_W-1:0] == IDX_W'(c))))
            past_q[c] <= past_q[c] + 1'b1;
        end
      end
    end
  end

  a_env_lag_cap :
  assert property (@(posedge clk) disable iff (!rst_n) lag_over_q == '0);

  a_env_target_past :
  assert property (@(posedge clk) disable iff (!rst_n) past_over_q == '0);

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------
  // Visits are open from the start to the end report and are numbered in
  // start order. The engine takes one context ahead of the visit it issues,
  // issues the visits one after another and ends them in start order. It
  // issues only granted blocks, stops before the next block of a stopping
  // channel and ends a visit early only for a stop or a dump.
  logic [NUM_CHANNELS-1:0] open_q;
  logic [ VISIT_CNT_W-1:0] grant_q    [NUM_CHANNELS];
  logic [   VISIT_CNT_W:0] issued_q   [NUM_CHANNELS];
  logic [   BLK_IDX_W-1:0] last_blk_q [NUM_CHANNELS];
  logic [     ORDER_W-1:0] order_q    [NUM_CHANNELS];
  logic [     ORDER_W-1:0] starts_q;
  logic [     ORDER_W-1:0] ends_q;
  logic [     ORDER_W-1:0] issuing_q;
  logic [     ORDER_W-1:0] issue_step;
  logic                    start_take;

  // open visits that have issued no block yet
  logic [NUM_CHANNELS-1:0] waiting;
  logic [NUM_CHANNELS-1:0] may_issue;
  logic                    waiting_ok;

  assign start_take = start_valid && start_ready;
  assign issue_step = order_q[blk_ch[IDX_W-1:0]] - issuing_q;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) waiting[c] = open_q[c] && (issued_q[c] == '0);
  end

  assign may_issue  = waiting & ~stop_mask;
  assign waiting_ok = ($countones(may_issue) <= 1) && ($countones(waiting) <= 2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q    <= '0;
      starts_q  <= '0;
      ends_q    <= '0;
      issuing_q <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) issued_q[c] <= '0;
    end else begin
      if (blk_valid) begin
        issued_q[blk_ch[IDX_W-1:0]]   <= issued_q[blk_ch[IDX_W-1:0]] + 1'b1;
        last_blk_q[blk_ch[IDX_W-1:0]] <= blk_idx;
        issuing_q                     <= order_q[blk_ch[IDX_W-1:0]];
      end
      if (end_valid) begin
        open_q[end_ch[IDX_W-1:0]] <= 1'b0;
        ends_q                    <= ends_q + 1'b1;
      end
      if (start_take) begin
        open_q[start_ch[IDX_W-1:0]]   <= 1'b1;
        grant_q[start_ch[IDX_W-1:0]]  <= start_nblk;
        issued_q[start_ch[IDX_W-1:0]] <= '0;
        order_q[start_ch[IDX_W-1:0]]  <= starts_q;
        starts_q                      <= starts_q + 1'b1;
      end
    end
  end

  // A start finds at most one earlier visit that has issued no block and may
  // still issue one, and at most two without a block in all. The second one
  // belongs to a stopping channel, because the engine ends such a visit
  // without a block and its end report can come after the next visit has
  // been loaded and the setup slot filled again.
  a_env_one_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) start_take |-> waiting_ok);

  // a block belongs to the visit of the last block or to a later one
  a_env_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n) blk_valid |-> !issue_step[ORDER_W-1]);

  a_env_end_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> open_q[end_ch[IDX_W-1:0]] && (order_q[end_ch[IDX_W-1:0]] == ends_q));

  a_env_block_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_valid |-> open_q[blk_ch[IDX_W-1:0]]
      && (issued_q[blk_ch[IDX_W-1:0]] < (VISIT_CNT_W + 1)'(grant_q[blk_ch[IDX_W-1:0]])));

  // a block on the visit port was issued in the cycle before
  logic [NUM_CHANNELS-1:0] stop_mask_q;

  always_ff @(posedge clk) begin
    if (!rst_n) stop_mask_q <= '0;
    else stop_mask_q <= stop_mask;
  end

  a_env_stop_before_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_valid |-> !stop_mask_q[blk_ch[IDX_W-1:0]]);

  a_env_end_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && !end_stopped && !end_track_dump |-> end_nblk == grant_q[end_ch[IDX_W-1:0]]);

  a_env_dump_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && end_track_dump |-> !end_stopped && (end_nblk != '0)
      && (end_dump_blk == last_blk_q[end_ch[IDX_W-1:0]]));

  // ---------------------------------------------------------------------------
  // State banks: the engine is never refused and reads in one cycle
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_bank
    a_env_bank_grant :
    assert property (@(posedge clk) disable iff (!rst_n) bank_req[k] |-> bank_gnt[k]);

    a_env_bank_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_req[k] && !bank_we[k] |=> bank_rvalid[k]);
  end

endmodule
