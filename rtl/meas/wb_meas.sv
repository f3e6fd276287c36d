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
  localparam int PAIRS = NUM_CHANNELS / 2;
  localparam int PAIR_W = ROW_W - 1;
  localparam int HALVES = 2;
  localparam int CNT_W = 7;
  localparam int GEN_W = 8;
  localparam int WORD_SEL_W = 3;
  localparam int OFS_W = 14;
  localparam int SETTLE = 3;
  localparam int YIELD_GAP = 8;
  localparam int YIELD_W = $clog2(YIELD_GAP);
  localparam int START_BACK = MEAS_PROMPT_MAX / BLOCK_SAMPLES;
  localparam int HALF_W = BLK_IDX_W / 2;
  localparam int LOW_POS_W = $clog2(FUTURE_LIMIT);
  // Once MEAS_BLK is this far ahead of the head, no start block can be ahead
  // of MEAS_BLK - 4, and the 13-bit position compare would alias.
  localparam int FAR_BLOCKS = FUTURE_LIMIT + MEAS_MARGIN;

  if ((NUM_CHANNELS % 2 != 0) || (NUM_CHANNELS < 4)) begin : g_bad_channels
    $error("wb_meas: the record RAM halves need an even channel count of 4 or more");
  end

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

  typedef enum logic [1:0] {
    BUS_IDLE   = 2'd0,
    BUS_REC    = 2'd1,
    BUS_DATA   = 2'd2,
    BUS_STATUS = 2'd3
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
  logic [    PAIR_W-1:0] req_pair;
  logic                  req_half;
  logic [WORD_SEL_W-1:0] req_word;
  logic                  req_reg;
  logic                  req_rec;
  logic                  req_rec_read;
  logic                  req_status_read;
  logic                  req_arm;
  logic                  req_error;

  assign req_ofs = regs.addr[OFS_W-1:0];
  assign req_row = req_ofs[5+:ROW_W];
  assign req_pair = req_row[ROW_W-1:1];
  assign req_half = req_row[0];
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
  logic                             armed_q;
  logic                             done_q;
  logic       [          GEN_W-1:0] gen_q;
  logic       [          CNT_W-1:0] armed_cnt_q;
  logic       [          CNT_W-1:0] written_q;
  logic       [         SETTLE-1:0] settle_q;
  logic       [      BLK_IDX_W-1:0] blk_q;
  logic       [   SAMPLE_OFS_W-1:0] sample_q;
  logic       [      BLK_IDX_W-1:0] arm_blk_q;
  logic       [   SAMPLE_OFS_W-1:0] arm_sample_q;
  logic       [          POS_W-1:0] arm_ref_q;
  logic       [POS_W-LOW_POS_W-1:0] arm_ref_next_q;
  logic                             far_q;
  logic       [   NUM_CHANNELS-1:0] pending_q;
  logic       [   NUM_CHANNELS-1:0] late_q;
  logic                             wipe_q;
  logic                             ev_meas_q;
  logic                             hold_valid_q;

  // port registers
  logic       [      BLK_IDX_W-1:0] port_blk_q;
  logic       [   SAMPLE_OFS_W-1:0] port_sample_q;
  logic                             bus_done_q;
  logic                             bus_err_q;
  logic       [               31:0] bus_rdata_q;

  bus_state_e                       bus_state_q;
  logic                             locked;
  logic                             settled;
  logic                             counting;
  logic                             choosing;
  logic                             scan_busy;
  logic                             arm_ok;
  logic                             arm_far;
  logic                             arm_accept;
  logic                             bus_start;
  logic                             answer_now;
  logic       [                1:0] scan_count;

  assign locked   = armed_q && !done_q;
  assign settled  = (settle_q == '0);
  assign counting = settle_q[SETTLE-1] || settle_q[SETTLE-2];
  assign choosing = settle_q[SETTLE-1];

  // ===========================================================================
  // ARM check
  // ===========================================================================
  // The head is taken into a register every cycle, so the ARM is decided in
  // the cycle of its request against a head one cycle old. The channels are
  // armed at the end of that cycle, two cycles after the head that was
  // compared, also while the head advances a block per cycle.
  logic [NUM_BANDS-1:0][BLK_IDX_W-1:0] head_q;
  logic [NUM_BANDS-1:0][BLK_IDX_W-1:0] arm_diff;
  logic [NUM_BANDS-1:0]                arm_near;
  logic [NUM_BANDS-1:0]                arm_behind;
  logic [NUM_BANDS-1:0]                arm_high_zero;

  always_ff @(posedge clk) begin
    head_q <= csr.head;
  end

  for (genvar b = 0; b < NUM_BANDS; b++) begin : g_arm_diff
    wb_blk_diff #(
        .REGISTERED(1'b0)
    ) u_arm_diff (
        .clk (clk),
        .load(1'b0),
        .blk (blk_q),
        .head(head_q[b]),
        .diff(arm_diff[b])
    );

    assign arm_high_zero[b] = (arm_diff[b][BLK_IDX_W-1:HALF_W] == '0);
    assign arm_near[b] = arm_high_zero[b] && (arm_diff[b][HALF_W-1:0] < HALF_W'(MEAS_MARGIN));
    assign arm_behind[b] = arm_diff[b][BLK_IDX_W-1];
  end

  assign arm_ok = !locked && !scan_busy && !hold_valid_q && (arm_near == '0) && (arm_behind == '0);
  assign arm_far = !arm_high_zero[0] || (arm_diff[0][HALF_W-1:0] >= HALF_W'(FAR_BLOCKS));

  assign arm_accept = bus_start && req_arm && arm_ok;

  logic [POS_W-1:0] arm_ref;

  assign arm_ref = POS_W'(blk_q - BLK_IDX_W'(START_BACK));

  // ===========================================================================
  // Start rule
  // ===========================================================================
  // A start block ahead of MEAS_BLK - 4 misses the code part at m - d_P for
  // every sample of the block. Positions are compared modulo 2^13 against the
  // block that the last ARM took. The test (pos - ref) mod 2^13 in
  // [1, FUTURE_LIMIT) is split at bit 11: the two upper bits of pos must equal
  // those of ref, or those plus one when the lower bits borrow, so only an
  // 11-bit comparison runs before the match.
  //
  // The choice is made once, in the cycle after the ARM, and kept in late_q.
  // Only there does every position equal the channel's start block or lie at
  // or before MEAS_BLK - 4, because no head has reached MEAS_BLK - 4 yet.
  // While a backlog drains, positions move into the window within a few
  // cycles, and a START channel can be visited before the scan reaches it.
  if ((1 << LOW_POS_W) != FUTURE_LIMIT) begin : g_bad_limit
    $error("wb_meas: the start rule needs FUTURE_LIMIT to be a power of two");
  end

  logic [NUM_CHANNELS-1:0] late;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_late
    logic [POS_W-1:0] pos;
    logic             borrow;
    logic             upper_match;
    assign pos = meas.pos[c];
    assign borrow = (pos[LOW_POS_W-1:0] < arm_ref_q[LOW_POS_W-1:0]);
    assign upper_match = borrow ? (pos[POS_W-1:LOW_POS_W] == arm_ref_next_q)
                                : (pos[POS_W-1:LOW_POS_W] == arm_ref_q[POS_W-1:LOW_POS_W]);
    assign late[c] = pending_q[c] && !far_q && upper_match && (pos != arm_ref_q);
  end

  // A START channel loses its pending flag with the choice, so the engine
  // never latches it and no engine record of it is taken. The flags are
  // cleared at a reset, because the scan after a reset reads them too.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_q <= '0;
    end else if (choosing) begin
      late_q <= late;
    end
  end

  // ===========================================================================
  // START count
  // ===========================================================================
  logic [CNT_W-1:0] start_count;

  assign start_count = CNT_W'($countones(late_q));

  // ===========================================================================
  // Background scan after the ARM
  // ===========================================================================
  // The record RAM is split into even and odd channels, and the scan visits
  // one row of each half per cycle. It reads every row and writes it back with
  // VALID clear, or writes the START record or the missed record of a channel
  // that stopped since the ARM. A host record read takes the read ports and
  // stalls the scan for a cycle, at most once in YIELD_GAP cycles.
  //
  // An engine record that arrives while the scan runs is held for a cycle and
  // written from the hold register. The scan does not step in the cycle the
  // record arrives, so its write stage is empty when the held record writes,
  // and it does not step where it would read the pair being written, because
  // the macro leaves that read undefined. A row written ahead of the scan
  // keeps VALID when the scan reaches it (see the keep test below).
  logic                                scan_run_q;
  logic                                scan_step;
  logic                                scan_yield;
  logic       [YIELD_W-1:0]            yield_q;
  logic       [ PAIR_W-1:0]            scan_pair_q;
  logic                                s1_valid_q;
  logic       [ PAIR_W-1:0]            s1_pair_q;
  scan_kind_e [ HALVES-1:0]            s1_kind_q;
  meas_miss_e [ HALVES-1:0]            s1_reason_q;
  scan_kind_e [ HALVES-1:0]            scan_kind;
  logic       [ HALVES-1:0][ROW_W-1:0] scan_row;
  logic                                scan_wait;

  assign scan_busy = scan_run_q || s1_valid_q;

  // The scan is at its first pair in the cycle of the choice, so the rows
  // of that pair take the choice before it is registered.
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      scan_row[h]  = {scan_pair_q, 1'(h)};
      scan_kind[h] = SCAN_CLEAR;
      if (choosing ? late[h] : late_q[scan_row[h]]) scan_kind[h] = SCAN_START;
      else if (pending_q[scan_row[h]] && !meas.active[scan_row[h]]) scan_kind[h] = SCAN_MISSED;
    end
  end

  // A reset starts a scan that clears VALID in every row (see current below).
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_run_q  <= 1'b1;
      scan_pair_q <= '0;
      s1_valid_q  <= 1'b0;
    end else begin
      s1_valid_q <= scan_step;
      if (arm_accept) begin
        scan_run_q  <= 1'b1;
        scan_pair_q <= '0;
      end else if (scan_step) begin
        scan_run_q  <= (32'(scan_pair_q) != PAIRS - 1);
        scan_pair_q <= scan_pair_q + 1'b1;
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
      s1_pair_q <= scan_pair_q;
      for (int h = 0; h < HALVES; h++) begin
        s1_kind_q[h] <= scan_kind[h];
        s1_reason_q[h] <= (scan_kind[h] == SCAN_START) ? MISS_START
                          : (meas.overrun[scan_row[h]] ? MISS_OVERRUN : MISS_DISABLE);
      end
    end
  end

  // ===========================================================================
  // Missed records of channels that stop after the scan
  // ===========================================================================
  // The row offered in this cycle is left out of the next choice whenever the
  // write port is free for it, without waiting for the flags that confirm the
  // write. This keeps the flag multiplexer out of the priority encoder. A row
  // left out but not written is chosen again in a later cycle.
  logic [NUM_CHANNELS-1:0] stopped;
  logic [NUM_CHANNELS-1:0] sel_taken;
  logic                    sel_valid_q;
  logic [       ROW_W-1:0] sel_row_q;
  logic                    scan_wrote_q;
  logic                    sel_free;
  logic                    sel_write;

  // The port stays shut for one cycle after the last scan write. A record
  // read moved by that write then cannot meet a missed record of its row.
  assign sel_free = sel_valid_q && !scan_busy && !scan_wrote_q && !meas.rec_valid && !hold_valid_q;

  always_comb begin
    sel_taken = '0;
    if (sel_free) sel_taken[sel_row_q] = 1'b1;
  end

  assign stopped = pending_q & ~sel_taken & ~meas.active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_q  <= 1'b0;
      sel_row_q    <= '0;
      scan_wrote_q <= 1'b0;
    end else begin
      sel_valid_q  <= |stopped;
      scan_wrote_q <= s1_valid_q;
      for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
        if (stopped[c]) sel_row_q <= ROW_W'(c);
      end
    end
  end

  // the choice is one cycle old, so the flags are read again
  assign sel_write = sel_free && pending_q[sel_row_q] && !meas.active[sel_row_q];

  // ===========================================================================
  // Engine record hold
  // ===========================================================================
  // A record is held while the scan is busy, and also when the hold is still
  // full, so records in consecutive cycles would each write a cycle late. A
  // missed record that the scan writes into the same row in the cycle of
  // arrival takes the row, because its flag was read first.
  logic             rec_take;
  logic             rec_hold;
  logic [ROW_W-1:0] hold_row_q;
  logic             hold_meets_scan;
  logic [ROW_W-1:0] rec_row;
  logic             scan_takes_row;

  assign rec_row = meas.rec_ch[ROW_W-1:0];
  assign scan_takes_row = s1_valid_q && (s1_pair_q == rec_row[ROW_W-1:1])
                          && (s1_kind_q[rec_row[0]] != SCAN_CLEAR);
  assign rec_take = meas.rec_valid && (32'(meas.rec_ch) < NUM_CHANNELS) && pending_q[rec_row]
                    && !scan_takes_row;
  assign rec_hold = rec_take && (scan_busy || hold_valid_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= rec_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_hold) hold_row_q <= rec_row;
  end

  assign hold_meets_scan = hold_valid_q && (hold_row_q[ROW_W-1:1] == scan_pair_q);

  // The flag checks are left out to keep the input multiplexers off the read
  // enables, so a record that is dropped also stalls the scan for a cycle.
  assign scan_wait = (meas.rec_valid && scan_run_q) || hold_meets_scan;

  // ===========================================================================
  // Record RAM
  // ===========================================================================
  logic                              eng_write;
  logic                              host_turn;
  logic                              host_meets;
  logic                              host_read;
  logic                              host_moved_q;
  logic                              host_bypass;
  logic                              single_write;
  logic     [ ROW_W-1:0]             single_row;
  rec_row_t                          single_rec;
  logic     [HALVES-1:0]             wr_en;
  logic     [HALVES-1:0][PAIR_W-1:0] wr_addr;
  rec_row_t [HALVES-1:0]             wr_data;
  logic     [HALVES-1:0]             rd_en;
  logic     [HALVES-1:0][PAIR_W-1:0] rd_addr;
  rec_row_t [HALVES-1:0]             rd_data;

  assign eng_write = rec_take && !rec_hold;
  // A record read always passes through BUS_REC, so the read port select
  // comes from registers and not from the host address decode.
  assign host_turn = (bus_state_q == BUS_REC) && (!scan_run_q || (yield_q == '0));

  // A read of the row written in this cycle moves to the next cycle, because
  // the macro leaves such a read undefined. The engine and missed-record
  // requests are compared without their flag checks to keep the flag
  // multiplexers off the read port. A request that writes nothing can then
  // move a read, which returns the same record one cycle later.
  assign host_meets = (s1_valid_q && (s1_pair_q == req_pair))
                      || (meas.rec_valid && (meas.rec_ch[ROW_W-1:0] == req_row))
                      || (hold_valid_q && (hold_row_q == req_row))
                      || (sel_free && (sel_row_q == req_row));
  assign host_read = host_turn && (host_moved_q || !host_meets);
  assign scan_step = scan_run_q && !host_read && !scan_wait;
  assign scan_yield = scan_run_q && host_read;

  // A moved read is made in the next cycle whatever meets it. An engine
  // record, direct or held, can still write its row there, so the read then
  // takes the record from the write port and leaves the RAM. The scan cannot
  // write that row there, because it reads no pair that a record meets.
  assign host_bypass = host_moved_q && single_write && (single_row == req_row);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_moved_q <= 1'b0;
    end else begin
      host_moved_q <= host_turn && !host_read;
    end
  end

  // read ports: host, then scan
  for (genvar h = 0; h < HALVES; h++) begin : g_read
    assign rd_en[h]   = scan_step || (host_read && !host_bypass && (req_half == 1'(h)));
    assign rd_addr[h] = host_read ? req_pair : scan_pair_q;
  end

  // ===========================================================================
  // Records of the current ARM
  // ===========================================================================
  // The scan keeps a row that holds an engine record of its own ARM. GEN
  // restarts at a reset while the record RAM keeps its rows, so the scan
  // after a reset keeps nothing. From then on every valid row carries the GEN
  // of the last ARM or of the current one, and the GEN compare is exact.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wipe_q <= 1'b1;
    end else if (s1_valid_q && !scan_run_q) begin
      wipe_q <= 1'b0;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic current(input rec_row_t row);
    return row.valid && !row.missed && (row.gen == gen_q) && !wipe_q;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Host view of rows the scan has not written
  // ===========================================================================
  // A row at or past the scan is returned as the scan will leave it. A missed
  // record of a channel that stopped after the ARM is not counted yet, so that
  // row reads as cleared, and an engine record written ahead of the scan keeps
  // VALID. The row the scan writes in this cycle is never read.
  logic     host_ahead;
  logic     host_start;
  logic     host_old_q;
  logic     host_start_q;
  logic     host_bypass_q;
  rec_row_t host_bypass_rec_q;
  rec_row_t host_rec;

  assign host_ahead = scan_run_q && (req_pair >= scan_pair_q);
  assign host_start = host_ahead && late_q[req_row];

  always_ff @(posedge clk) begin
    if (host_read) begin
      host_old_q    <= host_ahead;
      host_start_q  <= host_start;
      host_bypass_q <= host_bypass;
    end
    if (host_bypass) host_bypass_rec_q <= single_rec;
  end

  always_comb begin
    host_rec = host_bypass_q ? host_bypass_rec_q : rd_data[req_half];
    if (host_start_q) begin
      host_rec        = '0;
      host_rec.valid  = 1'b1;
      host_rec.missed = 1'b1;
      host_rec.reason = MISS_START;
      host_rec.gen    = gen_q;
      host_rec.blk    = arm_blk_q;
      host_rec.sample = arm_sample_q;
    end else if (host_old_q) begin
      host_rec.valid = current(host_rec);
    end
  end

  // ===========================================================================
  // Write ports: scan, then held record, engine record and missed record
  // ===========================================================================
  rec_row_t missed_rec;
  rec_row_t engine_rec;

  always_comb begin
    missed_rec        = '0;
    missed_rec.valid  = 1'b1;
    missed_rec.missed = 1'b1;
    missed_rec.gen    = gen_q;
    missed_rec.blk    = arm_blk_q;
    missed_rec.sample = arm_sample_q;
  end

  always_comb begin
    engine_rec          = '0;
    engine_rec.valid    = 1'b1;
    engine_rec.gen      = gen_q;
    engine_rec.chip     = meas.rec_chip;
    engine_rec.frac     = meas.rec_frac;
    engine_rec.prim_cnt = meas.rec_prim_cnt;
    engine_rec.sec_idx  = meas.rec_sec_idx;
    engine_rec.cycles   = meas.rec_cycles;
    engine_rec.phase    = meas.rec_phase;
    engine_rec.blk      = arm_blk_q;
    engine_rec.sample   = arm_sample_q;
  end

  rec_row_t hold_rec_q;

  always_ff @(posedge clk) begin
    if (rec_hold) hold_rec_q <= engine_rec;
  end

  // one held, engine or missed record, into the half of its channel
  always_comb begin
    single_write = 1'b0;
    single_row   = sel_row_q;
    single_rec   = missed_rec;
    if (hold_valid_q) begin
      single_write = 1'b1;
      single_row   = hold_row_q;
      single_rec   = hold_rec_q;
    end else if (eng_write) begin
      single_write = 1'b1;
      single_row   = meas.rec_ch[ROW_W-1:0];
      single_rec   = engine_rec;
    end else if (sel_write) begin
      single_write      = 1'b1;
      single_rec.reason = meas.overrun[sel_row_q] ? MISS_OVERRUN : MISS_DISABLE;
    end
  end

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      wr_en[h]   = 1'b0;
      wr_addr[h] = s1_pair_q;
      wr_data[h] = missed_rec;
      if (s1_valid_q) begin
        wr_en[h] = 1'b1;
        if (s1_kind_q[h] == SCAN_CLEAR) begin
          wr_data[h]       = rd_data[h];
          wr_data[h].valid = current(rd_data[h]);
        end else begin
          wr_data[h].reason = s1_reason_q[h];
        end
      end else if (single_write && (single_row[0] == 1'(h))) begin
        wr_en[h]   = 1'b1;
        wr_addr[h] = single_row[ROW_W-1:1];
        wr_data[h] = single_rec;
      end
    end
  end

  // missed records stored by the scan in this cycle
  always_comb begin
    scan_count = '0;
    if (s1_valid_q) begin
      for (int h = 0; h < HALVES; h++) begin
        if (s1_kind_q[h] == SCAN_MISSED) scan_count = scan_count + 1'b1;
      end
    end
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    wb_ram_1r1w #(
        .DEPTH(PAIRS),
        .WIDTH(REC_W),
        .MACRO("fakeregfile_32x46")
    ) u_rec_ram (
        .clk    (clk),
        .wr_en  (wr_en[h]),
        .wr_addr(wr_addr[h]),
        .wr_data(wr_data[h]),
        .rd_en  (rd_en[h]),
        .rd_addr(rd_addr[h]),
        .rd_data(rd_data[h])
    );
  end

  // ===========================================================================
  // Pending flags
  // ===========================================================================
  // The scan clears the flags of its rows from the registered stage, one cycle
  // after it reads them, to keep its row decoder off the flag inputs.
  logic [NUM_CHANNELS-1:0] pending_clr;

  always_comb begin
    pending_clr = '0;
    for (int h = 0; h < HALVES; h++) begin
      if (s1_valid_q && (s1_kind_q[h] != SCAN_CLEAR)) pending_clr[{s1_pair_q, 1'(h)}] = 1'b1;
    end
    if (meas.rec_valid) pending_clr[meas.rec_ch[ROW_W-1:0]] = 1'b1;
    if (sel_write) pending_clr[sel_row_q] = 1'b1;
    if (choosing) pending_clr = pending_clr | late;
  end

  // The flags leave the block from their own registers without a copy, because
  // a copy would add a flip-flop for every channel.
  logic [NUM_CHANNELS-1:0] pending_next;

  assign pending_next = arm_accept ? meas.active : (pending_q & ~pending_clr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_next;
    end
  end

  // ===========================================================================
  // Record count
  // ===========================================================================
  // The single write is counted last, as the choice between two sums formed
  // ahead of it, because its flag checks arrive late from the inputs. It is
  // never made while the scan writes, and the START records count from the
  // ARM, the scan only stores them. A row that the scan keeps is not counted
  // again.
  logic [CNT_W-1:0] count_base;
  logic [CNT_W-1:0] count_plus;

  assign count_base = (settle_q[SETTLE-2] ? start_count : written_q) + CNT_W'(scan_count);
  assign count_plus = count_base + 1'b1;

  // ===========================================================================
  // Registers and status
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_cnt_q <= '0;
    end else if (settle_q[SETTLE-1]) begin
      armed_cnt_q <= CNT_W'($countones(pending_q));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q        <= 1'b0;
      done_q         <= 1'b0;
      gen_q          <= '0;
      written_q      <= '0;
      settle_q       <= '0;
      ev_meas_q      <= 1'b0;
      blk_q          <= '0;
      sample_q       <= '0;
      arm_blk_q      <= '0;
      arm_sample_q   <= '0;
      arm_ref_q      <= '0;
      arm_ref_next_q <= '0;
      far_q          <= 1'b0;
    end else begin
      settle_q  <= {arm_accept, settle_q[SETTLE-1:1]};
      ev_meas_q <= 1'b0;
      written_q <= single_write ? count_plus : count_base;

      if (answer_now && regs.we && !locked) begin
        if (req_ofs == MEAS_BLK) blk_q <= regs.wdata;
        if (req_ofs == MEAS_SAMPLE) sample_q <= regs.wdata[SAMPLE_OFS_W-1:0];
      end

      if (arm_accept) begin
        armed_q        <= 1'b1;
        done_q         <= 1'b0;
        gen_q          <= gen_q + 1'b1;
        arm_blk_q      <= blk_q;
        arm_sample_q   <= sample_q;
        arm_ref_q      <= arm_ref;
        arm_ref_next_q <= arm_ref[POS_W-1:LOW_POS_W] + 1'b1;
        far_q          <= arm_far;
      end

      // the counts are loaded two cycles after the ARM
      if (armed_q && !done_q && !counting && (written_q == armed_cnt_q)) begin
        done_q    <= 1'b1;
        ev_meas_q <= 1'b1;
      end
    end
  end

  wb_port_reg #(
      .WIDTH(BLK_IDX_W)
  ) u_port_blk (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (arm_accept),
      .d    (blk_q),
      .q    (port_blk_q)
  );

  wb_port_reg #(
      .WIDTH(SAMPLE_OFS_W)
  ) u_port_sample (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (arm_accept),
      .d    (sample_q),
      .q    (port_sample_q)
  );

  assign meas.blk = port_blk_q;
  assign meas.sample = port_sample_q;
  assign meas.pending = pending_q;
  assign csr.ev_meas = ev_meas_q;

  // ===========================================================================
  // Bus
  // ===========================================================================
  // Every access is answered from the answer registers, one cycle after the
  // cycle that decides it. A status read waits for the counts of an ARM,
  // three cycles after it, and a record read for its turn at the RAM. The
  // request is held in the answer cycle, so no access starts there. That
  // cycle is marked by a register of its own, because the done register
  // drives the port alone.
  logic        answer;
  logic        answer_err;
  logic [31:0] answer_rdata;
  logic [31:0] rec_word;
  logic [31:0] reg_word;
  logic [31:0] status_word;
  logic        answered_q;

  assign bus_start  = (bus_state_q == BUS_IDLE) && regs.req && !answered_q;
  assign answer_now = bus_start && !req_rec_read && !(req_status_read && !settled);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_state_q <= BUS_IDLE;
    end else begin
      unique case (bus_state_q)
        BUS_IDLE: begin
          if (bus_start && req_rec_read) bus_state_q <= BUS_REC;
          else if (bus_start && req_status_read && !settled) bus_state_q <= BUS_STATUS;
        end
        BUS_REC:    if (host_read) bus_state_q <= BUS_DATA;
        BUS_STATUS: if (settled) bus_state_q <= BUS_IDLE;
        default:    bus_state_q <= BUS_IDLE;
      endcase
    end
  end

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

  assign status_word = {gen_q, 1'b0, written_q, 1'b0, armed_cnt_q, 6'd0, done_q, armed_q};

  always_comb begin
    reg_word = '0;
    if (req_ofs == MEAS_BLK) reg_word = blk_q;
    if (req_ofs == MEAS_SAMPLE) reg_word = 32'(sample_q);
    if (req_ofs == MEAS_STATUS) reg_word = status_word;
  end

  always_comb begin
    answer       = 1'b0;
    answer_err   = 1'b0;
    answer_rdata = '0;
    unique case (bus_state_q)
      BUS_DATA: begin
        answer       = 1'b1;
        answer_rdata = rec_word;
      end
      BUS_STATUS: begin
        answer       = settled;
        answer_rdata = status_word;
      end
      default: begin
        if (answer_now) begin
          answer = 1'b1;
          if (req_error) begin
            answer_err = 1'b1;
          end else if (regs.we) begin
            if ((req_ofs == MEAS_BLK) || (req_ofs == MEAS_SAMPLE)) answer_err = locked;
            if (req_ofs == MEAS_CMD) answer_err = !arm_accept;
          end else begin
            answer_rdata = reg_word;
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answered_q  <= 1'b0;
      bus_err_q   <= 1'b0;
      bus_rdata_q <= '0;
    end else begin
      answered_q <= answer;
      bus_err_q  <= answer && answer_err;
      if (answer) bus_rdata_q <= answer_rdata;
    end
  end

  wb_port_reg #(
      .HAS_ENABLE(1'b0)
  ) u_bus_done (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (answer),
      .q    (bus_done_q)
  );

  assign regs.done  = bus_done_q;
  assign regs.err   = bus_err_q;
  assign regs.rdata = bus_rdata_q;

endmodule
