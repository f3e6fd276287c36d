// =============================================================================
// wb_meas.sv : measurement registers, arming and record RAM
// =============================================================================
module wb_meas
  import wb_pkg::*;
  import wb_regs_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_BANDS    = 2
) (
    input logic           clk,
    input logic           rst_n,
          wb_reg_if.slave regs,
          wb_csr_if.meas  csr,
          wb_meas_if.meas meas
);

  localparam int ROW_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int CNT_W = 7;
  localparam int GEN_W = 8;
  localparam int WORD_SEL_W = 3;
  localparam int OFS_W = 14;
  localparam int PART_W = 16;
  localparam int PARTS = (NUM_CHANNELS + PART_W - 1) / PART_W;
  localparam int PART_CNT_W = $clog2(PART_W + 1);
  localparam int SETTLE = 3;
  localparam int YIELD_GAP = 8;
  localparam int YIELD_W = $clog2(YIELD_GAP);
  localparam int START_BACK = MEAS_PROMPT_MAX / BLOCK_SAMPLES;
  // Once MEAS_BLK is this far ahead of the head, no start block can be ahead
  // of MEAS_BLK - 4, and the 13-bit position compare would alias.
  localparam int FAR_BLOCKS = FUTURE_LIMIT + MEAS_MARGIN;
  localparam logic [BLK_IDX_W-1:0] HALF_RANGE = 32'h8000_0000;

  typedef struct packed {
    logic [SAMPLE_OFS_W-1:0] sample;
    logic [BLK_IDX_W-1:0]            blk;
    logic [PHASE_W-1:0]              phase;
    logic [CYCLE_W-1:0]              cycles;
    logic [SEC_IDX_W-1:0]            sec_idx;
    logic [PRIM_CNT_W-1:0]           prim_cnt;
    logic [FRAC_W-1:0]               frac;
    logic [CHIP_W-1:0]               chip;
    logic [GEN_W-1:0]                gen;
    meas_miss_e                      reason;
    logic                            missed;
    logic                            valid;
  } rec_row_t;

  localparam int REC_W = $bits(rec_row_t);

  typedef enum logic [2:0] {
    BUS_IDLE   = 3'd0,
    BUS_ARM    = 3'd1,
    BUS_REC    = 3'd2,
    BUS_DATA   = 3'd3,
    BUS_STATUS = 3'd4
  } bus_state_e;

  typedef enum logic [1:0] {
    SCAN_CLEAR  = 2'd0,
    SCAN_MISSED = 2'd1,
    SCAN_START  = 2'd2
  } scan_kind_e;

  // ===========================================================================
  // Register decode
  // ===========================================================================
  logic [     OFS_W-1:0] req_ofs;
  logic [     ROW_W-1:0] req_row;
  logic [WORD_SEL_W-1:0] req_word;
  logic                  req_reg;
  logic                  req_rec;
  logic                  req_rec_read;
  logic                  req_status_read;
  logic                  req_arm;
  logic                  req_error;

  assign req_ofs = regs.addr[OFS_W-1:0];
  assign req_row = req_ofs[5+:ROW_W];
  assign req_word = req_ofs[4:2];

  assign req_rec = (req_ofs[OFS_W-1:12] == 2'b01) && (32'(req_ofs[11:5]) < NUM_CHANNELS);
  assign req_reg = (req_ofs == MEAS_BLK) || (req_ofs == MEAS_SAMPLE) || (req_ofs == MEAS_CMD)
                   || (req_ofs == MEAS_STATUS);
  assign req_error = !(req_reg || req_rec);
  assign req_rec_read = req_rec && !regs.we;
  assign req_status_read = (req_ofs == MEAS_STATUS) && !regs.we;
  assign req_arm = (req_ofs == MEAS_CMD) && regs.we && (regs.wdata == MEAS_ARM);

  // ===========================================================================
  // Measurement state
  // ===========================================================================
  logic                                          armed_q;
  logic                                          done_q;
  logic       [       GEN_W-1:0]                 gen_q;
  logic       [       CNT_W-1:0]                 armed_cnt_q;
  logic       [       CNT_W-1:0]                 written_q;
  logic       [      SETTLE-1:0]                 settle_q;
  logic       [   BLK_IDX_W-1:0]                 blk_q;
  logic       [SAMPLE_OFS_W-1:0]                 sample_q;
  logic       [   BLK_IDX_W-1:0]                 arm_blk_q;
  logic       [SAMPLE_OFS_W-1:0]                 arm_sample_q;
  logic                                          far_q;
  logic       [NUM_CHANNELS-1:0]                 pending_q;
  logic       [   NUM_BANDS-1:0][ BLK_IDX_W-1:0] arm_diff_q;
  logic       [       PARTS-1:0][PART_CNT_W-1:0] armed_part_q;
  logic       [       PARTS-1:0][PART_CNT_W-1:0] start_part_q;
  logic                                          ev_meas_q;

  bus_state_e                                    bus_state_q;
  logic                                          locked;
  logic                                          settled;
  logic                                          arm_ok;
  logic                                          arm_accept;
  logic                                          answer_now;
  logic                                          rec_write;

  assign locked  = armed_q && !done_q;
  assign settled = (settle_q == '0);

  // ===========================================================================
  // ARM check: the difference to each head is registered, then compared
  // ===========================================================================
  always_comb begin
    arm_ok = !locked;
    for (int b = 0; b < NUM_BANDS; b++) begin
      if ((arm_diff_q[b] < BLK_IDX_W'(MEAS_MARGIN)) || (arm_diff_q[b] >= HALF_RANGE)) begin
        arm_ok = 1'b0;
      end
    end
  end

  assign arm_accept = (bus_state_q == BUS_ARM) && arm_ok;

  always_ff @(posedge clk) begin
    if ((bus_state_q == BUS_IDLE) && regs.req && req_arm) begin
      for (int b = 0; b < NUM_BANDS; b++) begin
        arm_diff_q[b] <= blk_q - csr.head[b];
      end
    end
  end

  // ===========================================================================
  // Start rule
  // ===========================================================================
  // A start block ahead of MEAS_BLK - 4 misses the code part at m - d_P for
  // every sample of the block. Positions are compared modulo 2^13 against the
  // block the ARM is checking, or the one it armed while the scan runs.
  function automatic logic start_late(input logic [POS_W-1:0] pos, input logic [POS_W-1:0] ref_pos,
                                      input logic far);
    logic [POS_W-1:0] ahead;
    ahead = pos - ref_pos;
    return !far && (ahead != '0) && (32'(ahead) < FUTURE_LIMIT);
  endfunction

  logic [       POS_W-1:0] arm_ref;
  logic                    arm_far;
  logic [NUM_CHANNELS-1:0] arm_late;
  logic [MAX_CHANNELS-1:0] active_all;
  logic [MAX_CHANNELS-1:0] late_all;

  assign arm_ref = POS_W'(blk_q - BLK_IDX_W'(START_BACK));
  assign arm_far = (arm_diff_q[0] >= BLK_IDX_W'(FAR_BLOCKS));

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_late
    assign arm_late[c] = meas.active[c] && start_late(meas.pos[c], arm_ref, arm_far);
  end

  assign active_all = MAX_CHANNELS'(meas.active);
  assign late_all   = MAX_CHANNELS'(arm_late);

  // ===========================================================================
  // Armed and START counts, one stage after the ARM
  // ===========================================================================
  logic [CNT_W-1:0] armed_sum;
  logic [CNT_W-1:0] start_sum;

  always_comb begin
    armed_sum = '0;
    start_sum = '0;
    for (int p = 0; p < PARTS; p++) begin
      armed_sum = armed_sum + CNT_W'(armed_part_q[p]);
      start_sum = start_sum + CNT_W'(start_part_q[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (arm_accept) begin
      for (int p = 0; p < PARTS; p++) begin
        armed_part_q[p] <= PART_CNT_W'($countones(active_all[p*PART_W+:PART_W]));
        start_part_q[p] <= PART_CNT_W'($countones(late_all[p*PART_W+:PART_W]));
      end
    end
  end

  // ===========================================================================
  // Background scan after the ARM
  // ===========================================================================
  // The scan owns the write port for NUM_CHANNELS + 1 cycles. It reads every
  // row and writes it back with VALID clear, or writes the START record or the
  // missed record of a channel that stopped since the ARM. Nothing else writes
  // a row while it runs, so the read and the write of a row need no bypass.
  // A host record read takes the read port and stalls the scan for a cycle,
  // at most once in YIELD_GAP cycles, so the scan still ends in time.
  logic                     scan_run_q;
  logic                     scan_step;
  logic                     scan_yield;
  logic       [YIELD_W-1:0] yield_q;
  logic       [  ROW_W-1:0] scan_row_q;
  logic                     s1_valid_q;
  logic       [  ROW_W-1:0] s1_row_q;
  scan_kind_e               s1_kind_q;
  meas_miss_e               s1_reason_q;
  logic                     scan_busy;
  scan_kind_e               scan_kind;
  logic       [  POS_W-1:0] scan_ref;

  assign scan_busy = scan_run_q || s1_valid_q;
  assign scan_ref  = POS_W'(arm_blk_q - BLK_IDX_W'(START_BACK));

  // the START count was taken at the ARM, so the position decides first
  always_comb begin
    scan_kind = SCAN_CLEAR;
    if (pending_q[scan_row_q]) begin
      if (start_late(meas.pos[scan_row_q], scan_ref, far_q)) scan_kind = SCAN_START;
      else if (!meas.active[scan_row_q]) scan_kind = SCAN_MISSED;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_run_q <= 1'b0;
      scan_row_q <= '0;
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= scan_step && !arm_accept;
      if (arm_accept) begin
        scan_run_q <= 1'b1;
        scan_row_q <= '0;
      end else if (scan_step) begin
        scan_run_q <= (32'(scan_row_q) != NUM_CHANNELS - 1);
        scan_row_q <= scan_row_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      yield_q <= '0;
    end else if (scan_yield) begin
      yield_q <= YIELD_W'(YIELD_GAP - 1);
    end else if (yield_q != '0) begin
      yield_q <= yield_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_step) begin
      s1_row_q <= scan_row_q;
      s1_kind_q <= scan_kind;
      s1_reason_q <= (scan_kind == SCAN_START) ? MISS_START
                     : (meas.overrun[scan_row_q] ? MISS_OVERRUN : MISS_DISABLE);
    end
  end

  // ===========================================================================
  // Missed records of channels that stop after the scan
  // ===========================================================================
  logic [NUM_CHANNELS-1:0] stopped;
  logic                    sel_valid_q;
  logic [       ROW_W-1:0] sel_row_q;
  logic                    sel_live;
  logic                    sel_write;

  logic [NUM_CHANNELS-1:0] sel_clr;

  // the record written in this cycle is left out, so it is not selected twice
  assign stopped = pending_q & ~sel_clr & ~meas.active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
      sel_row_q   <= '0;
    end else begin
      sel_valid_q <= |stopped;
      for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
        if (stopped[c]) sel_row_q <= ROW_W'(c);
      end
    end
  end

  // the selection is one cycle old, so the flags are read again
  assign sel_live = sel_valid_q && pending_q[sel_row_q] && !meas.active[sel_row_q];

  // ===========================================================================
  // Record RAM
  // ===========================================================================
  logic                 wr_en;
  logic     [ROW_W-1:0] wr_addr;
  rec_row_t             wr_data;
  logic                 rd_en;
  logic     [ROW_W-1:0] rd_addr;
  rec_row_t             rd_data;
  logic                 eng_write;
  logic                 host_want;
  logic                 host_read;

  assign eng_write = meas.rec_valid && (32'(meas.rec_ch) < NUM_CHANNELS)
                     && pending_q[meas.rec_ch[ROW_W-1:0]] && !scan_busy;
  assign sel_write = sel_live && !scan_busy && !eng_write;
  assign host_want = regs.req
                     && (((bus_state_q == BUS_IDLE) && req_rec_read) || (bus_state_q == BUS_REC));
  assign host_read = host_want && (!scan_run_q || (yield_q == '0));
  assign scan_step = scan_run_q && !host_read;
  assign scan_yield = scan_run_q && host_read;

  // read port: host, then scan
  assign rd_en = scan_step || host_read;
  assign rd_addr = host_read ? req_row : scan_row_q;

  // ===========================================================================
  // Host view of rows the scan has not written
  // ===========================================================================
  // A row at or past the scan, or the one it writes in the read cycle, is
  // returned as the scan will leave it. A missed record of a channel that
  // stopped after the ARM is not counted yet, so that row reads as cleared.
  logic     host_ahead;
  logic     host_fresh;
  logic     host_late;
  logic     host_start;
  logic     host_old_q;
  logic     host_start_q;
  rec_row_t host_rec;

  assign host_ahead = scan_run_q && (req_row >= scan_row_q);
  assign host_fresh = s1_valid_q && (req_row == s1_row_q);
  assign host_late = start_late(meas.pos[req_row], scan_ref, far_q);
  assign host_start = (host_fresh && (s1_kind_q == SCAN_START))
                      || (host_ahead && pending_q[req_row] && host_late);

  always_ff @(posedge clk) begin
    if (host_read) begin
      host_old_q   <= host_ahead || host_fresh;
      host_start_q <= host_start;
    end
  end

  always_comb begin
    host_rec = rd_data;
    if (host_start_q) begin
      host_rec        = '0;
      host_rec.valid  = 1'b1;
      host_rec.missed = 1'b1;
      host_rec.reason = MISS_START;
      host_rec.gen    = gen_q;
      host_rec.blk    = arm_blk_q;
      host_rec.sample = arm_sample_q;
    end else if (host_old_q) begin
      host_rec.valid = 1'b0;
    end
  end

  // write port: scan, then engine record, then missed record
  always_comb begin
    wr_en     = 1'b0;
    wr_addr   = s1_row_q;
    wr_data   = '0;
    rec_write = 1'b0;
    if (s1_valid_q) begin
      wr_en = 1'b1;
      if (s1_kind_q == SCAN_CLEAR) begin
        wr_data       = rd_data;
        wr_data.valid = 1'b0;
      end else begin
        wr_data.valid  = 1'b1;
        wr_data.missed = 1'b1;
        wr_data.reason = s1_reason_q;
        wr_data.gen    = gen_q;
        wr_data.blk    = arm_blk_q;
        wr_data.sample = arm_sample_q;
        rec_write      = (s1_kind_q == SCAN_MISSED);
      end
    end else if (eng_write) begin
      wr_en            = 1'b1;
      wr_addr          = meas.rec_ch[ROW_W-1:0];
      wr_data.valid    = 1'b1;
      wr_data.gen      = gen_q;
      wr_data.chip     = meas.rec_chip;
      wr_data.frac     = meas.rec_frac;
      wr_data.prim_cnt = meas.rec_prim_cnt;
      wr_data.sec_idx  = meas.rec_sec_idx;
      wr_data.cycles   = meas.rec_cycles;
      wr_data.phase    = meas.rec_phase;
      wr_data.blk      = arm_blk_q;
      wr_data.sample   = arm_sample_q;
      rec_write        = 1'b1;
    end else if (sel_write) begin
      wr_en          = 1'b1;
      wr_addr        = sel_row_q;
      wr_data.valid  = 1'b1;
      wr_data.missed = 1'b1;
      wr_data.reason = meas.overrun[sel_row_q] ? MISS_OVERRUN : MISS_DISABLE;
      wr_data.gen    = gen_q;
      wr_data.blk    = arm_blk_q;
      wr_data.sample = arm_sample_q;
      rec_write      = 1'b1;
    end
  end

  wb_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(REC_W),
      .MACRO("fakeregfile_64x64")
  ) u_rec_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // ===========================================================================
  // Pending flags
  // ===========================================================================
  logic [NUM_CHANNELS-1:0] pending_clr;

  always_comb begin
    sel_clr = '0;
    if (sel_write) sel_clr[sel_row_q] = 1'b1;
  end

  always_comb begin
    pending_clr = '0;
    if (scan_step && (scan_kind != SCAN_CLEAR)) pending_clr[scan_row_q] = 1'b1;
    if (meas.rec_valid) pending_clr[meas.rec_ch[ROW_W-1:0]] = 1'b1;
    if (sel_write) pending_clr[sel_row_q] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (arm_accept) begin
      pending_q <= meas.active;
    end else begin
      pending_q <= pending_q & ~pending_clr;
    end
  end

  // ===========================================================================
  // Registers and status
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_cnt_q <= '0;
    end else if (settle_q[SETTLE-1]) begin
      armed_cnt_q <= armed_sum;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q      <= 1'b0;
      done_q       <= 1'b0;
      gen_q        <= '0;
      written_q    <= '0;
      settle_q     <= '0;
      ev_meas_q    <= 1'b0;
      blk_q        <= '0;
      sample_q     <= '0;
      arm_blk_q    <= '0;
      arm_sample_q <= '0;
      far_q        <= 1'b0;
    end else begin
      settle_q  <= {arm_accept, settle_q[SETTLE-1:1]};
      ev_meas_q <= 1'b0;

      if (answer_now && regs.we && !locked) begin
        if (req_ofs == MEAS_BLK) blk_q <= regs.wdata;
        if (req_ofs == MEAS_SAMPLE) sample_q <= regs.wdata[SAMPLE_OFS_W-1:0];
      end

      if (arm_accept) begin
        armed_q      <= 1'b1;
        done_q       <= 1'b0;
        gen_q        <= gen_q + 1'b1;
        arm_blk_q    <= blk_q;
        arm_sample_q <= sample_q;
        far_q        <= arm_far;
      end

      // the START records count from the ARM, the scan only stores them
      if (settle_q[SETTLE-1]) begin
        written_q <= start_sum + CNT_W'(rec_write);
      end else if (rec_write) begin
        written_q <= written_q + 1'b1;
      end

      // the counts are loaded one cycle after the ARM
      if (armed_q && !done_q && !settle_q[SETTLE-1] && (written_q == armed_cnt_q)) begin
        done_q    <= 1'b1;
        ev_meas_q <= 1'b1;
      end
    end
  end

  assign meas.blk = arm_blk_q;
  assign meas.sample = arm_sample_q;
  assign meas.pending = pending_q;
  assign csr.ev_meas = ev_meas_q;

  // ===========================================================================
  // Bus
  // ===========================================================================
  // Status reads wait for the counts, a constant three cycles.
  assign answer_now = (bus_state_q == BUS_IDLE) && regs.req && !req_arm && !req_rec_read
                      && !req_status_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_state_q <= BUS_IDLE;
    end else begin
      unique case (bus_state_q)
        BUS_IDLE: begin
          if (regs.req && req_arm) bus_state_q <= BUS_ARM;
          else if (regs.req && req_rec_read) bus_state_q <= host_read ? BUS_DATA : BUS_REC;
          else if (regs.req && req_status_read) bus_state_q <= BUS_STATUS;
        end
        BUS_REC:    if (host_read) bus_state_q <= BUS_DATA;
        BUS_STATUS: if (settled && !arm_accept) bus_state_q <= BUS_IDLE;
        default:    bus_state_q <= BUS_IDLE;
      endcase
    end
  end

  logic [31:0] rec_word;
  logic [31:0] reg_word;

  always_comb begin
    case (req_word)
      3'd0: rec_word = 32'({host_rec.gen, 4'd0, host_rec.reason, host_rec.missed, host_rec.valid});
      3'd1: rec_word = 32'(host_rec.chip);
      3'd2: rec_word = host_rec.frac;
      3'd3: rec_word = 32'({host_rec.sec_idx, host_rec.prim_cnt});
      3'd4: rec_word = host_rec.cycles;
      3'd5: rec_word = host_rec.phase;
      3'd6: rec_word = host_rec.blk;
      default: rec_word = 32'(host_rec.sample);
    endcase
  end

  always_comb begin
    reg_word = '0;
    if (req_ofs == MEAS_BLK) reg_word = blk_q;
    if (req_ofs == MEAS_SAMPLE) reg_word = 32'(sample_q);
  end

  always_comb begin
    regs.done  = 1'b0;
    regs.err   = 1'b0;
    regs.rdata = '0;
    unique case (bus_state_q)
      BUS_DATA: begin
        regs.done  = 1'b1;
        regs.rdata = rec_word;
      end
      BUS_ARM: begin
        regs.done = 1'b1;
        regs.err  = !arm_ok;
      end
      BUS_STATUS: begin
        regs.done  = settled;
        regs.rdata = {gen_q, 1'b0, written_q, 1'b0, armed_cnt_q, 6'd0, done_q, armed_q};
      end
      default: begin
        if (answer_now) begin
          regs.done = 1'b1;
          if (req_error) begin
            regs.err = 1'b1;
          end else if (regs.we) begin
            if ((req_ofs == MEAS_BLK) || (req_ofs == MEAS_SAMPLE)) regs.err = locked;
            if (req_ofs == MEAS_CMD) regs.err = 1'b1;
          end else begin
            regs.rdata = reg_word;
          end
        end
      end
    endcase
  end

endmodule
