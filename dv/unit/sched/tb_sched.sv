// =============================================================================
// tb_sched.sv : channel scheduler unit testbench
// =============================================================================
`timescale 1ps / 1ps

module tb_sched;
  import wb_pkg::*;
  import wb_regs_pkg::*;

  parameter int NUM_CHANNELS = 4;
  parameter int NUM_ARMS = 6;
  parameter int NUM_BANDS = 2;
  parameter int CODE_SLOTS = 36;
  parameter int RANDOM_CYCLES = 60000;

  localparam int CORE_HALF_PS = 833;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int ACC_ROW_W = NUM_ARMS * 2 * ACC_W;
  localparam int DYN_ACC_W = DYN_ROW_W + ACC_ROW_W;
  localparam int DYN_WORDS = (DYN_ACC_W + 31) / 32;
  localparam int CFG_WORDS = (CFG_ROW_W + 31) / 32;
  localparam int RATE_WORDS = (RATE_ROW_W + 31) / 32;
  localparam int SHADOW_WORDS = (SHADOW_ROW_W + 31) / 32;
  localparam int LOOP_WORDS = (LOOP_ROW_W + 31) / 32;
  localparam int SEC_WORDS = (SEC_ROW_W + 31) / 32;
  localparam bit HAS_DATA = (NUM_ARMS == MAX_ARMS);

  // selection latency of the comparison tree, two levels per stage
  localparam int TREE_LEVELS = $clog2(NUM_CHANNELS);
  localparam int TREE_STAGES = (TREE_LEVELS + 1) / 2;

  // A channel counts as seen by the selector once it has been eligible for
  // the head register, the tree stages, the candidate and the accept stage.
  localparam int SEEN_WINDOW = TREE_STAGES + 3;

  // ---------------------------------------------------------------------------
  // Host wait bounds, derived from the bank frame
  // ---------------------------------------------------------------------------
  // The engine never uses a bank in the host slot of the four-cycle frame, so
  // one host bank access waits at most three cycles for its grant.
  localparam int GRANT_WAIT = 3;

  // request seen, bank request raised, grant, read data and done
  localparam int READ_BOUND = 1 + 1 + GRANT_WAIT + 1 + 1 + 1;

  // a write reads the row and then writes it back
  localparam int WRITE_BOUND = READ_BOUND + 1 + GRANT_WAIT + 1;

  // enable: one bank read per needed word, one cycle per skipped word
  localparam int ENABLE_READS = 7;
  localparam int ENABLE_STEPS = CFG_WORDS + RATE_WORDS + 1 + SEC_WORDS;
  localparam int ENABLE_BOUND = 1 + ENABLE_READS * (1 + 1 + GRANT_WAIT + 1)
                                + (ENABLE_STEPS - ENABLE_READS) + 1 + 2 + 1 + 1;

  // commit: two target reads, the shadow word write and the check
  localparam int COMMIT_BOUND = 1 + 2 * (1 + 1 + GRANT_WAIT + 1) + (SHADOW_WORDS - 2) + 1 + 1
                                + (1 + 1 + GRANT_WAIT + 1 + 1 + GRANT_WAIT + 1) + 1;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle;

  wb_visit_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS)
  ) visit ();

  wb_csr_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANDS   (NUM_BANDS)
  ) csr ();

  wb_reg_if regs ();
  wb_bank_if #(.WIDTH(RATE_ROW_W)) loop_rate ();
  wb_bank_if #(.WIDTH(LOOP_ROW_W)) loop_row ();
  wb_loop_req_if #(.NUM_CHANNELS(NUM_CHANNELS)) loop_req ();

  wb_meas_if #(.NUM_CHANNELS(NUM_CHANNELS)) meas_status ();

  // measurement pending flags, set only by the cases that need them
  logic [NUM_CHANNELS-1:0] meas_pending = '0;

  assign meas_status.pending = meas_pending;

  wb_sched #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS),
      .CODE_SLOTS  (CODE_SLOTS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .visit    (visit.sched),
      .csr      (csr.sched),
      .regs     (regs.slave),
      .loop_rate(loop_rate.bank),
      .loop_row (loop_row.bank),
      .loop_req (loop_req.sched),
      .meas     (meas_status.sched)
  );

  always #(CORE_HALF_PS) clk = !clk;

  // The loop assist stand-in reads the rate and loop banks at random, so host
  // accesses meet it, and never writes them.
  assign loop_rate.we    = 1'b0;
  assign loop_rate.wdata = '0;
  assign loop_row.we     = 1'b0;
  assign loop_row.wdata  = '0;

  int errors;
  int checks;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void expect_true(bit cond, string msg);
    checks++;
    if (!cond) fail(msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  logic [BLK_IDX_W-1:0] head;
  logic [BLK_IDX_W-1:0] head_init;
  logic [BLK_IDX_W-1:0] head_prev;
  int                   head_period;
  int                   head_count;
  bit                   head_run;
  logic [ THRESH_W-1:0] threshold;
  logic                 worst_clr;

  logic                 lag_clr;

  assign csr.head          = {NUM_BANDS{head}};
  assign csr.threshold     = threshold;
  assign csr.worst_lag_clr = worst_clr || lag_clr;

  // ---------------------------------------------------------------------------
  // Reference model of every channel
  // ---------------------------------------------------------------------------
  typedef enum int {
    M_INACTIVE = 0,
    M_IDLE     = 1,
    M_INFLIGHT = 2,
    M_APPLY    = 3
  } m_own_e;

  typedef struct {
    int unsigned          ch;
    bit                   dump;
    logic [BLK_IDX_W-1:0] dump_blk;
  } m_entry_t;

  m_own_e                          m_own             [NUM_CHANNELS];
  bit                              m_stop_req        [NUM_CHANNELS];
  bit                              m_stop            [NUM_CHANNELS];
  bit                              m_commit          [NUM_CHANNELS];
  logic        [COMMIT_MASK_W-1:0] m_mask            [NUM_CHANNELS];
  logic        [COMMIT_MASK_W-1:0] m_mask_req        [NUM_CHANNELS];
  logic        [    BLK_IDX_W-1:0] m_apply_blk       [NUM_CHANNELS];
  int                              m_applies         [NUM_CHANNELS];
  logic        [    BLK_IDX_W-1:0] m_pos             [NUM_CHANNELS];
  logic        [    BLK_IDX_W-1:0] m_issue           [NUM_CHANNELS];
  int                              m_buffered        [NUM_CHANNELS];
  cfg_row_t                        m_cfg             [NUM_CHANNELS];
  rate_row_t                       m_rate            [NUM_CHANNELS];
  logic        [    DYN_ACC_W-1:0] m_dyn             [NUM_CHANNELS];
  shadow_row_t                     m_shadow          [NUM_CHANNELS];
  loop_row_t                       m_loop            [NUM_CHANNELS];
  sec_row_t                        m_sec             [NUM_CHANNELS];
  int                              m_period          [NUM_CHANNELS];
  int                              m_phase           [NUM_CHANNELS];
  logic        [  SEEN_WINDOW-1:0] m_seen            [NUM_CHANNELS];
  logic        [  SEEN_WINDOW-1:0] m_seen_any        [NUM_CHANNELS];
  int                              m_wait            [NUM_CHANNELS];
  m_entry_t                        m_queue           [           $];

  int                              visits;
  int                              forwards;
  int                              apply_stops;
  int                              timed_disables;
  int                              deferred_landings;
  int                              apply_ripe;
  int                              rate_checks;
  string                           case_name;
  int                              case_errors;
  int                              m_starts          [NUM_CHANNELS];
  int                              m_blocks          [NUM_CHANNELS];
  int                              m_dumps           [NUM_CHANNELS];
  bit                              m_rate_due        [NUM_CHANNELS];
  rate_row_t                       m_rate_expect     [NUM_CHANNELS];
  int                              applies;
  int                              dumps;
  int                              stops_seen;
  int                              overruns_seen;
  int                              max_wait;
  int                              max_read_wait;
  int                              max_write_wait;
  int                              max_enable_wait;
  int                              max_commit_wait;
  int                              max_gap;
  int                              gap_checks;

  // loop assist stand-in
  typedef struct {
    int unsigned ch;
    bit          carr;
    bit          code;
  } m_post_t;

  bit                          m_post_due         [NUM_CHANNELS];
  bit                          m_no_post          [NUM_CHANNELS];
  m_own_e                      m_own_prev         [NUM_CHANNELS];
  logic        [BLK_IDX_W-1:0] m_pos_prev         [NUM_CHANNELS];
  m_post_t                     m_post_expect      [NUM_CHANNELS];
  int unsigned                 loop_fifo          [           $];
  int                          loop_delay;
  int                          loop_busy_pct;
  int                          loop_posts;
  int                          loop_dones;
  int                          loop_drops;
  int                          loop_stop_lands;
  int                          loop_applied_posts;
  int                          loop_held;
  int                          loop_grants;
  int                          post_errors;
  int                          hold_errors;
  int                          stop_post_errors;
  int                          drop_errors;

  function automatic logic [BLK_IDX_W-1:0] lag_of(int c);
    return head - m_pos[c];
  endfunction

  // A disable request counts from the moment the host starts it for the
  // channels that must lose the selection, and from its completion for the
  // channel that wins it, so the model is never ahead of the DUT.
  function automatic bit model_eligible(int c, bit early);
    logic [BLK_IDX_W-1:0] lag;
    lag = lag_of(c);
    return (m_own[c] == M_IDLE) && !(early && m_stop_req[c]) && !m_stop[c] && !lag[BLK_IDX_W-1]
           && (lag >= BLK_IDX_W'(threshold)) && (lag < BLK_IDX_W'(OVERRUN_LAG));
  endfunction

  function automatic logic [BLK_IDX_W-1:0] pos_of(logic [DYN_ACC_W-1:0] row);
    dyn_row_t dyn;
    dyn = dyn_row_t'(row[DYN_ROW_W-1:0]);
    return dyn.blk_pos;
  endfunction

  function automatic logic [CYCLE_W-1:0] version_of(logic [DYN_ACC_W-1:0] row);
    dyn_row_t dyn;
    dyn = dyn_row_t'(row[DYN_ROW_W-1:0]);
    return dyn.carr_cycles;
  endfunction

  function automatic bit is_dump_blk(int c, logic [BLK_IDX_W-1:0] blk);
    return ((blk + BLK_IDX_W'(m_phase[c])) % BLK_IDX_W'(m_period[c])) == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Host bus master
  // ---------------------------------------------------------------------------
  initial begin
    regs.req   = 1'b0;
    regs.we    = 1'b0;
    regs.addr  = '0;
    regs.wdata = '0;
  end

  task automatic reg_access(input bit we, input logic [HADDR_W-1:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit err, output int wait_cycles);
    @(negedge clk);
    regs.req   = 1'b1;
    regs.we    = we;
    regs.addr  = addr;
    regs.wdata = wdata;
    wait_cycles = 0;
    forever begin
      @(posedge clk);
      wait_cycles++;
      if (regs.done) break;
    end
    rdata = regs.rdata;
    err   = regs.err;
    @(negedge clk);
    regs.req = 1'b0;
  endtask

  function automatic logic [HADDR_W-1:0] page_addr(int c, logic [CHAN_PAGE_W-1:0] ofs);
    return CHAN_BASE + HADDR_W'(c * 32'h400) + HADDR_W'(ofs);
  endfunction

  function automatic logic [CHAN_PAGE_W-1:0] row_base(bank_e b);
    case (b)
      BANK_CFG:    return PAGE_CFG;
      BANK_RATE:   return PAGE_RATE;
      BANK_DYN:    return PAGE_DYN;
      BANK_SHADOW: return PAGE_SHADOW;
      BANK_LOOP:   return PAGE_LOOP;
      default:     return PAGE_SEC;
    endcase
  endfunction

  task automatic write_word(int c, bank_e b, int w, logic [31:0] data, bit expect_err);
    logic [31:0] rdata;
    bit          err;
    int          waited;
    reg_access(1'b1, page_addr(c, row_base(b) + CHAN_PAGE_W'(4 * w)), data, rdata, err, waited);
    expect_true(err == expect_err, $sformatf(
                "ch %0d bank %0d word %0d write err %0b, expected %0b", c, b, w, err, expect_err));
    if (!err && waited > max_write_wait) max_write_wait = waited;
  endtask

  task automatic read_word(int c, bank_e b, int w, output logic [31:0] data);
    bit err;
    int waited;
    reg_access(1'b0, page_addr(c, row_base(b) + CHAN_PAGE_W'(4 * w)), '0, data, err, waited);
    expect_true(!err, $sformatf("ch %0d bank %0d word %0d read got ERROR", c, b, w));
    if (waited > max_read_wait) max_read_wait = waited;
  endtask

  task automatic read_status(int c, output logic [31:0] status);
    bit err;
    int waited;
    reg_access(1'b0, page_addr(c, PAGE_STATUS), '0, status, err, waited);
    expect_true(!err, "STATUS read got ERROR");
  endtask

  task automatic command(int c, logic [31:0] cmd, bit expect_err);
    logic [31:0] rdata;
    bit          err;
    int          waited;
    if (cmd == CMD_DISABLE && m_own[c] != M_INACTIVE) m_stop_req[c] = 1'b1;
    if (cmd == CMD_ENABLE && meas_pending[c]) expect_err = 1'b1;
    reg_access(1'b1, page_addr(c, PAGE_CMD), cmd, rdata, err, waited);
    expect_true(err == expect_err, $sformatf(
                "ch %0d CMD %0d err %0b, expected %0b", c, cmd, err, expect_err));
    if (cmd == CMD_ENABLE && !err && waited > max_enable_wait) max_enable_wait = waited;
  endtask

  // every word of a row, from the model copy
  task automatic write_row(int c, bank_e b, logic [DYN_ACC_W+31:0] row, int words);
    for (int w = 0; w < words; w++) write_word(c, b, w, row[32*w+:32], 1'b0);
  endtask

  task automatic check_row(int c, bank_e b, logic [DYN_ACC_W+31:0] row, int words, int width);
    logic [31:0] data;
    logic [31:0] mask;
    for (int w = 0; w < words; w++) begin
      read_word(c, b, w, data);
      mask = (32 * (w + 1) <= width) ? '1 : 32'((64'd1 << (width - 32 * w)) - 1);
      expect_true(
          (data & mask) == (row[32*w+:32] & mask), $sformatf(
          "ch %0d bank %0d word %0d reads %08x, model %08x", c, b, w, data, row[32*w+:32] & mask));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random rows
  // ---------------------------------------------------------------------------
  function automatic cfg_row_t random_cfg();
    cfg_row_t cfg;
    int       slots;
    cfg            = cfg_row_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    cfg.code_len   = CHIP_W'($urandom_range(CODE_LEN_MIN, CODE_LEN_MAX));
    slots          = (int'(cfg.code_len) + 4095) / 4096;
    cfg.track_slot = SLOT_W'($urandom_range(0, CODE_SLOTS - slots));
    cfg.data_slot  = SLOT_W'($urandom_range(0, CODE_SLOTS - slots));
    cfg.el_spacing = SPACING_W'($urandom_range(1, 16));
    cfg.vv_spacing = SPACING_W'($urandom_range(int'(cfg.el_spacing), 16));
    cfg.track_len  = INTEG_W'($urandom_range(1, 255));
    cfg.data_len   = INTEG_W'($urandom_range(1, 255));
    return cfg;
  endfunction

  function automatic rate_row_t random_rate();
    rate_row_t rate;
    rate.carr_freq = $urandom;
    rate.code_rate = FRAC_W'($urandom_range(0, 32'h4000_0000));
    rate.band      = band_e'((NUM_BANDS > 1) ? $urandom_range(0, 1) : 0);
    return rate;
  endfunction

  function automatic sec_row_t random_sec();
    sec_row_t sec;
    sec.sec_chips = {$urandom, $urandom, $urandom, $urandom};
    sec.sec_len   = SEC_LEN_W'($urandom_range(1, SEC_MAX));
    return sec;
  endfunction

  function automatic shadow_row_t random_shadow();
    shadow_row_t sh;
    sh = shadow_row_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    sh.code_rate = FRAC_W'($urandom_range(0, 32'h4000_0000));
    sh.band = band_e'((NUM_BANDS > 1) ? $urandom_range(0, 1) : 0);
    return sh;
  endfunction

  function automatic loop_row_t random_loop();
    logic [12*32-1:0] bits;
    for (int w = 0; w < 12; w++) bits[32*w+:32] = $urandom;
    return loop_row_t'(bits[LOOP_ROW_W-1:0]);
  endfunction

  // A build without the data arm keeps no data delay line or data code
  // buffer, and reads them as zero.
  function automatic logic [DYN_ACC_W-1:0] kept_dyn(logic [DYN_ACC_W-1:0] row);
    dyn_row_t dyn;
    dyn = dyn_row_t'(row[DYN_ROW_W-1:0]);
    if (!HAS_DATA) begin
      dyn.dline_data = '0;
      dyn.buf_data   = '0;
    end
    return {row[DYN_ACC_W-1:DYN_ROW_W], dyn};
  endfunction

  function automatic logic [DYN_ACC_W-1:0] random_dyn(logic [BLK_IDX_W-1:0] start);
    logic     [DYN_WORDS*32-1:0] bits;
    dyn_row_t                    dyn;
    for (int w = 0; w < DYN_WORDS; w++) bits[32*w+:32] = $urandom;
    dyn             = dyn_row_t'(bits[DYN_ROW_W-1:0]);
    dyn.blk_pos     = start;
    dyn.carr_cycles = 0;
    return {bits[DYN_ACC_W-1:DYN_ROW_W], dyn};
  endfunction

  // write every row of an inactive channel from fresh model values
  task automatic init_channel(int c, logic [BLK_IDX_W-1:0] start);
    m_cfg[c]    = random_cfg();
    m_rate[c]   = random_rate();
    m_dyn[c]    = random_dyn(start);
    m_shadow[c] = random_shadow();
    m_loop[c]   = random_loop();
    m_sec[c]    = random_sec();
    m_period[c] = $urandom_range(32, 200);
    m_phase[c]  = $urandom_range(0, m_period[c] - 1);
    write_row(c, BANK_CFG, (DYN_ACC_W + 32)'(m_cfg[c]), CFG_WORDS);
    write_row(c, BANK_RATE, (DYN_ACC_W + 32)'(m_rate[c]), RATE_WORDS);
    write_row(c, BANK_DYN, (DYN_ACC_W + 32)'(m_dyn[c]), DYN_WORDS);
    m_dyn[c] = kept_dyn(m_dyn[c]);
    write_row(c, BANK_SHADOW, (DYN_ACC_W + 32)'(m_shadow[c]), SHADOW_WORDS);
    write_row(c, BANK_LOOP, (DYN_ACC_W + 32)'(m_loop[c]), LOOP_WORDS);
    write_row(c, BANK_SEC, (DYN_ACC_W + 32)'(m_sec[c]), SEC_WORDS);
  endtask

  task automatic enable_channel(int c, chan_cause_e expect_cause);
    logic [31:0] status;
    command(c, CMD_ENABLE, 1'b0);
    read_status(c, status);
    expect_true(status[11:8] == 4'(expect_cause), $sformatf(
                "ch %0d enable cause %0d, expected %0d", c, status[11:8], expect_cause));
    if (expect_cause != CAUSE_NONE) begin
      expect_true(status[1:0] == 2'(OWN_INACTIVE), $sformatf("ch %0d active after refusal", c));
    end else begin
      expect_true(status[1:0] != 2'(OWN_INACTIVE), $sformatf("ch %0d inactive after enable", c));
    end
  endtask

  task automatic wait_inactive(int c);
    logic [31:0] status;
    int          polls;
    polls = 0;
    do begin
      read_status(c, status);
      polls++;
      if (status[1:0] != 2'(OWN_INACTIVE)) begin
        expect_true(status[2], $sformatf("ch %0d active after disable without STOPPING", c));
      end
    end while (status[1:0] != 2'(OWN_INACTIVE) && polls < 2000);
    expect_true(status[1:0] == 2'(OWN_INACTIVE), $sformatf("ch %0d never became inactive", c));
    expect_true(!status[2] && !status[3], $sformatf("ch %0d inactive with flags %x", c, status));
  endtask

  // ---------------------------------------------------------------------------
  // Engine responder
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned          ch;
    int unsigned          nblk;
    rate_row_t            rate;
    logic [DYN_ACC_W-1:0] dyn;
  } ctx_t;

  typedef struct {
    int unsigned          due;
    int unsigned          ch;
    int unsigned          nblk;
    bit                   dump;
    bit                   stopped;
    logic [BLK_IDX_W-1:0] dump_blk;
    logic [DYN_ACC_W-1:0] row;
  } end_t;

  bit          eng_setup_valid;
  ctx_t        eng_setup;
  bit          eng_cur_valid;
  ctx_t        eng_cur;
  int unsigned eng_issued;
  int          eng_bubble;
  int          eng_ready_pct;
  int          eng_bubble_max;
  int          eng_lat_max;
  end_t        eng_ends           [$];
  int unsigned eng_last_due;
  int unsigned eng_last_blk_cycle;
  bit          eng_other_ready;
  bit          eng_prev_ok;
  bit          gap_enable;
  bit          wait_enable;

  function automatic end_t finish_visit(bit dump, bit stopped);
    end_t                     e;
    dyn_row_t                 dyn;
    logic     [ACC_ROW_W-1:0] acc;
    dyn             = dyn_row_t'(eng_cur.dyn[DYN_ROW_W-1:0]);
    acc             = eng_cur.dyn[DYN_ACC_W-1:DYN_ROW_W];
    dyn.blk_pos     = dyn.blk_pos + eng_issued;
    dyn.carr_cycles = dyn.carr_cycles + 1;
    dyn.code_frac   = dyn.code_frac ^ {dyn.blk_pos[15:0], dyn.carr_cycles[15:0]};
    if (dump) begin
      dyn.prim_cnt  = dyn.prim_cnt + 1;
      dyn.track_seq = dyn.track_seq + 1;
    end
    acc[ACC_W-1:0] = acc[ACC_W-1:0] + ACC_W'(eng_issued);
    e.ch           = eng_cur.ch;
    e.nblk         = eng_issued;
    e.dump         = dump;
    e.stopped      = stopped;
    e.dump_blk     = dump ? dyn.blk_pos - 1 : '0;
    e.row          = {acc, dyn};
    e.due          = cycle + $urandom_range(2, eng_lat_max);
    if (e.due <= eng_last_due) e.due = eng_last_due + 1;
    eng_last_due = e.due;
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // Worst lag
  // ---------------------------------------------------------------------------
  // While lag_meet_on is set, a clear is sent in about half of the cycles
  // whose lag sample exceeds WORST_LAG, and in one other cycle in 64. A clear
  // must load the sample of its edge, and otherwise the register keeps the
  // larger of the two. The draws come from their own generator, so the
  // stimulus of the main sequence does not change.
  bit               lag_meet_on = 1'b0;
  int               lag_meetings = 0;
  int               lag_errors = 0;
  bit               lag_expect_valid = 1'b0;
  logic [POS_W-1:0] lag_expect;
  logic [     31:0] lag_draw = 32'h2545_f491;

  initial lag_clr = 1'b0;

  always @(negedge clk) begin
    lag_draw = lag_draw ^ (lag_draw << 13);
    lag_draw = lag_draw ^ (lag_draw >> 17);
    lag_draw = lag_draw ^ (lag_draw << 5);
    lag_clr  = 1'b0;
    if (lag_meet_on && rst_n) begin
      if (csr.worst_lag_sample > csr.worst_lag) begin
        lag_clr = lag_draw[0];
        if (lag_clr) lag_meetings++;
      end else begin
        lag_clr = (lag_draw[6:1] == '0);
      end
    end
  end

  always @(posedge clk) begin
    if (lag_expect_valid && csr.worst_lag !== lag_expect) begin
      lag_errors++;
      fail($sformatf("WORST_LAG %0d, expected %0d", csr.worst_lag, lag_expect));
    end
    lag_expect_valid = rst_n;
    if (csr.worst_lag_clr) lag_expect = csr.worst_lag_sample;
    else if (csr.worst_lag_sample > csr.worst_lag) lag_expect = csr.worst_lag_sample;
    else lag_expect = csr.worst_lag;
  end

  // ---------------------------------------------------------------------------
  // Cycle process: monitors, model and engine
  // ---------------------------------------------------------------------------
  // Every input of the DUT is driven with nonblocking assignments here, and
  // every DUT output read here is its value before the edge.
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (!rst_n) begin
      head <= head_init;
      head_prev = head_init;
      visit.start_ready <= 1'b0;
      visit.blk_valid   <= 1'b0;
      visit.end_valid   <= 1'b0;
      eng_setup_valid = 1'b0;
      eng_cur_valid   = 1'b0;
      eng_ends.delete();
      eng_last_due = 0;
      eng_prev_ok  = 1'b0;
      loop_fifo.delete();
      loop_delay = $urandom_range(1, 120);
      loop_req.done_valid <= 1'b0;
      loop_rate.req <= 1'b0;
      loop_row.req <= 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        m_post_due[c] = 1'b0;
        m_no_post[c]  = 1'b0;
      end
    end else begin
      // ---------------------------------------------------------------------
      // Loop requests and APPLY
      // ---------------------------------------------------------------------
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        m_own_prev[c] = m_own[c];
        m_pos_prev[c] = m_pos[c];
        if ((u_dut.u_core.own[c] == OWN_APPLY) != (m_own[c] == M_APPLY)) begin
          hold_errors++;
          fail($sformatf(
               "ch %0d APPLY is %0b, model %0b",
               c,
               u_dut.u_core.own[c] == OWN_APPLY,
               m_own[c] == M_APPLY
               ));
        end
        if (m_own[c] == M_APPLY && m_buffered[c] == 0 && !m_stop[c]) loop_held++;
      end
      if (loop_req.req_valid) begin
        int c;
        c = int'(loop_req.req_ch);
        loop_posts++;
        if (m_no_post[c]) begin
          stop_post_errors++;
          fail($sformatf("loop request of ch %0d, stopping when its dump landed", c));
        end else if (!m_post_due[c]) begin
          post_errors++;
          fail($sformatf("loop request of ch %0d without a landed dump", c));
        end else if (m_post_expect[c].carr != loop_req.req_carr_applied
                     || m_post_expect[c].code != loop_req.req_code_applied) begin
          post_errors++;
          fail($sformatf(
               "loop request of ch %0d applied flags %0b%0b, model %0b%0b",
               c,
               loop_req.req_carr_applied,
               loop_req.req_code_applied,
               m_post_expect[c].carr,
               m_post_expect[c].code
               ));
        end
        if (m_post_expect[c].carr || m_post_expect[c].code) loop_applied_posts++;
        m_post_due[c] = 1'b0;
        loop_fifo.push_back(c);
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        m_no_post[c] = 1'b0;
        if (m_post_due[c]) begin
          post_errors++;
          fail($sformatf("landed dump of ch %0d not posted the next cycle", c));
          m_post_due[c] = 1'b0;
        end
      end
      if (loop_req.done_valid) begin
        int c;
        c = int'(loop_req.done_ch);
        loop_dones++;
        if (m_own[c] != M_APPLY) begin
          hold_errors++;
          fail($sformatf("loop done of ch %0d in state %0d", c, m_own[c]));
        end
        m_own[c] = M_IDLE;
      end
      if (loop_rate.gnt || loop_row.gnt) begin
        loop_grants++;
        expect_true(
            !(u_dut.u_core.u_access.host_req[BANK_RATE] && loop_rate.gnt)
                    && !(u_dut.u_core.u_access.host_req[BANK_LOOP] && loop_row.gnt),
            "loop assist granted over the host");
      end

      // ---------------------------------------------------------------------
      // Accept: oldest-first against the model
      // ---------------------------------------------------------------------
      if (u_dut.u_core.u_visit.select_valid) begin
        int c;
        c = int'(u_dut.u_core.u_visit.select_ch);
        expect_true(m_own[c] == M_IDLE && !m_stop[c], $sformatf(
                    "ch %0d selected in state %0d stop %0b", c, m_own[c], m_stop[c]));
        expect_true(|m_seen_any[c], $sformatf(
                    "ch %0d selected without being eligible (lag %0d thr %0d own %0d)",
                    c,
                    head_prev - m_pos[c],
                    threshold,
                    m_own[c]
                    ));
        begin
          logic [BLK_IDX_W-1:0] lag_sel;
          lag_sel = head_prev - m_pos[c];
          expect_true(!lag_sel[BLK_IDX_W-1] && lag_sel != 0 && lag_sel < OVERRUN_LAG, $sformatf(
                      "ch %0d selected at lag %0d", c, $signed(lag_sel)));
        end
        for (int e = 0; e < NUM_CHANNELS; e++) begin
          if (e != c && &m_seen[e]) begin
            logic [BLK_IDX_W-1:0] diff;
            diff = m_pos[c] - m_pos[e];
            expect_true(
                !((diff != 0 && !diff[BLK_IDX_W-1]) || (diff == 0 && e < c)), $sformatf(
                "ch %0d (pos %0d) selected over older ch %0d (pos %0d)", c, m_pos[c], e, m_pos[e]));
          end
        end
        if (wait_enable && m_wait[c] > max_wait) max_wait = m_wait[c];
        m_own[c]  = M_INFLIGHT;
        m_wait[c] = 0;
        visits++;
      end
      if (u_dut.u_core.u_visit.rsp_q && u_dut.u_core.u_visit.rsp_fwd_q) forwards++;
      if (u_dut.u_core.u_visit.select_valid && u_dut.u_core.u_visit.count_q != 0)
        deferred_landings++;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        logic [BLK_IDX_W-1:0] lag;
        lag = head_prev - m_pos[c];
        if (m_own[c] == M_APPLY && !lag[BLK_IDX_W-1] && lag >= BLK_IDX_W'(threshold)) apply_ripe++;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (u_dut.u_core.own[c] == OWN_APPLY && u_dut.u_core.stopping[c]) apply_stops++;
      end

      // ---------------------------------------------------------------------
      // Visit start: rows and grant against the model
      // ---------------------------------------------------------------------
      if (visit.start_valid && visit.start_ready) begin
        int                   c;
        logic [BLK_IDX_W-1:0] lag;
        c   = int'(visit.start_ch);
        lag = head - m_pos[c];
        expect_true(m_own[c] == M_INFLIGHT, $sformatf("start of ch %0d not in flight", c));
        expect_true({visit.start_acc, visit.start_dyn} == m_dyn[c], $sformatf(
                    "ch %0d start dyn row is not the latest (version %0d, model %0d)",
                    c,
                    visit.start_dyn.carr_cycles,
                    version_of(
                        m_dyn[c]
                    )
                    ));
        expect_true(visit.start_rate == m_rate[c], $sformatf("ch %0d start rate row differs", c));
        expect_true(visit.start_cfg == m_cfg[c], $sformatf("ch %0d start cfg row differs", c));
        expect_true(visit.start_sec == m_sec[c], $sformatf("ch %0d start sec row differs", c));
        expect_true(visit.start_dyn.blk_pos == m_pos[c], $sformatf(
                    "ch %0d starts at %0d, position %0d", c, visit.start_dyn.blk_pos, m_pos[c]));
        expect_true(
            visit.start_nblk >= 1 && visit.start_nblk <= VISIT_MAX
                    && BLK_IDX_W'(visit.start_nblk) <= lag,
            $sformatf("ch %0d grant %0d at lag %0d", c, visit.start_nblk, lag));
        m_starts[c]++;
        if (m_rate_due[c]) begin
          rate_checks++;
          expect_true(visit.start_rate == m_rate_expect[c], $sformatf(
                      "ch %0d first visit after the apply has the old rate row", c));
          m_rate_due[c] = 1'b0;
        end
        eng_setup_valid = 1'b1;
        eng_setup = '{
            ch: c,
            nblk: visit.start_nblk,
            rate: visit.start_rate,
            dyn: {visit.start_acc, visit.start_dyn}
        };
      end

      // ---------------------------------------------------------------------
      // Block issue: contiguous per channel
      // ---------------------------------------------------------------------
      if (visit.blk_valid) begin
        int c;
        c = int'(visit.blk_ch);
        expect_true(visit.blk_idx == m_issue[c], $sformatf(
                    "ch %0d block %0d issued, expected %0d", c, visit.blk_idx, m_issue[c]));
        expect_true(visit.blk_idx - head >= 32'h8000_0000, "block at or past the head issued");
        m_issue[c] = visit.blk_idx + 1;
        m_blocks[c]++;
      end

      // ---------------------------------------------------------------------
      // Visit end and landing
      // ---------------------------------------------------------------------
      if (visit.end_valid) begin
        int c;
        c = int'(visit.end_ch);
        expect_true(m_own[c] == M_INFLIGHT, $sformatf("end of ch %0d not in flight", c));
        m_dyn[c] = kept_dyn({visit.end_acc, visit.end_dyn});
        m_pos[c] = visit.end_dyn.blk_pos;
        m_own[c] = (visit.end_track_dump && !m_stop[c]) ? M_APPLY : M_IDLE;
        m_buffered[c]++;
        m_queue.push_back('{ch: c, dump: visit.end_track_dump, dump_blk: visit.end_dump_blk});
        if (visit.end_track_dump) begin
          dumps++;
          m_dumps[c]++;
        end
        if (visit.end_stopped) stops_seen++;
      end

      if (u_dut.u_core.u_visit.land_valid) begin
        m_entry_t e;
        bit       apply;
        int       c;
        expect_true(m_queue.size() != 0, "landing without a buffered write-back");
        if (m_queue.size() != 0) begin
          e = m_queue.pop_front();
          c = int'(e.ch);
          expect_true(u_dut.u_core.u_visit.land_ch == CH_W'(c), "write-backs land out of order");
          m_buffered[c]--;
          apply = e.dump && m_commit[c]
                  && !(e.dump_blk - m_shadow[c].commit_target >= 32'h8000_0000);
          expect_true(u_dut.u_core.u_visit.land_applied == apply, $sformatf(
                      "ch %0d dump %0d apply %0b, model %0b",
                      c,
                      e.dump_blk,
                      u_dut.u_core.u_visit.land_applied,
                      apply
                      ));
          if (apply) begin
            dyn_row_t dyn;
            applies++;
            m_apply_blk[c] = e.dump_blk;
            m_applies[c]++;
            if (m_mask[c][GRP_CARR_FREQ]) m_rate[c].carr_freq = m_shadow[c].carr_freq;
            if (m_mask[c][GRP_CODE_RATE]) m_rate[c].code_rate = m_shadow[c].code_rate;
            if (m_mask[c][GRP_BAND]) m_rate[c].band = m_shadow[c].band;
            if (m_mask[c][GRP_EPOCH_ADJ]) begin
              dyn = dyn_row_t'(m_dyn[c][DYN_ROW_W-1:0]);
              dyn.prim_cnt = dyn.prim_cnt + m_shadow[c].epoch_adj;
              m_dyn[c][DYN_ROW_W-1:0] = dyn;
            end
            if (m_mask[c][GRP_LOOP]) begin
              m_loop[c].coef = m_shadow[c].coef;
            end
            m_commit[c]      = 1'b0;
            m_rate_due[c]    = 1'b1;
            m_rate_expect[c] = m_rate[c];
          end
          if (e.dump && m_own[c] == M_APPLY) begin
            if (m_stop[c]) begin
              m_own[c] = M_IDLE;
              m_no_post[c] = 1'b1;
              loop_stop_lands++;
            end else begin
              m_post_due[c] = 1'b1;
              m_post_expect[c] = '{
                  ch: c,
                  carr: apply && m_mask[c][GRP_CARR_FREQ],
                  code: apply && m_mask[c][GRP_CODE_RATE]
              };
            end
          end
        end
      end

      // ---------------------------------------------------------------------
      // Stop completion
      // ---------------------------------------------------------------------
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (m_own[c] != M_INACTIVE && !csr.active[c]) begin
          expect_true(m_stop[c] && m_own[c] == M_IDLE && m_buffered[c] == 0, $sformatf(
                      "ch %0d went inactive in state %0d stop %0b buffered %0d",
                      c,
                      m_own[c],
                      m_stop[c],
                      m_buffered[c]
                      ));
          m_own[c]      = M_INACTIVE;
          m_stop[c]     = 1'b0;
          m_stop_req[c] = 1'b0;
          m_commit[c]   = 1'b0;
        end
      end

      // ---------------------------------------------------------------------
      // Host commands, as the channel page hands them to the status flops
      // ---------------------------------------------------------------------
      if (u_dut.u_core.u_regs.enable_valid && u_dut.u_core.u_regs.enable_ok) begin
        int c;
        c = int'(u_dut.u_core.u_regs.enable_ch);
        expect_true(m_own[c] == M_INACTIVE, $sformatf("enable of active ch %0d", c));
        m_own[c]      = M_IDLE;
        m_pos[c]      = pos_of(m_dyn[c]);
        m_issue[c]    = m_pos[c];
        m_stop_req[c] = 1'b0;
        m_stop[c]     = 1'b0;
        m_commit[c]   = 1'b0;
        m_rate_due[c] = 1'b0;
      end
      if (u_dut.u_core.u_regs.disable_valid) begin
        int c;
        c = int'(u_dut.u_core.u_regs.disable_ch);
        if (m_own[c] != M_INACTIVE) begin
          m_stop[c]   = 1'b1;
          m_commit[c] = 1'b0;
        end
      end
      if (u_dut.u_core.u_regs.commit_valid) begin
        int c;
        c = int'(u_dut.u_core.u_regs.commit_ch);
        if (m_own[c] != M_INACTIVE && !m_stop[c]) begin
          m_commit[c] = 1'b1;
          m_mask[c]   = m_mask_req[c];
        end
      end

      // ---------------------------------------------------------------------
      // Overrun and eligibility
      // ---------------------------------------------------------------------
      // The halt follows the registered head and the state before this cycle's
      // events, as the status flops see them, so a dump landing in the cycle
      // of a halt still posts its loop request.
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        logic [BLK_IDX_W-1:0] lag;
        lag = head_prev - m_pos_prev[c];
        if ((m_own_prev[c] == M_IDLE || m_own_prev[c] == M_APPLY) && m_own[c] != M_INACTIVE
            && !m_stop[c] && !lag[BLK_IDX_W-1]
            && lag >= OVERRUN_LAG) begin
          m_stop[c]     = 1'b1;
          m_stop_req[c] = 1'b1;
          m_commit[c]   = 1'b0;
          overruns_seen++;
        end
        m_seen[c] = {m_seen[c][SEEN_WINDOW-2:0], model_eligible(c, 1'b1)};
        m_seen_any[c] = {m_seen_any[c][SEEN_WINDOW-2:0], model_eligible(c, 1'b0)};
        if (model_eligible(c, 1'b1)) m_wait[c]++;
        else if (m_own[c] != M_IDLE) m_wait[c] = 0;
      end

      // ---------------------------------------------------------------------
      // Engine: issue, stop and end
      // ---------------------------------------------------------------------
      visit.blk_valid <= 1'b0;
      visit.end_valid <= 1'b0;

      if (eng_cur_valid) begin
        if (eng_bubble > 0) begin
          eng_bubble--;
        end else if (visit.stop_mask[eng_cur.ch]) begin
          eng_ends.push_back(finish_visit(1'b0, 1'b1));
          eng_cur_valid = 1'b0;
          eng_prev_ok   = 1'b0;
        end else begin
          logic [BLK_IDX_W-1:0] blk;
          bit                   dump;
          blk  = pos_of(eng_cur.dyn) + eng_issued;
          dump = is_dump_blk(eng_cur.ch, blk);
          visit.blk_valid <= 1'b1;
          visit.blk_ch    <= CH_W'(eng_cur.ch);
          visit.blk_idx   <= blk;

          // A gap counts when the previous visit was long and the next visit
          // was already selected or waiting when it began.
          if (eng_issued == 0) begin
            if (gap_enable && eng_prev_ok) begin
              int gap;
              gap = int'(cycle - eng_last_blk_cycle) - 1;
              gap_checks++;
              if (gap > max_gap) max_gap = gap;
            end
            eng_other_ready = eng_setup_valid || visit.start_valid || u_dut.u_core.u_visit.rsp_q;
            for (int e = 0; e < NUM_CHANNELS; e++) begin
              if (e != int'(eng_cur.ch) && &m_seen[e]) eng_other_ready = 1'b1;
            end
          end
          eng_last_blk_cycle = cycle;
          eng_issued++;
          if (dump || eng_issued == eng_cur.nblk) begin
            eng_ends.push_back(finish_visit(dump, 1'b0));
            eng_cur_valid = 1'b0;
            eng_prev_ok   = eng_other_ready && (eng_issued >= 8) && (eng_bubble_max == 0);
          end
        end
      end

      if (!eng_cur_valid && eng_setup_valid) begin
        eng_cur         = eng_setup;
        eng_cur_valid   = 1'b1;
        eng_setup_valid = 1'b0;
        eng_issued      = 0;
        eng_bubble      = $urandom_range(0, eng_bubble_max);
      end

      if (eng_ends.size() != 0 && eng_ends[0].due <= cycle) begin
        end_t e;
        e = eng_ends.pop_front();
        visit.end_valid      <= 1'b1;
        visit.end_ch         <= CH_W'(e.ch);
        visit.end_nblk       <= VISIT_CNT_W'(e.nblk);
        visit.end_track_dump <= e.dump;
        visit.end_stopped    <= e.stopped;
        visit.end_dump_blk   <= e.dump_blk;
        visit.end_dyn        <= dyn_row_t'(e.row[DYN_ROW_W-1:0]);
        visit.end_acc        <= e.row[DYN_ACC_W-1:DYN_ROW_W];
      end

      visit.start_ready   <= !eng_setup_valid && ($urandom_range(1, 100) <= eng_ready_pct);

      // ---------------------------------------------------------------------
      // Loop assist stand-in: one request at a time, a drop at the head
      // ---------------------------------------------------------------------
      loop_req.done_valid <= 1'b0;
      if (loop_fifo.size() != 0) begin
        int unsigned c;
        c = loop_fifo[0];
        if (u_dut.u_core.stopping[c] && loop_delay > 0) begin
          loop_delay = 0;
          loop_drops++;
        end
        if (loop_delay > 0) begin
          loop_delay--;
        end else begin
          void'(loop_fifo.pop_front());
          loop_req.done_valid <= 1'b1;
          loop_req.done_ch    <= CH_W'(c);
          loop_delay = $urandom_range(1, 120);
        end
      end

      if (!loop_rate.req || loop_rate.gnt) begin
        loop_rate.req <= ($urandom_range(1, 100) <= loop_busy_pct);
        loop_rate.ch  <= CH_W'($urandom_range(0, NUM_CHANNELS - 1));
      end
      if (!loop_row.req || loop_row.gnt) begin
        loop_row.req <= ($urandom_range(1, 100) <= loop_busy_pct);
        loop_row.ch  <= CH_W'($urandom_range(0, NUM_CHANNELS - 1));
      end

      // ---------------------------------------------------------------------
      // Head
      // ---------------------------------------------------------------------
      head_prev = head;
      if (head_run) begin
        head_count++;
        if (head_count >= head_period) begin
          head <= head + 1;
          head_count = 0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_sched_%0d watchdog", NUM_CHANNELS);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Commit check and store
  // ---------------------------------------------------------------------------
  // Counts the stores of a commit whose target was the head of its check
  // cycle, and those whose target the head had passed by two blocks or more
  // by the store.
  logic        [BLK_IDX_W-1:0] check_head;
  logic        [BLK_IDX_W-1:0] check_target;
  int unsigned                 commits_at_head;
  int unsigned                 commits_behind_head;

  initial begin
    commits_at_head     = 0;
    commits_behind_head = 0;
  end

  always @(negedge clk) begin
    if (rst_n && (u_dut.u_core.u_regs.state_q.name() == "REG_CMT_CHECK")) begin
      check_head   = head;
      check_target = u_dut.u_core.u_regs.target;
    end
    if (rst_n && u_dut.u_core.u_regs.commit_valid) begin
      if (check_target == check_head) commits_at_head++;
      if ((head - u_dut.u_core.u_regs.target >= 2) && (head - u_dut.u_core.u_regs.target < 32'h8000_0000))
        commits_behind_head++;
    end
  end

  // ---------------------------------------------------------------------------
  // Directed: enable checks and refusals
  // ---------------------------------------------------------------------------
  task automatic backdoor_rate(int c, rate_row_t rate);
    logic [74:0] padded;
    padded = 75'(rate);
    u_dut.u_banks.u_rate.u_ram.g_row[0].g_col[0].g_64x25.u_macro.mem[c] = padded[24:0];
    u_dut.u_banks.u_rate.u_ram.g_row[0].g_col[1].g_64x25.u_macro.mem[c] = padded[49:25];
    u_dut.u_banks.u_rate.u_ram.g_row[0].g_col[2].g_64x25.u_macro.mem[c] = padded[74:50];
  endtask

  task automatic test_enable_checks();
    int               c;
    cfg_row_t         good_cfg;
    rate_row_t        bad_rate;
    logic      [31:0] data;
    logic      [31:0] status;
    bit               err;
    int               waited;

    $display("-- enable checks and refusals");
    c = NUM_CHANNELS - 1;
    init_channel(c, head - 10);
    good_cfg = m_cfg[c];

    // one cause at a time
    m_cfg[c].code_len = CHIP_W'(CODE_LEN_MIN - 1);
    write_row(c, BANK_CFG, (DYN_ACC_W + 32)'(m_cfg[c]), CFG_WORDS);
    enable_channel(c, CAUSE_CODE_LEN);

    m_cfg[c] = good_cfg;
    m_cfg[c].el_spacing = 0;
    write_row(c, BANK_CFG, (DYN_ACC_W + 32)'(m_cfg[c]), CFG_WORDS);
    enable_channel(c, CAUSE_SPACING);
    m_cfg[c].el_spacing = 17;
    write_row(c, BANK_CFG, (DYN_ACC_W + 32)'(m_cfg[c]), CFG_WORDS);
    enable_channel(c, CAUSE_SPACING);
    if (NUM_ARMS > 3) begin
      m_cfg[c].el_spacing = 8;
      m_cfg[c].vv_spacing = 7;
      write_row(c, BANK_CFG, (DYN_ACC_W + 32)'(m_cfg[c]), CFG_WORDS);
      enable_channel(c, CAUSE_SPACING);
    end

    m_cfg[c] = good_cfg;
    m_cfg[c].track_len = 0;
    write_row(c, BANK_CFG, (DYN_ACC_W + 32)'(m_cfg[c]), CFG_WORDS);
    enable_channel(c, CAUSE_INTEG_LEN);
    if (HAS_DATA) begin
      m_cfg[c] = good_cfg;
      m_cfg[c].data_en = 1'b1;
      m_cfg[c].data_len = 0;
      write_row(c, BANK_CFG, (DYN_ACC_W + 32)'(m_cfg[c]), CFG_WORDS);
      enable_channel(c, CAUSE_INTEG_LEN);
    end

    m_cfg[c] = good_cfg;
    m_cfg[c].code_src = CODE_SRC_MEMORY;
    m_cfg[c].code_len = CHIP_W'(CODE_LEN_MAX);
    m_cfg[c].track_slot = SLOT_W'(CODE_SLOTS - 3);
    write_row(c, BANK_CFG, (DYN_ACC_W + 32)'(m_cfg[c]), CFG_WORDS);
    enable_channel(c, CAUSE_CODE_SLOT);
    m_cfg[c].track_slot = SLOT_W'(CODE_SLOTS - 4);
    m_cfg[c].data_en    = 1'b1;
    m_cfg[c].data_slot  = SLOT_W'(CODE_SLOTS - 2);
    write_row(c, BANK_CFG, (DYN_ACC_W + 32)'(m_cfg[c]), CFG_WORDS);
    enable_channel(c, HAS_DATA ? CAUSE_CODE_SLOT : CAUSE_NONE);
    if (!HAS_DATA) begin
      command(c, CMD_DISABLE, 1'b0);
      wait_inactive(c);
    end

    // sec length
    m_cfg[c] = good_cfg;
    m_cfg[c].sec_en = 1'b1;
    write_row(c, BANK_CFG, (DYN_ACC_W + 32)'(m_cfg[c]), CFG_WORDS);
    m_sec[c].sec_len = 0;
    write_row(c, BANK_SEC, (DYN_ACC_W + 32)'(m_sec[c]), SEC_WORDS);
    enable_channel(c, CAUSE_SEC_LEN);
    m_sec[c].sec_len = SEC_LEN_W'(SEC_MAX + 1);
    write_row(c, BANK_SEC, (DYN_ACC_W + 32)'(m_sec[c]), SEC_WORDS);
    enable_channel(c, CAUSE_SEC_LEN);
    m_sec[c].sec_len = SEC_LEN_W'(SEC_MAX);
    write_row(c, BANK_SEC, (DYN_ACC_W + 32)'(m_sec[c]), SEC_WORDS);

    // rate words that no host write can leave behind
    bad_rate = m_rate[c];
    bad_rate.code_rate = 32'h4000_0001;
    write_word(c, BANK_RATE, 1, 32'h4000_0001, 1'b1);
    write_word(c, BANK_SHADOW, 1, 32'h4000_0001, 1'b1);
    backdoor_rate(c, bad_rate);
    enable_channel(c, CAUSE_CODE_RATE);
    if (NUM_BANDS == 1) begin
      write_word(c, BANK_RATE, 2, 32'h1, 1'b1);
      write_word(c, BANK_SHADOW, 2, 32'h1, 1'b1);
      bad_rate = m_rate[c];
      bad_rate.band = BAND_L5;
      backdoor_rate(c, bad_rate);
      enable_channel(c, CAUSE_BAND);
    end
    write_row(c, BANK_RATE, (DYN_ACC_W + 32)'(m_rate[c]), RATE_WORDS);
    check_row(c, BANK_RATE, (DYN_ACC_W + 32)'(m_rate[c]), RATE_WORDS, RATE_ROW_W);

    // start block limits
    m_dyn[c][BLK_IDX_W-1:0] = head + FUTURE_LIMIT + 1;
    write_word(c, BANK_DYN, 0, m_dyn[c][31:0], 1'b0);
    enable_channel(c, CAUSE_START_BLK);
    m_dyn[c][BLK_IDX_W-1:0] = head - OVERRUN_LAG;
    write_word(c, BANK_DYN, 0, m_dyn[c][31:0], 1'b0);
    enable_channel(c, CAUSE_START_BLK);
    m_dyn[c][BLK_IDX_W-1:0] = head + FUTURE_LIMIT;
    write_word(c, BANK_DYN, 0, m_dyn[c][31:0], 1'b0);
    enable_channel(c, CAUSE_NONE);
    read_status(c, status);
    expect_true(status[4], "channel with a future start block is not WAITING");

    // refused writes change nothing
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_e'(b) != BANK_SHADOW) write_word(c, bank_e'(b), 0, 32'hDEAD_BEEF, 1'b1);
    end
    check_row(c, BANK_CFG, (DYN_ACC_W + 32)'(m_cfg[c]), CFG_WORDS, CFG_ROW_W);
    check_row(c, BANK_DYN, (DYN_ACC_W + 32)'(m_dyn[c]), DYN_WORDS, DYN_ACC_W);
    check_row(c, BANK_LOOP, (DYN_ACC_W + 32)'(m_loop[c]), LOOP_WORDS, LOOP_ROW_W);
    command(c, CMD_ENABLE, 1'b1);
    reg_access(1'b1, page_addr(c, PAGE_CMD), 32'h3, data, err, waited);
    expect_true(err, "CMD 3 accepted");
    read_status(c, status);
    reg_access(1'b1, page_addr(c, PAGE_STATUS), ~status, data, err, waited);
    expect_true(!err, "STATUS write refused");
    begin
      logic [31:0] again;
      read_status(c, again);
      expect_true(again == status, "STATUS write changed the status");
    end
    reg_access(1'b0, page_addr(c, 10'h1CC), 32'h0, data, err, waited);
    expect_true(err, "read of an unused page offset accepted");
    reg_access(1'b0, page_addr(c, PAGE_CFG + 10'(4 * CFG_WORDS)), 32'h0, data, err, waited);
    expect_true(err, "read beyond the config row accepted");
    reg_access(1'b0, page_addr(c, PAGE_DYN + 10'(4 * DYN_WORDS)), 32'h0, data, err, waited);
    expect_true(err, "read beyond the dynamic row accepted");
    reg_access(1'b0, page_addr(c, PAGE_CFG) + 18'h2, 32'h0, data, err, waited);
    expect_true(err, "unaligned read accepted");
    if (NUM_CHANNELS < MAX_CHANNELS) begin
      reg_access(1'b0, page_addr(NUM_CHANNELS, PAGE_STATUS), 32'h0, data, err, waited);
      expect_true(err, "status read of a channel the build lacks accepted");
    end

    // commit refusals
    reg_access(1'b1, page_addr(c, PAGE_COMMIT), 32'h0, data, err, waited);
    expect_true(err, "commit with an empty mask accepted");
    m_shadow[c].commit_target = head;
    write_row(c, BANK_SHADOW, (DYN_ACC_W + 32)'(m_shadow[c]), SHADOW_WORDS);
    reg_access(1'b1, page_addr(c, PAGE_COMMIT), 32'h1, data, err, waited);
    expect_true(err, "commit with a target at the head accepted");
    read_status(c, status);
    expect_true(!status[3], "refused commit is pending");
    check_row(c, BANK_SHADOW, (DYN_ACC_W + 32)'(m_shadow[c]), SHADOW_WORDS, SHADOW_ROW_W);

    // pending commit locks the shadow, disable cancels it
    m_shadow[c].commit_target = head + 100;
    write_row(c, BANK_SHADOW, (DYN_ACC_W + 32)'(m_shadow[c]), SHADOW_WORDS);
    commit_channel(c, 5'h1F, 1'b0);
    read_status(c, status);
    expect_true(status[3], "accepted commit not pending");
    write_word(c, BANK_SHADOW, 0, 32'h1234_5678, 1'b1);
    check_row(c, BANK_SHADOW, (DYN_ACC_W + 32)'(m_shadow[c]), SHADOW_WORDS, SHADOW_ROW_W);
    commit_channel(c, 5'h1, 1'b1);
    command(c, CMD_DISABLE, 1'b0);
    read_status(c, status);
    expect_true(status[2] || status[1:0] == 0, "disable without STOPPING");
    expect_true(!status[3], "disable left the commit pending");
    wait_inactive(c);

    // a commit to an inactive channel
    reg_access(1'b1, page_addr(c, PAGE_COMMIT), 32'h1, data, err, waited);
    expect_true(err, "commit to an inactive channel accepted");

    // a start block just inside each limit
    m_dyn[c][BLK_IDX_W-1:0] = head - (OVERRUN_LAG - 1);
    write_word(c, BANK_DYN, 0, m_dyn[c][31:0], 1'b0);
    enable_channel(c, CAUSE_NONE);
    command(c, CMD_DISABLE, 1'b0);
    wait_inactive(c);
  endtask

  task automatic commit_channel(int c, logic [COMMIT_MASK_W-1:0] mask, bit expect_err);
    logic [31:0] data;
    bit          err;
    int          waited;
    m_mask_req[c] = mask;
    reg_access(1'b1, page_addr(c, PAGE_COMMIT), 32'(mask), data, err, waited);
    expect_true(err == expect_err, $sformatf(
                "ch %0d commit err %0b, expected %0b", c, err, expect_err));
    if (!err) begin
      if (waited > max_commit_wait) max_commit_wait = waited;
      m_shadow[c].commit_mask = mask;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  // Disable timed to meet the write-back of a dump visit: the request is
  // raised in the cycle before the visit end is driven, so the stop flag and
  // the APPLY state start together.
  task automatic timed_disable(int only = -1);
    for (int i = 0; i < eng_ends.size(); i++) begin
      if (eng_ends[i].dump && !m_stop_req[eng_ends[i].ch] && eng_ends[i].due > cycle + 2
          && (only < 0 || int'(eng_ends[i].ch) == only)) begin
        int unsigned target;
        int          c;
        c      = int'(eng_ends[i].ch);
        target = eng_ends[i].due - 1 + $urandom_range(0, 1);
        while (cycle < target - 1) @(negedge clk);
        if (m_own[c] != M_INACTIVE && !m_stop_req[c]) begin
          command(c, CMD_DISABLE, 1'b0);
          timed_disables++;
        end
        break;
      end
    end
  endtask

  // next dump block of a channel at or after a block
  function automatic logic [BLK_IDX_W-1:0] next_dump(int c, logic [BLK_IDX_W-1:0] from);
    logic [BLK_IDX_W-1:0] blk;
    blk = from;
    while (!is_dump_blk(c, blk)) blk++;
    return blk;
  endfunction

  // A commit whose target is a dump block applies at that dump, and one whose
  // target is the block after it waits for the next dump.
  task automatic test_commit_targets();
    int                   c;
    logic [BLK_IDX_W-1:0] dump_blk;
    int                   applies_before;
    $display("-- commit targets at a dump block");
    c = 0;
    if (m_own[c] != M_INACTIVE && !m_stop_req[c]) command(c, CMD_DISABLE, 1'b0);
    wait_inactive(c);
    init_channel(c, head - 10);
    m_period[c] = 40;
    m_phase[c]  = 7;
    enable_channel(c, CAUSE_NONE);
    for (int pass = 0; pass < 2; pass++) begin
      dump_blk = next_dump(c, head + 20);
      m_shadow[c] = random_shadow();
      m_shadow[c].commit_target = dump_blk + BLK_IDX_W'(pass);
      write_row(c, BANK_SHADOW, (DYN_ACC_W + 32)'(m_shadow[c]), SHADOW_WORDS);
      applies_before = m_applies[c];
      commit_channel(c, 5'h1F, 1'b0);
      for (int t = 0; t < 200000 && m_applies[c] == applies_before; t++) @(posedge clk);
      expect_true(m_applies[c] > applies_before, $sformatf("commit pass %0d never applied", pass));
      expect_true(m_apply_blk[c] == dump_blk + BLK_IDX_W'(pass * m_period[c]), $sformatf(
                  "commit pass %0d applied at dump %0d, target %0d",
                  pass,
                  m_apply_blk[c],
                  m_shadow[c].commit_target
                  ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cases from the protocol model counterexamples
  // ---------------------------------------------------------------------------
  task automatic case_begin(string name);
    case_name   = name;
    case_errors = errors;
    $display("-- %s", name);
  endtask

  task automatic case_end();
    $display("CASE %s %s", case_name, (errors == case_errors) ? "PASS" : "FAIL");
  endtask

  task automatic settle(int cycles);
    repeat (cycles) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic wait_model(int c, m_own_e state, int limit, output int waited);
    waited = 0;
    while (m_own[c] != state && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
  endtask

  task automatic fresh_channel(int c, logic [BLK_IDX_W-1:0] start, int period, int phase);
    if (m_own[c] != M_INACTIVE && !m_stop_req[c]) command(c, CMD_DISABLE, 1'b0);
    wait_inactive(c);
    init_channel(c, start);
    m_period[c] = period;
    m_phase[c]  = phase;
    enable_channel(c, CAUSE_NONE);
  endtask

  // dump phase that puts a dump on a given block
  function automatic int phase_for(int period, logic [BLK_IDX_W-1:0] blk);
    return int'((BLK_IDX_W'(period) - (blk % BLK_IDX_W'(period))) % BLK_IDX_W'(period));
  endfunction

  // A visit selected but not yet taken by the engine stops with no block, and
  // the channel is inactive once its empty write-back has landed. The bound
  // is the engine's ready register, its take, its stop check, its tail of at
  // most six cycles, the end, at most three cycles to land and the retire.
  task automatic cx_disable_in_front_end(int c);
    localparam int FRONT_STOP_BOUND = 1 + 1 + 1 + 6 + 1 + 3 + 1 + 1;
    int waited;
    int blocks;
    int unsigned t0;
    case_begin("sched_cx_disable_in_front_end");
    eng_ready_pct = 0;
    eng_lat_max   = 6;
    threshold     = 1;
    fresh_channel(c, head - 20, 1000, 0);
    wait_model(c, M_INFLIGHT, 2000, waited);
    expect_true(m_own[c] == M_INFLIGHT, "channel never selected");
    blocks = m_blocks[c];
    command(c, CMD_DISABLE, 1'b0);
    eng_ready_pct = 100;
    t0 = cycle;
    wait_model(c, M_INACTIVE, 500, waited);
    expect_true(m_own[c] == M_INACTIVE, "stopped channel never became inactive");
    expect_true(m_blocks[c] == blocks, $sformatf(
                "stopped visit issued %0d blocks", m_blocks[c] - blocks));
    expect_true(
        int'(cycle - t0) <= FRONT_STOP_BOUND, $sformatf(
        "inactive %0d cycles after the engine was ready, bound %0d", cycle - t0, FRONT_STOP_BOUND));
    $display("   inactive %0d cycles after the engine was ready", cycle - t0);
    eng_lat_max = 12;
    case_end();
  endtask

  // A disable that meets a dump write-back in the buffer lets it land, and the
  // channel then leaves APPLY and becomes inactive. Re-enabled with new rows,
  // it runs on those rows only.
  task automatic cx_disable_before_landing(int c);
    int stops_before;
    int starts;
    case_begin("sched_cx_disable_before_landing");
    stops_before  = apply_stops;
    eng_ready_pct = 100;
    threshold     = 1;
    head_period   = 3;
    head_run      = 1'b1;
    for (int t = 0; t < 40000 && apply_stops == stops_before; t++) begin
      if (m_own[c] == M_INACTIVE && csr.active[c] == 1'b0) fresh_channel(c, head - 60, 20, 0);
      @(negedge clk);
      timed_disable(c);
    end
    expect_true(apply_stops > stops_before, "no disable met the dump write-back");
    wait_inactive(c);
    fresh_channel(c, head - 10, 37, 5);
    starts = m_starts[c];
    settle(3000);
    expect_true(m_starts[c] > starts, "re-enabled channel not visited");
    head_run = 1'b0;
    case_end();
  endtask

  // A disable after the state read of the visit that holds the target dump
  // cancels the commit: nothing is applied and the rows keep their words.
  task automatic cx_disable_cancels_commit(int c);
    logic [BLK_IDX_W-1:0] start;
    logic [BLK_IDX_W-1:0] target;
    int                   applies_before;
    int                   starts;
    case_begin("sched_cx_disable_cancels_commit");
    head_run  = 1'b0;
    threshold = 64;
    start     = head - 5;
    target    = start + 25;
    fresh_channel(c, start, 200, phase_for(200, target));
    m_shadow[c] = random_shadow();
    m_shadow[c].commit_target = target;
    write_row(c, BANK_SHADOW, (DYN_ACC_W + 32)'(m_shadow[c]), SHADOW_WORDS);
    commit_channel(c, 5'h1F, 1'b0);
    applies_before = m_applies[c];
    starts = m_starts[c];
    head_period = 1;
    head_run    = 1'b1;
    while (m_starts[c] == starts) @(negedge clk);
    command(c, CMD_DISABLE, 1'b0);
    head_run = 1'b0;
    wait_inactive(c);
    expect_true(m_applies[c] == applies_before, "cancelled commit applied");
    check_row(c, BANK_RATE, (DYN_ACC_W + 32)'(m_rate[c]), RATE_WORDS, RATE_ROW_W);
    check_row(c, BANK_LOOP, (DYN_ACC_W + 32)'(m_loop[c]), LOOP_WORDS, LOOP_ROW_W);
    threshold = 1;
    case_end();
  endtask

  // A commit to a stopping channel is refused, and the channel retires clean.
  task automatic cx_commit_while_stopping(int c);
    logic [31:0] status;
    int          waited;
    case_begin("sched_cx_commit_while_stopping");
    head_run      = 1'b0;
    threshold     = 1;
    eng_ready_pct = 0;
    fresh_channel(c, head - 10, 1000, 0);
    wait_model(c, M_INFLIGHT, 2000, waited);
    command(c, CMD_DISABLE, 1'b0);
    read_status(c, status);
    expect_true(status[2] && status[1:0] != 2'(OWN_INACTIVE), "channel not stopping");
    m_shadow[c].commit_target = head + 10;
    write_row(c, BANK_SHADOW, (DYN_ACC_W + 32)'(m_shadow[c]), SHADOW_WORDS);
    commit_channel(c, 5'h1F, 1'b1);
    read_status(c, status);
    expect_true(!status[3], "commit pending on a stopping channel");
    eng_ready_pct = 100;
    wait_inactive(c);
    write_word(c, BANK_SHADOW, 0, 32'h0BAD_CAFE, 1'b0);
    m_shadow[c][31:0] = 32'h0BAD_CAFE;
    check_row(c, BANK_SHADOW, (DYN_ACC_W + 32)'(m_shadow[c]), SHADOW_WORDS, SHADOW_ROW_W);
    case_end();
  endtask

  // A commit applies at its dump and never again over later dumps, revisits
  // included, and the first visit after the landing runs on the new rate row.
  task automatic cx_commit_exactly_once(int c);
    logic [BLK_IDX_W-1:0] target;
    logic [         31:0] status;
    int                   applies_before;
    int                   dumps_at;
    int                   checks_before;
    case_begin("sched_cx_commit_exactly_once");
    head_run      = 1'b0;
    threshold     = 1;
    eng_ready_pct = 100;
    fresh_channel(c, head - 10, 40, 7);
    target = next_dump(c, head + 20);
    m_shadow[c] = random_shadow();
    m_shadow[c].commit_target = target;
    write_row(c, BANK_SHADOW, (DYN_ACC_W + 32)'(m_shadow[c]), SHADOW_WORDS);
    applies_before = m_applies[c];
    checks_before  = rate_checks;
    commit_channel(c, 5'h1F, 1'b0);
    head_period = 2;
    head_run    = 1'b1;
    for (int t = 0; t < 100000 && m_applies[c] == applies_before; t++) @(posedge clk);
    expect_true(m_applies[c] == applies_before + 1, "commit not applied");
    expect_true(m_apply_blk[c] == target, $sformatf(
                "applied at dump %0d, target %0d", m_apply_blk[c], target));
    dumps_at = m_dumps[c];
    for (int t = 0; t < 100000 && m_dumps[c] < dumps_at + 2; t++) @(posedge clk);
    @(negedge clk);
    head_run = 1'b0;
    expect_true(m_dumps[c] >= dumps_at + 2, "no later dumps");
    expect_true(m_applies[c] == applies_before + 1, "commit applied more than once");
    expect_true(rate_checks > checks_before, "no visit checked after the apply");
    read_status(c, status);
    expect_true(!status[3], "commit still pending after its apply");
    write_word(c, BANK_SHADOW, 0, 32'h1357_9BDF, 1'b0);
    m_shadow[c][31:0] = 32'h1357_9BDF;
    case_end();

    // the rate check above is the forwarding case of a software loop
    $display("CASE sched_cx_forward_rate_after_apply %s",
             (rate_checks > checks_before && errors == case_errors) ? "PASS" : "FAIL");
  endtask

  // A commit whose target lies before a future start block applies at the
  // channel's first tracking dump.
  task automatic cx_commit_before_future_start(int c);
    logic [BLK_IDX_W-1:0] start;
    logic [BLK_IDX_W-1:0] first_dump;
    int                   applies_before;
    case_begin("sched_cx_commit_before_future_start");
    head_run  = 1'b0;
    threshold = 1;
    if (m_own[c] != M_INACTIVE && !m_stop_req[c]) command(c, CMD_DISABLE, 1'b0);
    wait_inactive(c);
    start = head + 2;
    init_channel(c, start);
    m_period[c] = 40;
    m_phase[c]  = 13;
    enable_channel(c, CAUSE_NONE);
    first_dump = next_dump(c, start);
    m_shadow[c] = random_shadow();
    m_shadow[c].commit_target = head + 1;
    write_row(c, BANK_SHADOW, (DYN_ACC_W + 32)'(m_shadow[c]), SHADOW_WORDS);
    applies_before = m_applies[c];
    commit_channel(c, 5'h1F, 1'b0);
    head_period = 2;
    head_run    = 1'b1;
    for (int t = 0; t < 100000 && m_applies[c] == applies_before; t++) @(posedge clk);
    @(negedge clk);
    head_run = 1'b0;
    expect_true(m_applies[c] == applies_before + 1, "commit not applied");
    expect_true(m_apply_blk[c] == first_dump, $sformatf(
                "applied at dump %0d, first dump %0d", m_apply_blk[c], first_dump));
    case_end();
  endtask

  // The check may use the head of the cycle before, so with the head
  // stepping every other cycle a target equal to the head of the check is
  // accepted. The commit is stored in the cycle after the check, so the head
  // is never two blocks past the target at the store (section 5.5). COMMITs
  // are issued at a range of distances from one target, and every accepted
  // commit must apply at the first dump at or after its target.
  task automatic cx_commit_at_head(int c);
    localparam int LEAD_MAX = 12;
    localparam int ROUNDS = 4;
    logic [BLK_IDX_W-1:0] target;
    logic [         31:0] data;
    bit                   err;
    int                   waited;
    int                   applies_before;
    int                   at_head_before;
    int                   behind_before;
    int                   taken;
    int                   refused;
    case_begin("sched_cx_commit_at_head");
    head_run      = 1'b0;
    threshold     = 1;
    eng_ready_pct = 100;
    fresh_channel(c, head - 10, 200, 7);
    at_head_before = commits_at_head;
    behind_before  = commits_behind_head;
    taken          = 0;
    refused        = 0;
    head_period    = 2;
    head_run       = 1'b1;
    for (int round = 0; round < ROUNDS; round++) begin
      for (int lead = 0; lead <= LEAD_MAX; lead++) begin
        target = head + 200;
        m_shadow[c] = random_shadow();
        m_shadow[c].commit_target = target;
        write_row(c, BANK_SHADOW, (DYN_ACC_W + 32)'(m_shadow[c]), SHADOW_WORDS);
        while (head - (target - BLK_IDX_W'(lead)) >= 32'h8000_0000) @(negedge clk);
        applies_before = m_applies[c];
        m_mask_req[c]  = 5'h1F;
        reg_access(1'b1, page_addr(c, PAGE_COMMIT), 32'h1F, data, err, waited);
        if (err) begin
          refused++;
          expect_true(!u_dut.u_core.commit[c], "refused commit is pending");
          continue;
        end
        taken++;
        m_shadow[c].commit_mask = 5'h1F;
        if (waited > max_commit_wait) max_commit_wait = waited;
        for (int t = 0; t < 20000 && m_applies[c] == applies_before; t++) @(negedge clk);
        expect_true(m_applies[c] == applies_before + 1, $sformatf(
                    "commit at lead %0d not applied", lead));
        expect_true(m_apply_blk[c] == next_dump(c, target), $sformatf(
                    "commit at lead %0d applied at dump %0d, first dump at or after %0d is %0d",
                    lead,
                    m_apply_blk[c],
                    target,
                    next_dump(
                        c, target
                    )
                    ));
      end
    end
    head_run = 1'b0;
    $display("   %0d commits taken, %0d refused, %0d at the head, %0d stored two behind it", taken,
             refused, commits_at_head - at_head_before, commits_behind_head - behind_before);
    expect_true(commits_at_head > at_head_before, "no commit accepted at the head of its check");
    expect_true(commits_behind_head == behind_before,
                "commit stored two or more blocks behind the head");
    expect_true(refused > 0, "no commit refused at the short leads");
    case_end();
  endtask

  // An ENABLE of an inactive channel whose measurement flag is still pending
  // is refused and changes nothing. The flag of another channel does not
  // matter, and the ENABLE is accepted once the flag has cleared.
  task automatic cx_enable_while_pending(int c);
    logic [31:0] status_before;
    logic [31:0] status;
    int          other;
    case_begin("sched_cx_enable_while_pending");
    head_run  = 1'b0;
    threshold = 1;
    other     = (c + 1) % NUM_CHANNELS;
    if (m_own[c] != M_INACTIVE && !m_stop_req[c]) command(c, CMD_DISABLE, 1'b0);
    wait_inactive(c);
    init_channel(c, head - 10);
    read_status(c, status_before);
    meas_pending[c] = 1'b1;
    command(c, CMD_ENABLE, 1'b1);
    settle(20);
    read_status(c, status);
    expect_true(status == status_before, $sformatf(
                "refused enable changed STATUS from %08x to %08x", status_before, status));
    expect_true(u_dut.u_core.own[c] == OWN_INACTIVE, "channel active after a refused enable");
    check_row(c, BANK_CFG, (DYN_ACC_W + 32)'(m_cfg[c]), CFG_WORDS, CFG_ROW_W);
    check_row(c, BANK_DYN, (DYN_ACC_W + 32)'(m_dyn[c]), DYN_WORDS, DYN_ACC_W);
    meas_pending = '0;
    if (other != c) meas_pending[other] = 1'b1;
    enable_channel(c, CAUSE_NONE);
    meas_pending = '0;
    case_end();
  endtask

  // A read of ACTIVE in the cycle after a command's done returns the new
  // value. ENABLE makes the channel active at once. The DISABLE of a waiting
  // channel with no visit makes it INACTIVE without a write-back, and ACTIVE
  // and the copies for the measurement unit and the loop assist follow
  // STATUS in every cycle.
  task automatic command_done(int c, logic [31:0] cmd);
    if (cmd == CMD_DISABLE && m_own[c] != M_INACTIVE) m_stop_req[c] = 1'b1;
    @(negedge clk);
    regs.req   = 1'b1;
    regs.we    = 1'b1;
    regs.addr  = page_addr(c, PAGE_CMD);
    regs.wdata = cmd;
    do @(negedge clk); while (!regs.done);
    expect_true(!regs.err, $sformatf("ch %0d CMD %0d got ERROR", c, cmd));
    regs.req = 1'b0;
  endtask

  task automatic cx_active_write_read(int c);
    localparam int STOP_CYCLES = 8;
    bit seen_inactive;
    case_begin("sched_cx_active_write_read");
    head_run  = 1'b0;
    threshold = 1;
    if (m_own[c] != M_INACTIVE && !m_stop_req[c]) command(c, CMD_DISABLE, 1'b0);
    wait_inactive(c);
    init_channel(c, head + 100);
    settle(4);
    expect_true(!csr.active[c] && !meas_status.active[c], "ACTIVE set before the ENABLE");

    command_done(c, CMD_ENABLE);
    @(negedge clk);
    expect_true(csr.active[c], "ACTIVE read after the ENABLE is clear");
    expect_true(meas_status.active[c], "active flag of the measurement unit clear after ENABLE");
    expect_true(meas_status.pos[c] == POS_W'(pos_of(m_dyn[c])), $sformatf(
                "position %0d for the measurement unit after ENABLE, start block %0d",
                meas_status.pos[c],
                pos_of(
                    m_dyn[c]
                )
                ));
    settle(4);

    command_done(c, CMD_DISABLE);
    seen_inactive = 1'b0;
    for (int cycle = 0; cycle < STOP_CYCLES; cycle++) begin
      @(negedge clk);
      expect_true(csr.active[c] == (u_dut.u_core.own[c] != OWN_INACTIVE), $sformatf(
                  "ACTIVE %0b in cycle %0d after the DISABLE, STATUS state %0d",
                  csr.active[c],
                  cycle + 1,
                  u_dut.u_core.own[c]
                  ));
      expect_true(meas_status.active[c] == csr.active[c], $sformatf(
                  "measurement active flag %0b, ACTIVE %0b", meas_status.active[c], csr.active[c]));
      expect_true(loop_req.stopping[c] == u_dut.u_core.stopping[c], $sformatf(
                  "stopping flag of the loop assist %0b, STATUS.STOPPING %0b",
                  loop_req.stopping[c],
                  u_dut.u_core.stopping[c]
                  ));
      if (u_dut.u_core.own[c] == OWN_INACTIVE) seen_inactive = 1'b1;
    end
    expect_true(seen_inactive, $sformatf(
                "ch %0d still active %0d cycles after DISABLE", c, STOP_CYCLES));
    wait_inactive(c);
    expect_true(!csr.active[c], "ACTIVE set after the channel became INACTIVE");
    case_end();
  endtask

  task automatic cx_cases();
    int c;
    c = 1 % NUM_CHANNELS;
    for (int e = 0; e < NUM_CHANNELS; e++) begin
      if (m_own[e] != M_INACTIVE && !m_stop_req[e]) command(e, CMD_DISABLE, 1'b0);
    end
    for (int e = 0; e < NUM_CHANNELS; e++) wait_inactive(e);
    @(negedge clk);
    eng_bubble_max = 0;
    cx_disable_in_front_end(c);
    cx_disable_before_landing(c);
    cx_disable_cancels_commit(c);
    cx_commit_while_stopping(c);
    cx_commit_exactly_once(c);
    cx_commit_before_future_start(c);
    cx_commit_at_head(c);
    cx_enable_while_pending(c);
    cx_active_write_read(c);
    eng_bubble_max = 2;
    eng_ready_pct  = 70;
  endtask

  task automatic random_host_op();
    int          c;
    int          kind;
    logic [31:0] status;
    c    = $urandom_range(0, NUM_CHANNELS - 1);
    kind = $urandom_range(0, 99);
    if (kind < 3) begin
      // disable, preferably of a channel in flight
      for (int e = 0; e < NUM_CHANNELS; e++) begin
        if (m_own[e] == M_INFLIGHT && !m_stop[e]) c = e;
      end
      if (m_own[c] != M_INACTIVE && !m_stop[c]) begin
        command(c, CMD_DISABLE, 1'b0);
        read_status(c, status);
        expect_true(status[1:0] == 0 || status[2], "STOPPING not shown after disable");
      end
    end else if (kind < 5) begin
      timed_disable();
    end else if (kind < 10) begin
      if (m_own[c] == M_INACTIVE) begin
        wait_inactive(c);
        init_channel(c, head - $urandom_range(0, 300));
        enable_channel(c, CAUSE_NONE);
      end
    end else if (kind < 14) begin
      // shadow update and commit at a target ahead of the head
      if (m_own[c] != M_INACTIVE && !m_stop[c] && !m_commit[c]) begin
        m_shadow[c] = random_shadow();
        m_shadow[c].commit_target = head + $urandom_range(20, (NUM_CHANNELS <= 8) ? 400 : 40);
        write_row(c, BANK_SHADOW, (DYN_ACC_W + 32)'(m_shadow[c]), SHADOW_WORDS);
        commit_channel(c, COMMIT_MASK_W'($urandom_range(1, 31)), m_stop[c]);
      end
    end else if (kind < 20) begin
      // rows that only the host writes read back exactly
      check_row(c, BANK_CFG, (DYN_ACC_W + 32)'(m_cfg[c]), CFG_WORDS, CFG_ROW_W);
      check_row(c, BANK_SEC, (DYN_ACC_W + 32)'(m_sec[c]), SEC_WORDS, SEC_ROW_W);
    end else if (kind < 24) begin
      if (m_own[c] != M_INACTIVE && !m_stop_req[c]) begin
        write_word(c, BANK_CFG, $urandom_range(0, CFG_WORDS - 1), $urandom, 1'b1);
        write_word(c, BANK_DYN, $urandom_range(0, DYN_WORDS - 1), $urandom, 1'b1);
      end
    end else if (kind < 26) begin
      @(negedge clk);
      threshold = THRESH_W'($urandom_range(1, VISIT_MAX));
    end else if (kind < 27) begin
      @(negedge clk);
      worst_clr = 1'b1;
      @(negedge clk);
      worst_clr = 1'b0;
    end else begin
      logic [31:0] data;
      read_word(c, bank_e'($urandom_range(0, NUM_BANKS - 1)), 0, data);
    end
  endtask

  task automatic drain_all();
    int settled;
    @(negedge clk);
    head_run  = 1'b0;
    threshold = 1;
    settled   = 0;
    for (int t = 0; t < 200000 && settled < 200; t++) begin
      bit busy;
      @(posedge clk);
      busy = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (m_own[c] != M_INACTIVE && (m_own[c] != M_IDLE || m_pos[c] != head
                                       || m_buffered[c] != 0))
          busy = 1'b1;
      end
      settled = busy ? 0 : settled + 1;
    end
    expect_true(settled >= 200, "channels did not drain to the head");
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    int          seed;
    logic [31:0] status;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    head_init      = 32'h0000_1000 + BLK_IDX_W'($urandom_range(0, 4000));
    head_period    = 8;
    head_count     = 0;
    head_run       = 1'b0;
    threshold      = THRESH_W'(THRESH_RESET);
    worst_clr      = 1'b0;
    eng_ready_pct  = 70;
    eng_bubble_max = 2;
    eng_lat_max    = 12;
    gap_enable     = 1'b0;
    wait_enable    = 1'b0;
    loop_busy_pct  = 50;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      m_post_due[c] = 1'b0;
      m_no_post[c]  = 1'b0;
      m_own[c]      = M_INACTIVE;
      m_stop[c]     = 1'b0;
      m_stop_req[c] = 1'b0;
      m_commit[c]   = 1'b0;
      m_buffered[c] = 0;
      m_seen[c]     = '0;
      m_seen_any[c] = '0;
      m_wait[c]     = 0;
      m_applies[c]  = 0;
      m_starts[c]   = 0;
      m_blocks[c]   = 0;
      m_dumps[c]    = 0;
      m_rate_due[c] = 1'b0;
      m_period[c]   = 64;
      m_phase[c]    = 0;
    end

    // reset, then an access in the first cycle after it
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    expect_true(head == head_init, "head not loaded");
    read_status(0, status);
    expect_true(status == 32'h0, $sformatf("STATUS after reset reads %08x", status));
    expect_true(csr.active == '0 && csr.worst_lag == '0, "scheduler not idle after reset");

    test_enable_checks();

    // -------------------------------------------------------------------------
    // Random traffic with staggered starts
    // -------------------------------------------------------------------------
    $display("-- random traffic");
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic [BLK_IDX_W-1:0] start;
      case ($urandom_range(
          0, 3
      ))
        0:       start = head + $urandom_range(0, 40);
        1:       start = head - $urandom_range(0, 60);
        default: start = head - $urandom_range(0, 200);
      endcase
      init_channel(c, start);
      enable_channel(c, CAUSE_NONE);
    end

    @(negedge clk);
    head_period = (NUM_CHANNELS <= 8) ? 6 : 110;
    head_run    = 1'b1;
    wait_enable = 1'b1;
    lag_meet_on = 1'b1;
    for (int t = 0; cycle < RANDOM_CYCLES + 100000 && t < 100000; t++) begin
      random_host_op();
      repeat ($urandom_range(0, 20)) @(posedge clk);
      if (int'(cycle) > RANDOM_CYCLES) break;
    end

    lag_meet_on = 1'b0;
    wait_enable = 1'b0;
    test_commit_targets();

    // -------------------------------------------------------------------------
    // Disables that meet a dump write-back
    // -------------------------------------------------------------------------
    $display("-- disable during apply");
    for (int t = 0; t < 20000 && apply_stops < 3; t++) begin
      @(negedge clk);
      timed_disable();
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (m_own[c] == M_INACTIVE && csr.active[c] == 1'b0 && $urandom_range(0, 3) == 0) begin
          init_channel(c, head - $urandom_range(0, 200));
          enable_channel(c, CAUSE_NONE);
        end
      end
    end
    $display("   %0d timed disables", timed_disables);

    cx_cases();

    // -------------------------------------------------------------------------
    // Back-to-back visits: no engine bubbles, every channel far behind
    // -------------------------------------------------------------------------
    $display("-- back-to-back visits");
    @(negedge clk);
    eng_bubble_max = 0;
    eng_ready_pct  = 100;
    drain_all();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (m_own[c] != M_INACTIVE) command(c, CMD_DISABLE, 1'b0);
    end
    for (int c = 0; c < NUM_CHANNELS; c++) wait_inactive(c);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      check_row(c, BANK_DYN, (DYN_ACC_W + 32)'(m_dyn[c]), DYN_WORDS, DYN_ACC_W);
      check_row(c, BANK_RATE, (DYN_ACC_W + 32)'(m_rate[c]), RATE_WORDS, RATE_ROW_W);
      check_row(c, BANK_LOOP, (DYN_ACC_W + 32)'(m_loop[c]), LOOP_WORDS, LOOP_ROW_W);
    end
    @(negedge clk);
    max_gap       = 0;
    gap_checks    = 0;
    eng_ready_pct = 0;
    threshold     = 64;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      init_channel(c, head - 300 + BLK_IDX_W'(c));
      m_period[c] = 1000;
      enable_channel(c, CAUSE_NONE);
    end
    @(negedge clk);
    eng_ready_pct = 100;
    gap_enable    = 1'b1;
    repeat (NUM_CHANNELS * 200) @(posedge clk);
    @(negedge clk);
    threshold = 1;
    repeat (NUM_CHANNELS * 400) @(posedge clk);
    @(negedge clk);
    gap_enable = 1'b0;
    expect_true(gap_checks > 0, "no back-to-back visits measured");
    expect_true(max_gap <= 4, $sformatf("%0d idle issue cycles between visits", max_gap));
    $display("   back-to-back: %0d visit pairs, largest gap %0d cycles", gap_checks, max_gap);

    // -------------------------------------------------------------------------
    // Core reset in mid-traffic, then an access in the first cycle after it
    // -------------------------------------------------------------------------
    $display("-- reset under traffic");
    @(negedge clk);
    head_period = 2;
    head_run    = 1'b1;
    repeat ($urandom_range(100, 300)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      m_own[c]      = M_INACTIVE;
      m_stop[c]     = 1'b0;
      m_stop_req[c] = 1'b0;
      m_commit[c]   = 1'b0;
      m_buffered[c] = 0;
    end
    m_queue.delete();
    for (int c = 0; c < NUM_CHANNELS; c++) m_post_due[c] = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    read_status($urandom_range(0, NUM_CHANNELS - 1), status);
    expect_true(status == 32'h0, $sformatf("STATUS after reset under traffic reads %08x", status));
    expect_true(csr.active == '0 && csr.worst_lag == '0 && !visit.start_valid,
                "scheduler not idle after reset under traffic");

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      init_channel(c, head - $urandom_range(0, 100));
      enable_channel(c, CAUSE_NONE);
    end

    // -------------------------------------------------------------------------
    // Overrun: the head outruns the engine
    // -------------------------------------------------------------------------
    $display("-- overrun");
    @(negedge clk);
    eng_bubble_max = 2;
    eng_ready_pct  = 70;
    head_period    = 1;
    head_run       = 1'b1;
    repeat (4 * OVERRUN_LAG) @(posedge clk);
    @(negedge clk);
    head_run = 1'b0;
    repeat (200) @(posedge clk);
    expect_true(csr.active == '0, "channels still active after overrun");
    expect_true(csr.worst_lag == POS_W'(OVERRUN_LAG), $sformatf(
                "worst lag %0d after overrun", csr.worst_lag));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      read_status(c, status);
      expect_true(status[11:8] == 4'(CAUSE_OVERRUN), $sformatf(
                  "ch %0d cause %0d after overrun", c, status[11:8]));
    end
    @(negedge clk);
    worst_clr = 1'b1;
    @(negedge clk);
    worst_clr = 1'b0;
    @(negedge clk);
    expect_true(csr.worst_lag == '0, "worst lag not cleared");

    // -------------------------------------------------------------------------
    // Summary
    // -------------------------------------------------------------------------
    repeat (50) @(posedge clk);
    expect_true(visits > 50 * NUM_CHANNELS / 4, $sformatf("only %0d visits", visits));
    expect_true(dumps > 0 && applies > 0, $sformatf("dumps %0d applies %0d", dumps, applies));
    expect_true(stops_seen > 0, "no visit ended by a stop");
    expect_true(overruns_seen >= NUM_CHANNELS, "overrun not modelled for every channel");
    // With a deeper selection tree a revisit comes after the write-back has
    // landed, so the case is only reachable with few channels.
    if (NUM_CHANNELS <= 8) begin
      case_begin("sched_cx_forward_dynamic");
      expect_true(forwards > 0, "no revisit took the forwarded row");
      case_end();
    end
    case_begin("sched_worst_lag_clear_meets_lag");
    expect_true(lag_meetings > 0 && lag_errors == 0, $sformatf(
                "%0d clears met a new lag, %0d wrong", lag_meetings, lag_errors));
    case_end();
    case_begin("sched_cx_read_blocks_writeback");
    expect_true(deferred_landings > 0, "no state read met a buffered write-back");
    case_end();
    case_begin("sched_cx_visit_during_apply");
    expect_true(apply_ripe > 0, "no channel was due while in APPLY");
    case_end();
    expect_true(apply_stops > 0, "no disable met a dump write-back");

    case_begin("sched_loop_post_after_land");
    expect_true(loop_posts > 0 && post_errors == 0, $sformatf(
                "%0d loop requests, %0d wrong", loop_posts, post_errors));
    expect_true(loop_applied_posts > 0, "no loop request carried an applied shadow word");
    case_end();
    case_begin("sched_loop_apply_held");
    expect_true(loop_held > 0 && loop_dones > 0 && hold_errors == 0, $sformatf(
                "%0d cycles held, %0d dones, %0d errors", loop_held, loop_dones, hold_errors));
    case_end();
    case_begin("sched_loop_no_post_stopping");
    expect_true(
        loop_stop_lands > 0 && stop_post_errors == 0, $sformatf(
        "%0d dumps of stopping channels landed, %0d posted", loop_stop_lands, stop_post_errors));
    case_end();
    case_begin("sched_loop_done_dropped");
    expect_true(loop_drops > 0 && hold_errors == 0, $sformatf(
                "%0d requests dropped at the head", loop_drops));
    case_end();
    case_begin("sched_loop_host_first");
    expect_true(loop_grants > 0, "the loop assist was never granted a bank");
    case_end();
    expect_true(max_read_wait <= READ_BOUND, $sformatf(
                "row read took %0d cycles, bound %0d", max_read_wait, READ_BOUND));
    expect_true(max_write_wait <= WRITE_BOUND, $sformatf(
                "row write took %0d cycles, bound %0d", max_write_wait, WRITE_BOUND));
    expect_true(max_enable_wait <= ENABLE_BOUND, $sformatf(
                "enable took %0d cycles, bound %0d", max_enable_wait, ENABLE_BOUND));
    expect_true(max_commit_wait <= COMMIT_BOUND, $sformatf(
                "commit took %0d cycles, bound %0d", max_commit_wait, COMMIT_BOUND));

    $display("   visits %0d, forwarded %0d, dumps %0d, applies %0d, stops %0d, overruns %0d",
             visits, forwards, dumps, applies, stops_seen, overruns_seen);
    $display("   cycles in APPLY while stopping %0d", apply_stops);
    $display("   WORST_LAG clears meeting a new lag %0d", lag_meetings);
    $display("   host cycles: read %0d/%0d write %0d/%0d enable %0d/%0d commit %0d/%0d",
             max_read_wait, READ_BOUND, max_write_wait, WRITE_BOUND, max_enable_wait, ENABLE_BOUND,
             max_commit_wait, COMMIT_BOUND);
    $display("   longest eligible wait under random traffic %0d cycles, %0d checks", max_wait,
             checks);
    if (errors == 0) begin
      $display("PASS tb_sched_%0dch", NUM_CHANNELS);
      $finish;
    end else begin
      $display("FAIL tb_sched_%0dch (%0d errors)", NUM_CHANNELS, errors);
      $fatal(1, "tb_sched failed");
    end
  end

endmodule
