// =============================================================================
// wb_engine_chk.sv : engine assertions, attached with bind
// =============================================================================
module wb_engine_chk
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_ARMS     = 6
) (
    input logic clk,
    input logic unit_rst_n,

    // visit port
    input logic                   start_valid,
    input logic                   start_ready,
    input logic [       CH_W-1:0] start_ch,
    input logic [  BLK_IDX_W-1:0] start_pos,
    input logic [VISIT_CNT_W-1:0] start_nblk,
    input logic [     FRAC_W-1:0] start_code_rate,
    input logic                   blk_valid,
    input logic [       CH_W-1:0] blk_ch,
    input logic [  BLK_IDX_W-1:0] blk_idx,
    input logic                   end_valid,
    input logic [       CH_W-1:0] end_ch,
    input logic [VISIT_CNT_W-1:0] end_nblk,

    // issue stage
    input logic                     load,
    input logic                     end_now,
    input logic                     tok_valid,
    input logic                     tok_first,
    input logic                     issue_block,
    input logic [         CH_W-1:0] issue_ch,
    input logic [    BLK_IDX_W-1:0] issue_blk,
    input logic [BLOCK_SAMPLES-1:0] prompt_vec,
    input logic [  BLOCK_SAMPLES:1] lead_epoch,

    // memory code windows
    input logic track_cross,
    input logic track_skip,
    input logic track_v1,
    input logic track_v2,
    input logic data_cross,
    input logic data_skip,
    input logic data_v1,
    input logic data_v2,

    // code generator B1 stage
    input logic b1_valid,

    // split adder trees: inputs at B3, sums at B4
    input logic                                                    tree_valid,
    input logic [NUM_ARMS-1:0][1:0][BLOCK_SAMPLES-1:0][PROD_W-1:0] tree_term,
    input logic                                                    psum_valid,
    input logic [NUM_ARMS-1:0][1:0][       PSUM_W-1:0]             psum_pre,
    input logic [NUM_ARMS-1:0][1:0][       PSUM_W-1:0]             psum_post,

    // accumulators of the visits in flight
    input logic                            acc_wr,
    input logic [wb_engine_pkg::TAG_W-1:0] acc_wr_tag,
    input logic                            acc_rd,
    input logic [wb_engine_pkg::TAG_W-1:0] acc_rd_tag,
    input logic                            acc_load,
    input logic                            psum_block,

    // code RAM client
    input logic code_req,
    input logic code_gnt,
    input logic code_rvalid
);

  // Checked reset
  logic rst_n;

  wb_chk_reset u_reset (
      .clk       (clk),
      .unit_rst_n(unit_rst_n),
      .rst_n     (rst_n)
  );

  localparam int MAX_OPEN = 8;
  localparam int SLOT_SEL_W = 3;
  localparam int ID_W = 8;
  localparam int SUM_W = PSUM_W + 1;

  // ===========================================================================
  // Visit handshake
  // ===========================================================================
  logic                   start_waiting;
  logic [       CH_W-1:0] held_ch;
  logic [  BLK_IDX_W-1:0] held_pos;
  logic [VISIT_CNT_W-1:0] held_nblk;
  logic                   start_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_waiting <= 1'b0;
    end else begin
      start_waiting <= start_valid && !start_ready;
    end
    held_ch   <= start_ch;
    held_pos  <= start_pos;
    held_nblk <= start_nblk;
  end

  assign start_held = start_valid && (start_ch == held_ch) && (start_pos == held_pos)
                      && (start_nblk == held_nblk);

  a_start_stable :
  assert property (@(posedge clk) disable iff (!rst_n) start_waiting |-> start_held);

  a_start_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |-> 32'(start_ch) < NUM_CHANNELS);

  a_start_nblk :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |-> (start_nblk >= VISIT_CNT_W'(1)) && (start_nblk <= VISIT_CNT_W'(VISIT_MAX)));

  a_start_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |-> start_code_rate <= CODE_RATE_MAX);

  // ===========================================================================
  // Visits in order: contiguous blocks, one end per start
  // ===========================================================================
  // Accepted visits are numbered. open_* keeps the last MAX_OPEN of them, and
  // cur_id is the visit that issued the last block.
  logic [   MAX_OPEN-1:0][     CH_W-1:0] open_ch;
  logic [   MAX_OPEN-1:0][BLK_IDX_W-1:0] open_pos;
  logic [       ID_W-1:0]                accept_id;
  logic [       ID_W-1:0]                end_id;
  logic [       ID_W-1:0]                cur_id;
  logic [VISIT_CNT_W-1:0]                cur_issued;
  logic [       ID_W-1:0]                open_count;
  logic                                  accept;
  logic                                  match_cur;
  logic [   MAX_OPEN-1:1]                match_later;
  logic [       ID_W-1:0]                later_id;

  assign accept = start_valid && start_ready;
  assign open_count = accept_id - end_id;
  assign match_cur  = ((cur_id - end_id) < open_count) && (issue_ch == open_ch[cur_id[SLOT_SEL_W-1:0]])
                      && (issue_blk == open_pos[cur_id[SLOT_SEL_W-1:0]] + BLK_IDX_W'(cur_issued));

  always_comb begin
    logic [ID_W-1:0] id;
    later_id = cur_id;
    for (int k = MAX_OPEN - 1; k >= 1; k--) begin
      id = cur_id + ID_W'(k);
      match_later[k] = ((id - end_id) < open_count) && (issue_ch == open_ch[id[SLOT_SEL_W-1:0]])
                       && (issue_blk == open_pos[id[SLOT_SEL_W-1:0]]);
      if (match_later[k]) begin
        later_id = id;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_id  <= '0;
      end_id     <= '0;
      cur_id     <= '0;
      cur_issued <= '0;
    end else begin
      if (accept) begin
        open_ch[accept_id[SLOT_SEL_W-1:0]]  <= start_ch;
        open_pos[accept_id[SLOT_SEL_W-1:0]] <= start_pos;
        accept_id                           <= accept_id + 1'b1;
      end
      if (end_valid) begin
        end_id <= end_id + 1'b1;
      end
      if (issue_block) begin
        if (match_cur) begin
          cur_issued <= cur_issued + 1'b1;
        end else begin
          cur_id     <= later_id;
          cur_issued <= VISIT_CNT_W'(1);
        end
      end
    end
  end

  a_end_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> (open_count != '0) && (end_ch == open_ch[end_id[SLOT_SEL_W-1:0]]));

  // every B1 token comes from an issue token, also in the first cycle after reset
  a_b1_from_issue :
  assert property (@(posedge clk) disable iff (!rst_n) b1_valid |-> $past(tok_valid));

  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) open_count <= ID_W'(MAX_OPEN));

  a_issue_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) issue_block |-> match_cur || (|match_later));

  a_end_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid && (end_nblk != '0) && (cur_id == end_id) |-> end_nblk == cur_issued);

  // The three-entry visit buffers for later stages rely on this spacing: a
  // visit's first token leaves issue exactly two cycles after its load, and
  // two visit ends are at least two cycles apart.
  a_load_first_token :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> ##2 (tok_valid && tok_first));

  a_end_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) end_now |=> !end_now);

  // Visits ended in the issue stage and not yet reported. Three ends are
  // five cycles apart at least, because the third visit enters the free
  // setup slot only after the second is loaded, so the five-stage end
  // pipeline holds two reports at most. The scheduler proofs take this
  // number as their END_HELD.
  localparam int END_HELD = 2;

  logic [2:0] end_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) end_held_q <= '0;
    else end_held_q <= end_held_q + 3'(end_now) - 3'(end_valid);
  end

  a_end_held :
  assert property (@(posedge clk) disable iff (!rst_n) end_held_q <= 3'(END_HELD));

  a_blk_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_block |=> blk_valid && (blk_ch == $past(
      issue_ch
  )) && (blk_idx == $past(
      issue_blk
  )));

  a_blk_only_issued :
  assert property (@(posedge clk) disable iff (!rst_n) blk_valid |-> $past(issue_block));

  // ===========================================================================
  // Epochs
  // ===========================================================================
  a_one_prompt_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) issue_block |-> $onehot0(prompt_vec));

  a_one_lead_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) issue_block |-> $onehot0(lead_epoch));

  // ===========================================================================
  // Memory code words are present before they are used
  // ===========================================================================
  a_track_cross :
  assert property (@(posedge clk) disable iff (!rst_n) track_cross && !track_skip |-> track_v1);
  a_track_skip :
  assert property (@(posedge clk) disable iff (!rst_n) track_skip |-> track_v2);
  a_data_cross :
  assert property (@(posedge clk) disable iff (!rst_n) data_cross && !data_skip |-> data_v1);
  a_data_skip :
  assert property (@(posedge clk) disable iff (!rst_n) data_skip |-> data_v2);

  a_code_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) code_rvalid |-> $past(code_req && code_gnt));

  // ===========================================================================
  // Accumulators of the visits in flight
  // ===========================================================================
  // A visit's row is read at B2 of its first token, never in the cycle the
  // next visit under the same tag writes it, and it is loaded at B3 while no
  // block of the previous visit is at B4.
  a_acc_rd_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_rd && acc_wr |-> acc_rd_tag != acc_wr_tag);

  a_acc_load :
  assert property (@(posedge clk) disable iff (!rst_n) acc_load |-> !(psum_valid && psum_block));

  // ===========================================================================
  // Split sums add up to the whole block
  // ===========================================================================
  function automatic logic [SUM_W-1:0] block_sum(input logic [BLOCK_SAMPLES-1:0][PROD_W-1:0] term);
    logic [SUM_W-1:0] total;
    total = '0;
    for (int n = 0; n < BLOCK_SAMPLES; n++) begin
      total = total + SUM_W'($signed(term[n]));
    end
    return total;
  endfunction

  for (genvar a = 0; a < NUM_ARMS; a++) begin : g_arm
    for (genvar c = 0; c < 2; c++) begin : g_comp
      a_split_whole :
      assert property (@(posedge clk) disable iff (!rst_n)
          tree_valid |=> psum_valid
                         && (SUM_W'($signed(
          psum_pre[a][c]
      )) + SUM_W'($signed(
          psum_post[a][c]
      )) == $past(
          block_sum(tree_term[a][c])
      )));
    end
  end

endmodule
