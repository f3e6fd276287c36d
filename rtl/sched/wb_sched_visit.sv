// =============================================================================
// wb_sched_visit.sv : state read, visit context and write-back
// =============================================================================
module wb_sched_visit
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_ARMS     = 6,
    parameter int NUM_BANDS    = 2,
    parameter int POS_BITS     = wb_pkg::POS_W,
    parameter int VISIT_LEN    = wb_pkg::VISIT_MAX,
    parameter int HALT_LAG     = wb_pkg::OVERRUN_LAG,
    parameter int WB_DEPTH     = 4
) (
    input logic clk,
    input logic rst_n,

    // selection
    input logic            cand_valid,
    input logic [CH_W-1:0] cand_ch,

    // channel status
    input own_state_e [NUM_CHANNELS-1:0]               own,
    input logic       [NUM_CHANNELS-1:0]               stopping,
    input logic       [NUM_CHANNELS-1:0]               commit,
    input band_e      [NUM_CHANNELS-1:0]               band,
    input logic       [NUM_CHANNELS-1:0][POS_BITS-1:0] pos,
    input logic       [   NUM_BANDS-1:0][POS_BITS-1:0] head_next,
    input logic                                        hold_valid,
    input logic       [        CH_W-1:0]               hold_ch,

    // engine
    wb_visit_if.sched visit,

    // status events
    output logic                      select_valid,
    output logic  [         CH_W-1:0] select_ch,
    output logic                      finish_valid,
    output logic  [         CH_W-1:0] finish_ch,
    output logic  [  VISIT_CNT_W-1:0] finish_nblk,
    output logic                      finish_dump,
    output logic                      land_valid,
    output logic  [         CH_W-1:0] land_ch,
    output logic                      land_dump,
    output logic                      land_applied,
    output logic  [COMMIT_MASK_W-1:0] land_mask,
    output logic                      land_band_we,
    output band_e                     land_band,
    output logic  [ NUM_CHANNELS-1:0] buffered,

    // engine ports of the state banks
    wb_bank_if.master cfg_port,
    wb_bank_if.master rate_port,
    wb_bank_if.master dyn_port,
    wb_bank_if.master shadow_port,
    wb_bank_if.master loop_port,
    wb_bank_if.master sec_port
);

  localparam int IDX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int ACC_W_ROW = acc_row_w(NUM_ARMS);
  localparam int STORE_W = dyn_store_w(NUM_ARMS);
  localparam int ROW_W = STORE_W + ACC_W_ROW;
  localparam int PTR_W = (WB_DEPTH > 1) ? $clog2(WB_DEPTH) : 1;
  localparam int CNT_W = $clog2(WB_DEPTH + 1);

  // the host owns every bank in this slot of the four-cycle frame
  localparam logic [1:0] HOST_SLOT = 2'd3;

  typedef struct packed {
    logic [CH_W-1:0]      ch;
    logic                 dump;
    logic [BLK_IDX_W-1:0] dump_blk;
  } entry_tag_t;

  typedef enum logic [1:0] {
    LAND_IDLE  = 2'd0,
    LAND_MERGE = 2'd1,
    LAND_WRITE = 2'd2
  } land_state_e;

  // ---------------------------------------------------------------------------
  // Bank frame
  // ---------------------------------------------------------------------------
  logic [1:0] phase_q;
  logic       engine_slot;
  logic       issue_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) phase_q <= '0;
    else phase_q <= phase_q + 2'd1;
  end

  assign engine_slot = (phase_q != HOST_SLOT);

  // a visit decided now reads the banks in the next cycle
  assign issue_slot  = (phase_q != HOST_SLOT - 2'd1);

  // ---------------------------------------------------------------------------
  // Write-back buffer state
  // ---------------------------------------------------------------------------
  entry_tag_t                buf_tag     [WB_DEPTH];
  logic       [   ROW_W-1:0] buf_rdata;
  logic       [   PTR_W-1:0] buf_raddr;
  logic       [   PTR_W-1:0] wr_ptr_q;
  logic       [   PTR_W-1:0] rd_ptr_q;
  logic       [   CNT_W-1:0] count_q;
  logic       [WB_DEPTH-1:0] slot_valid;
  logic                      head_ok_q;
  logic                      fwd_read;
  logic                      push;
  logic                      pop;

  // visits issued and not yet landed
  logic       [   CNT_W-1:0] owed_q;

  // ---------------------------------------------------------------------------
  // Candidate
  // ---------------------------------------------------------------------------
  // The root's channel state is registered before the checks. Position and band
  // cannot change while a channel stays IDLE, so a candidate that was IDLE
  // here and is still IDLE at the decision has its position in cand_pos_q.
  logic                      cand_q;
  logic       [    CH_W-1:0] cand_ch_q;
  logic       [POS_BITS-1:0] cand_pos_q;
  logic                      cand_band_q;
  logic       [   IDX_W-1:0] root_idx;
  logic       [   IDX_W-1:0] cand_idx;

  assign root_idx = cand_ch[IDX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_q <= 1'b0;
    end else begin
      cand_q <= cand_valid && (own[root_idx] == OWN_IDLE) && !stopping[root_idx];
    end
  end

  always_ff @(posedge clk) begin
    cand_ch_q   <= cand_ch;
    cand_pos_q  <= pos[root_idx];
    cand_band_q <= (NUM_BANDS > 1) ? band[root_idx] : 1'b0;
  end

  assign cand_idx = cand_ch_q[IDX_W-1:0];

  // ---------------------------------------------------------------------------
  // Decide
  // ---------------------------------------------------------------------------
  logic                   issue_q;
  logic [       CH_W-1:0] issue_ch_q;
  logic [VISIT_CNT_W-1:0] issue_nblk_q;
  logic                   issue_fwd_q;
  logic [      PTR_W-1:0] issue_fwd_idx_q;
  logic [      IDX_W-1:0] issue_idx;
  logic                   issue_go;

  logic                   rsp_q;
  logic [       CH_W-1:0] rsp_ch_q;
  logic [VISIT_CNT_W-1:0] rsp_nblk_q;
  logic                   rsp_fwd_q;

  logic                   ctx_valid_q;
  logic                   ctx_valid_d;
  logic                   ctx_take;

  logic [   POS_BITS-1:0] lag_now;
  logic                   cand_ok;
  logic                   read_free;
  logic                   credit_ok;
  logic                   accept;
  logic [VISIT_CNT_W-1:0] grant;
  logic                   fwd_hit;
  logic [      PTR_W-1:0] fwd_idx;

  // The lag is taken against the head of the issue cycle, so a channel is
  // never selected in the cycle its overrun halt begins.
  assign lag_now = head_next[cand_band_q] - cand_pos_q;
  assign ctx_take = ctx_valid_q && visit.start_ready;

  assign cand_ok   = cand_q
                     && (own[cand_idx] == OWN_IDLE)
                     && !stopping[cand_idx]
                     && !(hold_valid && (hold_ch == cand_ch_q))
                     && !lag_now[POS_BITS-1]
                     && (lag_now != '0)
                     && (lag_now < POS_BITS'(HALT_LAG));

  // The context register must be free by the time the read data returns, and
  // one visit at a time is between decision and context.
  assign read_free = !issue_q && !rsp_q && (!ctx_valid_q || ctx_take);
  assign credit_ok = (owed_q < CNT_W'(WB_DEPTH));
  assign accept = cand_ok && read_free && credit_ok && issue_slot;

  assign grant     = (lag_now >= POS_BITS'(VISIT_LEN)) ? VISIT_CNT_W'(VISIT_LEN)
                                                    : VISIT_CNT_W'(lag_now);

  // youngest buffered write-back of the candidate
  always_comb begin
    fwd_hit = 1'b0;
    fwd_idx = '0;
    for (int k = 0; k < WB_DEPTH; k++) begin
      logic [PTR_W-1:0] idx;
      idx = rd_ptr_q + PTR_W'(k);
      if ((k < int'(count_q)) && (buf_tag[idx].ch == cand_ch_q)) begin
        fwd_hit = 1'b1;
        fwd_idx = idx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
    end else begin
      issue_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      issue_ch_q      <= cand_ch_q;
      issue_nblk_q    <= grant;
      issue_fwd_q     <= fwd_hit;
      issue_fwd_idx_q <= fwd_idx;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  // The banks are read for every decided visit. A stop that arrives between
  // decision and issue drops the visit, so a stopping channel never starts one.
  assign issue_idx    = issue_ch_q[IDX_W-1:0];
  assign issue_go     = issue_q && !stopping[issue_idx];

  assign select_valid = issue_go;
  assign select_ch    = issue_ch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_q <= 1'b0;
    end else begin
      rsp_q <= issue_go;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_q) begin
      rsp_ch_q   <= issue_ch_q;
      rsp_nblk_q <= issue_nblk_q;
      rsp_fwd_q  <= issue_fwd_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Visit context
  // ---------------------------------------------------------------------------
  logic      [       CH_W-1:0] ctx_ch_q;
  logic      [VISIT_CNT_W-1:0] ctx_nblk_q;
  cfg_row_t                    ctx_cfg_q;
  rate_row_t                   ctx_rate_q;
  logic      [      ROW_W-1:0] ctx_dyn_q;
  sec_row_t                    ctx_sec_q;

  always_comb begin
    ctx_valid_d = ctx_valid_q;
    if (rsp_q) ctx_valid_d = 1'b1;
    else if (ctx_take) ctx_valid_d = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) ctx_valid_q <= 1'b0;
    else ctx_valid_q <= ctx_valid_d;
  end

  // The context flag also steers the read decision, so the engine's start
  // valid leaves a copy of it.
  logic start_valid;

  wb_port_reg #(
      .HAS_ENABLE(1'b0)
  ) u_start_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (ctx_valid_d),
      .q    (start_valid)
  );

  // A revisit takes the dynamic row from the write-back buffer when its last
  // write-back has not landed yet.
  always_ff @(posedge clk) begin
    if (rsp_q) begin
      ctx_ch_q   <= rsp_ch_q;
      ctx_nblk_q <= rsp_nblk_q;
      ctx_cfg_q  <= cfg_row_t'(cfg_port.rdata);
      ctx_rate_q <= rate_row_t'(rate_port.rdata);
      ctx_sec_q  <= sec_row_t'(sec_port.rdata);
      ctx_dyn_q  <= rsp_fwd_q ? buf_rdata : dyn_port.rdata;
    end
  end

  assign visit.start_valid = start_valid;
  assign visit.start_ch    = ctx_ch_q;
  assign visit.start_nblk  = ctx_nblk_q;
  assign visit.start_cfg   = ctx_cfg_q;
  assign visit.start_rate  = ctx_rate_q;
  assign visit.start_dyn   = dyn_unpack(DYN_ROW_W'(ctx_dyn_q[STORE_W-1:0]), NUM_ARMS);
  assign visit.start_acc   = ctx_dyn_q[ROW_W-1:STORE_W];
  assign visit.start_sec   = ctx_sec_q;
  assign visit.stop_mask   = stopping;

  // ---------------------------------------------------------------------------
  // Visit end
  // ---------------------------------------------------------------------------
  assign push              = visit.end_valid;
  assign finish_valid      = visit.end_valid;
  assign finish_ch         = visit.end_ch;
  assign finish_nblk       = visit.end_nblk;
  assign finish_dump       = visit.end_track_dump;

  always_ff @(posedge clk) begin
    if (push) begin
      buf_tag[wr_ptr_q] <= '{
          ch: visit.end_ch,
          dump: visit.end_track_dump,
          dump_blk: visit.end_dump_blk
      };
    end
  end

  always_comb begin
    buffered = '0;
    for (int i = 0; i < WB_DEPTH; i++) begin
      slot_valid[i] = (CNT_W'(PTR_W'(PTR_W'(i) - rd_ptr_q)) < count_q);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (slot_valid[i] && (buf_tag[i].ch == CH_W'(c))) buffered[c] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back rows
  // ---------------------------------------------------------------------------
  // The read port follows the oldest entry, except in the issue cycle of a
  // revisit that takes its row from the buffer. The oldest row is valid one
  // cycle after any push into an empty buffer, pop or forward read.
  assign fwd_read  = issue_q && issue_fwd_q;
  assign buf_raddr = fwd_read ? issue_fwd_idx_q : rd_ptr_q;

  wb_ram_1r1w #(
      .DEPTH(WB_DEPTH),
      .WIDTH(ROW_W),
      .MACRO("flops")
  ) u_buffer (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_q),
      .wr_data({visit.end_acc, STORE_W'(dyn_pack(visit.end_dyn, NUM_ARMS))}),
      .rd_en  (1'b1),
      .rd_addr(buf_raddr),
      .rd_data(buf_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ok_q <= 1'b0;
    end else begin
      head_ok_q <= (count_q != '0) && !pop && !fwd_read;
    end
  end

  // ---------------------------------------------------------------------------
  // Landing
  // ---------------------------------------------------------------------------
  land_state_e                     land_q;
  entry_tag_t                      head_tag;
  logic        [        ROW_W-1:0] head_row;
  dyn_row_t                        head_dyn;
  logic                            land_go;
  logic                            apply_check;
  logic                            apply_now;
  logic        [        IDX_W-1:0] head_idx;

  logic                            due_q;
  logic        [COMMIT_MASK_W-1:0] mask_q;
  rate_row_t                       rate_new_q;
  loop_row_t                       loop_new_q;
  logic        [   PRIM_CNT_W-1:0] prim_new_q;

  shadow_row_t                     shadow;
  rate_row_t                       rate_old;
  loop_row_t                       loop_old;
  logic        [    BLK_IDX_W-1:0] behind;
  dyn_row_t                        dyn_out;

  assign head_tag    = buf_tag[rd_ptr_q];
  assign head_row    = buf_rdata;
  assign head_dyn    = dyn_unpack(DYN_ROW_W'(head_row[STORE_W-1:0]), NUM_ARMS);
  assign head_idx    = head_tag.ch[IDX_W-1:0];

  // state reads go first, then write-backs, never in the host slot
  assign land_go     = engine_slot && !issue_q && (count_q != '0) && head_ok_q;
  assign apply_check = head_tag.dump && commit[head_idx];

  // The apply is decided from the live commit flag, because a disable may
  // cancel the commit while the rows are being merged.
  assign apply_now   = due_q && commit[head_idx];

  assign shadow      = shadow_row_t'(shadow_port.rdata);
  assign rate_old    = rate_row_t'(rate_port.rdata);
  assign loop_old    = loop_row_t'(loop_port.rdata);
  assign behind      = head_tag.dump_blk - shadow.commit_target;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      land_q <= LAND_IDLE;
    end else begin
      unique case (land_q)
        LAND_IDLE:  if (land_go && apply_check) land_q <= LAND_MERGE;
        LAND_MERGE: land_q <= LAND_WRITE;
        LAND_WRITE: if (land_go) land_q <= LAND_IDLE;
        default:    land_q <= LAND_IDLE;
      endcase
    end
  end

  // merge of the selected shadow groups
  always_ff @(posedge clk) begin
    if (land_q == LAND_MERGE) begin
      due_q      <= !behind[BLK_IDX_W-1];
      mask_q     <= shadow.commit_mask;
      prim_new_q <= head_dyn.prim_cnt + shadow.epoch_adj;

      rate_new_q <= rate_old;
      if (shadow.commit_mask[GRP_CARR_FREQ]) rate_new_q.carr_freq <= shadow.carr_freq;
      if (shadow.commit_mask[GRP_CODE_RATE]) rate_new_q.code_rate <= shadow.code_rate;
      if (shadow.commit_mask[GRP_BAND]) rate_new_q.band <= (NUM_BANDS > 1) ? shadow.band : BAND_L1;

      loop_new_q <= loop_old;
      if (shadow.commit_mask[GRP_LOOP]) begin
        loop_new_q.coef <= shadow.coef;
      end
    end
  end

  always_comb begin
    dyn_out = head_dyn;
    if ((land_q == LAND_WRITE) && apply_now && mask_q[GRP_EPOCH_ADJ]) dyn_out.prim_cnt = prim_new_q;
  end

  assign pop = land_go && ((land_q == LAND_WRITE) || ((land_q == LAND_IDLE) && !apply_check));

  assign land_valid = pop;
  assign land_ch = head_tag.ch;
  assign land_dump = head_tag.dump;
  assign land_applied = (land_q == LAND_WRITE) && apply_now;
  assign land_mask = mask_q;
  assign land_band_we = land_applied && mask_q[GRP_BAND];
  assign land_band = rate_new_q.band;

  // ---------------------------------------------------------------------------
  // Bank requests
  // ---------------------------------------------------------------------------
  logic apply_read;

  assign apply_read = land_go && (land_q == LAND_IDLE) && apply_check;

  assign cfg_port.req = issue_q;
  assign cfg_port.we = 1'b0;
  assign cfg_port.ch = issue_ch_q;
  assign cfg_port.wdata = '0;

  assign sec_port.req = issue_q;
  assign sec_port.we = 1'b0;
  assign sec_port.ch = issue_ch_q;
  assign sec_port.wdata = '0;

  assign dyn_port.req = issue_q || pop;
  assign dyn_port.we = !issue_q;
  assign dyn_port.ch = issue_q ? issue_ch_q : head_tag.ch;
  assign dyn_port.wdata = {head_row[ROW_W-1:STORE_W], STORE_W'(dyn_pack(dyn_out, NUM_ARMS))};

  assign rate_port.req     = issue_q || apply_read
                             || (pop && land_applied && (|mask_q[GRP_BAND:GRP_CARR_FREQ]));
  assign rate_port.we = !issue_q && !apply_read;
  assign rate_port.ch = issue_q ? issue_ch_q : head_tag.ch;
  assign rate_port.wdata = rate_new_q;

  assign shadow_port.req = apply_read;
  assign shadow_port.we = 1'b0;
  assign shadow_port.ch = head_tag.ch;
  assign shadow_port.wdata = '0;

  assign loop_port.req = apply_read || (pop && land_applied && mask_q[GRP_LOOP]);
  assign loop_port.we = !apply_read;
  assign loop_port.ch = head_tag.ch;
  assign loop_port.wdata = loop_new_q;

  // ---------------------------------------------------------------------------
  // Signals only the checker watches
  // ---------------------------------------------------------------------------
  // Block issue and the stop flag of a visit end are observed by the bound
  // checker. Engine ports are never refused, so their grants are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           unused;
  logic [DYN_ROW_W+ACC_W_ROW-1:0] land_row;

  assign land_row = {head_row[ROW_W-1:STORE_W], dyn_out};

  assign unused = ^{visit.blk_valid, visit.blk_ch, visit.blk_idx, visit.end_stopped,
                    cfg_port.gnt, cfg_port.rvalid, rate_port.gnt, rate_port.rvalid,
                    dyn_port.gnt, dyn_port.rvalid, shadow_port.gnt, shadow_port.rvalid,
                    loop_port.gnt, loop_port.rvalid, sec_port.gnt, sec_port.rvalid};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Pointers and credits
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      owed_q   <= '0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + PTR_W'(1);
      if (pop) rd_ptr_q <= rd_ptr_q + PTR_W'(1);
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
      owed_q  <= owed_q + CNT_W'(issue_go) - CNT_W'(pop);
    end
  end

endmodule
