// =============================================================================
// tb_meas.sv : measurement unit testbench
// =============================================================================
module tb_meas;
  import wb_pkg::*;
  import wb_regs_pkg::*;

  parameter int NUM_CHANNELS = 16;
  parameter int NUM_BANDS = 1;

  localparam int MAX_CYCLES = 400000;
  localparam int ARM_WAIT_MAX = 3;
  localparam int STATUS_WAIT_MAX = 4;
  localparam int REC_WAIT_MAX = 8;
  // two rows per cycle, and at most one cycle in eight yielded to record reads
  localparam int SCAN_MAX = NUM_CHANNELS / 2 + (NUM_CHANNELS / 2 + 6) / 7 + 1;
  localparam int REG_READ_WAIT_MAX = 2;
  localparam int REG_WRITE_WAIT_MAX = 3;
  localparam logic [HADDR_W-1:0] BASE = MEAS_BASE;

  // ===========================================================================
  // Clock, reset and the unit under test
  // ===========================================================================
  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle++;

  wb_reg_if regs ();
  wb_csr_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANDS   (NUM_BANDS)
  ) csr ();
  wb_meas_if #(.NUM_CHANNELS(NUM_CHANNELS)) meas ();

  wb_meas #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANDS   (NUM_BANDS)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .regs (regs.slave),
      .csr  (csr.meas),
      .meas (meas.meas)
  );

  // ===========================================================================
  // Results
  // ===========================================================================
  int errors;
  int case_errors;
  int ev_count;

  always @(posedge clk) if (rst_n && csr.ev_meas) ev_count++;

  // length of the scan after each ARM
  int scan_cycles;
  int scan_max;

  always @(posedge clk) begin
    if (!rst_n || dut.arm_accept) begin
      scan_cycles = 0;
    end else if (dut.scan_busy) begin
      scan_cycles++;
      if (scan_cycles > scan_max) scan_max = scan_cycles;
    end
  end

  function automatic void fail(input string msg);
    errors++;
    case_errors++;
    if (case_errors <= 10) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic void expect_eq(input string what, input longint got, input longint want);
    if (got != want) fail($sformatf("%s: got %0h, expected %0h", what, got, want));
  endfunction

  task automatic begin_case();
    case_errors = 0;
  endtask

  task automatic end_case(input string name);
    $display("%s %s", (case_errors == 0) ? "PASS" : "FAIL", name);
  endtask

  // ===========================================================================
  // Register access, counting the cycles from request to done
  // ===========================================================================
  int access_first;

  task automatic access (input logic write, input logic [13:0] ofs, input logic [31:0] wdata,
                         output logic [31:0] rdata, output logic err, output int cycles);
    @(negedge clk);
    access_now(write, ofs, wdata, rdata, err, cycles);
  endtask

  // the request starts at the current falling edge
  task automatic access_now(input logic write, input logic [13:0] ofs, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err, output int cycles);
    regs.req     = 1'b1;
    regs.we      = write;
    regs.addr    = BASE | HADDR_W'(ofs);
    regs.wdata   = wdata;
    cycles       = 0;
    access_first = cycle;
    forever begin
      #0.5;
      cycles++;
      if (regs.done) break;
      if (cycles > 1000) begin
        fail("register access never completed");
        break;
      end
      @(negedge clk);
    end
    rdata = regs.rdata;
    err   = regs.err;
    @(negedge clk);
    regs.req = 1'b0;
  endtask

  task automatic reg_write(input logic [13:0] ofs, input logic [31:0] wdata, input logic want_err,
                           input int max_wait);
    logic [31:0] rdata;
    logic        err;
    int          cycles;
    access (1'b1, ofs, wdata, rdata, err, cycles);
    expect_eq($sformatf("error of write to %0h", ofs), err, want_err);
    // the write data phase adds one wait state ahead of the request
    if (cycles + 1 > max_wait)
      fail($sformatf("write to %0h took %0d wait states", ofs, cycles + 1));
  endtask

  task automatic reg_read(input logic [13:0] ofs, output logic [31:0] rdata, input logic want_err,
                          input int max_wait);
    logic err;
    int   cycles;
    access (1'b0, ofs, '0, rdata, err, cycles);
    expect_eq($sformatf("error of read of %0h", ofs), err, want_err);
    if (cycles > max_wait) fail($sformatf("read of %0h took %0d wait states", ofs, cycles));
  endtask

  function automatic logic [13:0] rec_ofs(input int ch, input int word);
    return 14'(MEAS_REC + ch * MEAS_REC_STRIDE + 4 * word);
  endfunction

  // ===========================================================================
  // Channels and the reference records
  // ===========================================================================
  typedef struct {
    logic        valid;
    logic        missed;
    logic [1:0]  reason;
    logic [7:0]  gen;
    logic [31:0] words[1:7];
  } rec_t;

  rec_t                 expected    [NUM_CHANNELS];
  logic [BLK_IDX_W-1:0] head;
  logic [BLK_IDX_W-1:0] meas_blk;
  logic [          2:0] meas_sample;
  int                   gen;
  int                   armed_cnt;
  int                   written_cnt;

  task automatic set_head(input logic [BLK_IDX_W-1:0] value);
    head = value;
    for (int b = 0; b < NUM_BANDS; b++) csr.head[b] = value;
  endtask

  task automatic set_channel(input int ch, input logic active, input logic overrun,
                             input logic [POS_W-1:0] pos);
    meas.active[ch]  = active;
    meas.overrun[ch] = overrun;
    meas.pos[ch]     = pos;
  endtask

  // record fields of one channel, driven from this cycle on, and the row
  // expected for them
  task automatic record_fields(input int ch, input int record_gen, output rec_t r);
    meas.code_valid     = 1'b0;
    meas.rec_valid      = 1'b1;
    meas.rec_ch         = CH_W'(ch);
    meas.rec_code_valid = 1'b1;
    meas.rec_chip       = CHIP_W'($urandom);
    meas.rec_frac       = $urandom;
    meas.rec_sec_idx    = SEC_IDX_W'($urandom);
    meas.rec_prim_cnt   = PRIM_CNT_W'($urandom);
    meas.rec_cycles     = $urandom;
    meas.rec_phase      = $urandom;
    r.valid             = 1'b1;
    r.missed            = 1'b0;
    r.reason            = 2'd0;
    r.gen               = 8'(record_gen);
    r.words[1]          = 32'(meas.rec_chip);
    r.words[2]          = meas.rec_frac;
    r.words[3]          = {9'd0, meas.rec_sec_idx, meas.rec_prim_cnt};
    r.words[4]          = meas.rec_cycles;
    r.words[5]          = meas.rec_phase;
    r.words[6]          = meas_blk;
    r.words[7]          = 32'(meas_sample);
  endtask

  // engine record for one channel, driven for a single cycle
  task automatic engine_record(input int ch, output rec_t r);
    @(negedge clk);
    meas.code_valid = 1'b1;
    meas.code_ch    = CH_W'(ch);
    @(negedge clk);
    record_fields(ch, gen, r);
    @(negedge clk);
    meas.rec_valid = 1'b0;
  endtask

  function automatic rec_t missed_record(input logic [1:0] reason);
    rec_t r;
    r.valid  = 1'b1;
    r.missed = 1'b1;
    r.reason = reason;
    r.gen    = 8'(gen);
    for (int w = 1; w <= 5; w++) r.words[w] = '0;
    r.words[6] = meas_blk;
    r.words[7] = 32'(meas_sample);
    return r;
  endfunction

  task automatic check_record(input int ch);
    logic [31:0] word;
    reg_read(rec_ofs(ch, 0), word, 1'b0, REC_WAIT_MAX);
    expect_eq($sformatf("ch %0d VALID", ch), word[0], expected[ch].valid);
    expect_eq($sformatf("ch %0d MISSED", ch), word[1], expected[ch].missed);
    expect_eq($sformatf("ch %0d reason", ch), word[3:2], expected[ch].reason);
    expect_eq($sformatf("ch %0d GEN", ch), word[15:8], expected[ch].gen);
    expect_eq($sformatf("ch %0d word 0 spare bits", ch), {word[31:16], word[7:4]}, 0);
    for (int w = 1; w <= 7; w++) begin
      reg_read(rec_ofs(ch, w), word, 1'b0, REC_WAIT_MAX);
      expect_eq($sformatf("ch %0d word %0d", ch, w), word, expected[ch].words[w]);
    end
  endtask

  // read back every record once, so later cases can check unchanged bits
  task automatic learn_records();
    logic [31:0] word;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      reg_read(rec_ofs(ch, 0), word, 1'b0, REC_WAIT_MAX);
      expected[ch].valid  = word[0];
      expected[ch].missed = word[1];
      expected[ch].reason = word[3:2];
      expected[ch].gen    = word[15:8];
      for (int w = 1; w <= 7; w++) begin
        reg_read(rec_ofs(ch, w), expected[ch].words[w], 1'b0, REC_WAIT_MAX);
      end
    end
  endtask

  task automatic check_status(input logic done, input int max_wait);
    logic [31:0] word;
    reg_read(MEAS_STATUS, word, 1'b0, max_wait);
    expect_eq("status ARMED", word[0], 1);
    expect_eq("status DONE", word[1], done);
    expect_eq("status armed", word[14:8], armed_cnt);
    expect_eq("status written", word[22:16], written_cnt);
    expect_eq("status GEN", word[31:24], gen % 256);
  endtask

  // program m and ARM; every record that is not rewritten keeps its bits
  task automatic arm(input logic [BLK_IDX_W-1:0] blk, input logic [2:0] sample, input int armed,
                     input int starts);
    meas_blk    = blk;
    meas_sample = sample;
    reg_write(MEAS_BLK, blk, 1'b0, REG_WRITE_WAIT_MAX);
    reg_write(MEAS_SAMPLE, 32'(sample), 1'b0, REG_WRITE_WAIT_MAX);
    arm_command(armed, starts);
  endtask

  // ARM with m as programmed
  task automatic arm_command(input int armed, input int starts);
    reg_write(MEAS_CMD, MEAS_ARM, 1'b0, ARM_WAIT_MAX);
    gen++;
    armed_cnt   = armed;
    written_cnt = starts;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) expected[ch].valid = 1'b0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // engine records of the chosen channels, lowest first, the measurement not
  // done ahead of each
  task automatic latch_records(input logic [NUM_CHANNELS-1:0] chosen);
    rec_t r;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (!chosen[ch]) continue;
      check_status(1'b0, STATUS_WAIT_MAX);
      engine_record(ch, r);
      expected[ch] = r;
      written_cnt++;
    end
  endtask

  // returns in the first cycle out of reset, GEN restarting
  task automatic core_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(cycles);
    rst_n = 1'b1;
    gen   = 0;
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================
  task automatic case_refusals();
    logic [31:0] word;
    begin_case();
    set_head(32'h1234_0000);
    reg_write(MEAS_BLK, head + 7, 1'b0, REG_WRITE_WAIT_MAX);
    reg_write(MEAS_CMD, MEAS_ARM, 1'b1, ARM_WAIT_MAX);
    reg_write(MEAS_BLK, head + 32'h8000_0000, 1'b0, REG_WRITE_WAIT_MAX);
    reg_write(MEAS_CMD, MEAS_ARM, 1'b1, ARM_WAIT_MAX);
    reg_write(MEAS_BLK, head - 1, 1'b0, REG_WRITE_WAIT_MAX);
    reg_write(MEAS_CMD, MEAS_ARM, 1'b1, ARM_WAIT_MAX);
    // the same limits where the difference borrows from bit 16
    set_head(32'h1234_FFFC);
    reg_write(MEAS_BLK, head + 7, 1'b0, REG_WRITE_WAIT_MAX);
    reg_write(MEAS_CMD, MEAS_ARM, 1'b1, ARM_WAIT_MAX);
    reg_write(MEAS_BLK, head + 32'h8000_0000, 1'b0, REG_WRITE_WAIT_MAX);
    reg_write(MEAS_CMD, MEAS_ARM, 1'b1, ARM_WAIT_MAX);
    reg_write(MEAS_BLK, head + 32'hFFFF_0000, 1'b0, REG_WRITE_WAIT_MAX);
    reg_write(MEAS_CMD, MEAS_ARM, 1'b1, ARM_WAIT_MAX);
    reg_write(MEAS_CMD, 32'd2, 1'b1, REG_WRITE_WAIT_MAX);
    reg_read(MEAS_CMD, word, 1'b0, REG_READ_WAIT_MAX);
    expect_eq("MEAS_CMD reads zero", word, 0);
    reg_read(14'h0010, word, 1'b1, REG_READ_WAIT_MAX);
    reg_read(14'h0FFC, word, 1'b1, REG_READ_WAIT_MAX);
    reg_read(rec_ofs(NUM_CHANNELS, 0), word, 1'b1, REC_WAIT_MAX);
    reg_read(14'h2000, word, 1'b1, REG_READ_WAIT_MAX);
    reg_write(MEAS_STATUS, '1, 1'b0, REG_WRITE_WAIT_MAX);
    reg_write(rec_ofs(0, 1), '1, 1'b0, REG_WRITE_WAIT_MAX);
    reg_read(MEAS_STATUS, word, 1'b0, STATUS_WAIT_MAX);
    expect_eq("status after reset and refusals", word, 0);
    expect_eq("GEN unchanged by refusals", word[31:24], 0);
    end_case("meas_refusals");
  endtask

  task automatic case_no_channel();
    int events;
    logic [31:0] word;
    begin_case();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) set_channel(ch, 1'b0, 1'b0, '0);
    // the index crosses bit 16 of the head
    set_head(32'h0001_FFFB);
    events = ev_count;
    arm(head + 8, 3'd5, 0, 0);
    check_status(1'b1, STATUS_WAIT_MAX);
    wait_cycles(4);
    expect_eq("one event for an ARM without channels", ev_count - events, 1);
    learn_records();
    end_case("meas_no_channel");

    // an ARM while the scan of the previous ARM runs is refused
    begin_case();
    events = ev_count;
    arm(head + 9, 3'd1, 0, 0);
    reg_write(MEAS_CMD, MEAS_ARM, 1'b1, ARM_WAIT_MAX);
    expect_eq("ARM refused during the scan", dut.scan_busy, 1);
    check_status(1'b1, STATUS_WAIT_MAX);
    reg_read(MEAS_BLK, word, 1'b0, REG_READ_WAIT_MAX);
    expect_eq("MEAS_BLK unchanged", word, meas_blk);
    wait_cycles(SCAN_MAX);
    reg_write(MEAS_CMD, MEAS_ARM, 1'b0, ARM_WAIT_MAX);
    gen++;
    check_status(1'b1, STATUS_WAIT_MAX);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);
    expect_eq("one event per accepted ARM", ev_count - events, 2);
    end_case("meas_arm_in_scan");
  endtask

  task automatic case_records();
    int events;
    rec_t r;
    logic [31:0] word;
    int late;
    int stopped_early;
    int stopped_late;
    int overrun_ch;
    logic [NUM_CHANNELS-1:0] latched;
    begin_case();
    learn_records();

    // channel 1 and 2 start late, 3 stops before the scan reaches it, the
    // rest are latched by the engine or stop later
    late          = 1;
    stopped_early = NUM_CHANNELS - 2;
    stopped_late  = 4;
    overrun_ch    = NUM_CHANNELS - 1;
    meas_blk      = head + 40;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      logic [POS_W-1:0] pos;
      pos = POS_W'(head - 32'(ch));
      if (ch == 1) pos = POS_W'(meas_blk - 3);
      if (ch == 2) pos = POS_W'(meas_blk + 100);
      if (ch == 5) pos = POS_W'(meas_blk - 4);
      set_channel(ch, (ch != 6), 1'b0, pos);
    end
    events = ev_count;
    arm(meas_blk, 3'd6, NUM_CHANNELS - 1, 2);
    set_channel(stopped_early, 1'b0, 1'b0, '0);
    check_status(1'b0, STATUS_WAIT_MAX);
    expected[1] = missed_record(MISS_START);
    expected[2] = missed_record(MISS_START);
    expected[stopped_early] = missed_record(MISS_DISABLE);
    written_cnt++;

    // record reads right after the ARM wait for the scan
    check_record(1);
    check_record(6);
    check_record(stopped_early);
    expect_eq("pending of a START channel", dut.pending_q[1], 0);
    expect_eq("pending of a channel not armed", dut.pending_q[6], 0);
    expect_eq("pending of a latched channel", dut.pending_q[0], 1);

    // a disable and an overrun halt after the scan
    set_channel(stopped_late, 1'b0, 1'b0, '0);
    set_channel(overrun_ch, 1'b0, 1'b1, '0);
    wait_cycles(3);
    expected[stopped_late] = missed_record(MISS_DISABLE);
    expected[overrun_ch]   = missed_record(MISS_OVERRUN);
    written_cnt += 2;
    check_record(stopped_late);
    check_record(overrun_ch);

    // a channel enabled after the ARM is not armed
    set_channel(6, 1'b1, 1'b0, '0);
    expect_eq("pending of a channel enabled later", dut.pending_q[6], 0);

    // the engine latches the others
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      latched[ch] = !(ch inside {1, 2, 6, stopped_early, stopped_late, overrun_ch});
    end
    latch_records(latched);
    wait_cycles(3);
    check_status(1'b1, STATUS_WAIT_MAX);
    expect_eq("one event per measurement", ev_count - events, 1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);

    // a later disable keeps the record
    set_channel(0, 1'b0, 1'b0, '0);
    wait_cycles(3);
    check_record(0);
    check_status(1'b1, STATUS_WAIT_MAX);
    end_case("meas_records");

    // the next ARM clears VALID and keeps every other bit
    begin_case();
    reg_write(MEAS_BLK, meas_blk + 100, 1'b0, REG_WRITE_WAIT_MAX);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) set_channel(ch, 1'b0, 1'b0, '0);
    set_channel(7, 1'b1, 1'b0, POS_W'(head));
    set_head(head + 60);
    arm(meas_blk + 100, 3'd0, 1, 0);
    check_status(1'b0, STATUS_WAIT_MAX);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);
    reg_write(MEAS_BLK, meas_blk, 1'b1, REG_WRITE_WAIT_MAX);
    reg_write(MEAS_SAMPLE, 32'd3, 1'b1, REG_WRITE_WAIT_MAX);
    reg_write(MEAS_CMD, MEAS_ARM, 1'b1, ARM_WAIT_MAX);
    engine_record(7, r);
    expected[7] = r;
    written_cnt++;
    wait_cycles(3);
    check_status(1'b1, STATUS_WAIT_MAX);
    check_record(7);
    reg_read(MEAS_BLK, word, 1'b0, REG_READ_WAIT_MAX);
    expect_eq("MEAS_BLK of the measurement", word, meas_blk);
    end_case("meas_rearm_keeps_bits");
  endtask

  // every channel stops in the same cycle after the scan
  task automatic case_burst();
    int events;
    begin_case();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) set_channel(ch, 1'b1, 1'b0, POS_W'(head));
    set_head(head + 70);
    events = ev_count;
    arm(head + 20, 3'd2, NUM_CHANNELS, 0);
    check_status(1'b0, STATUS_WAIT_MAX);
    wait_cycles(NUM_CHANNELS + 4);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      set_channel(ch, 1'b0, ch[0], '0);
      expected[ch] = missed_record(ch[0] ? MISS_OVERRUN : MISS_DISABLE);
    end
    written_cnt = NUM_CHANNELS;
    wait_cycles(NUM_CHANNELS + 4);
    check_status(1'b1, STATUS_WAIT_MAX);
    expect_eq("one event", ev_count - events, 1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);
    end_case("meas_missed_burst");
  endtask

  // Records are read while the scan runs, the last rows first, so every read
  // meets a row the scan has not reached. The last channel starts late.
  task automatic case_read_during_scan();
    int late;
    int events;
    int reads_in_scan;
    begin_case();
    late = NUM_CHANNELS - 1;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      set_channel(ch, 1'b1, 1'b0, POS_W'(head));
    end
    set_channel(late, 1'b1, 1'b0, POS_W'(head + 500));
    set_head(head + 70);
    events   = ev_count;
    scan_max = 0;
    arm(head + 20, 3'd4, NUM_CHANNELS, 1);
    expected[late] = missed_record(MISS_START);

    reads_in_scan  = 0;
    for (int ch = NUM_CHANNELS - 1; ch >= 0; ch--) begin
      if (dut.scan_run_q && (ch / 2 >= int'(dut.scan_pair_q))) reads_in_scan++;
      check_record(ch);
    end
    expect_eq("record reads ahead of the scan", reads_in_scan > 0, 1);
    expect_eq("scan length within the yield limit", scan_max <= SCAN_MAX, 1);
    check_status(1'b0, STATUS_WAIT_MAX);

    // the rest stop, and their missed records complete the measurement
    for (int ch = 0; ch < late; ch++) begin
      set_channel(ch, 1'b0, 1'b0, '0);
      expected[ch] = missed_record(MISS_DISABLE);
    end
    written_cnt = NUM_CHANNELS;
    wait_cycles(NUM_CHANNELS + 4);
    check_status(1'b1, STATUS_WAIT_MAX);
    expect_eq("one event", ev_count - events, 1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);
    end_case("meas_read_during_scan");
  endtask

  // Every armed channel starts late, so the ARM completes the measurement,
  // and an ARM right after it is refused while the scan stores the records.
  task automatic case_all_start();
    int events;
    begin_case();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      set_channel(ch, (ch < 3) || (ch == NUM_CHANNELS - 1), 1'b0, POS_W'(head + 500));
    end
    events = ev_count;
    arm(head + 10, 3'd7, 4, 4);
    reg_write(MEAS_CMD, MEAS_ARM, 1'b1, ARM_WAIT_MAX);
    expect_eq("ARM refused during the scan", dut.scan_busy, 1);
    check_status(1'b1, STATUS_WAIT_MAX);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if ((ch < 3) || (ch == NUM_CHANNELS - 1)) expected[ch] = missed_record(MISS_START);
    end
    for (int ch = NUM_CHANNELS - 1; ch >= 0; ch--) check_record(ch);
    expect_eq("one event", ev_count - events, 1);
    end_case("meas_all_start");
  endtask

  // An index 2056 blocks or more ahead of the head cannot have a START record,
  // even where the 13-bit positions would compare as ahead of it.
  task automatic case_far();
    int events;
    logic [POS_W-1:0] alias_pos;
    begin_case();
    set_head(32'h0042_FFF0);
    meas_blk  = head + 32'd5000;
    alias_pos = POS_W'(meas_blk - 4 + 10);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) set_channel(ch, ch < 2, 1'b0, alias_pos);
    events = ev_count;
    arm(meas_blk, 3'd3, 2, 0);
    check_status(1'b0, STATUS_WAIT_MAX);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);
    set_channel(0, 1'b0, 1'b0, '0);
    set_channel(1, 1'b0, 1'b1, '0);
    expected[0] = missed_record(MISS_DISABLE);
    expected[1] = missed_record(MISS_OVERRUN);
    written_cnt = 2;
    wait_cycles(SCAN_MAX + 4);
    check_status(1'b1, STATUS_WAIT_MAX);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);
    expect_eq("one event", ev_count - events, 1);
    end_case("meas_far");
  endtask

  // Positions around the start limit, with the lower 11 bits of MEAS_BLK - 4
  // near their wrap and the upper two bits at 0 and at 3.
  task automatic case_start_edges();
    int          offsets  [7] = '{0, 1, 2, 2047, 2048, 4095, 8191};
    logic        late_want[7] = '{1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0};
    logic [31:0] bases    [2] = '{32'h0123_0802, 32'h0123_2002};
    begin_case();
    foreach (bases[i]) begin
      meas_blk = bases[i];
      set_head(meas_blk - 20);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) set_channel(ch, 1'b0, 1'b0, '0);
      foreach (offsets[k]) set_channel(k, 1'b1, 1'b0, POS_W'(meas_blk - 4 + offsets[k]));
      arm(meas_blk, 3'(i), 7, 3);
      foreach (offsets[k]) if (late_want[k]) expected[k] = missed_record(MISS_START);
      check_status(1'b0, STATUS_WAIT_MAX);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);
      foreach (offsets[k]) begin
        if (!late_want[k]) begin
          set_channel(k, 1'b0, 1'b0, '0);
          expected[k] = missed_record(MISS_DISABLE);
        end
      end
      written_cnt = 7;
      wait_cycles(8);
      check_status(1'b1, STATUS_WAIT_MAX);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);
    end
    end_case("meas_start_edges");
  endtask

  // Cycle of the last engine record. A record read meets a write when the
  // cycle in which it may take the read ports writes its row, and the RAM sees
  // the meeting only if the read is made in that cycle all the same.
  int last_rec_cycle;
  int turn_meetings;
  int scan_meetings;
  int ram_meetings;

  always @(negedge clk) begin
    #0.5;
    if (meas.rec_valid) last_rec_cycle = cycle;
  end

  always @(posedge clk) begin
    if (rst_n && dut.host_turn && dut.wr_en[dut.req_half]
        && (dut.wr_addr[dut.req_half] == dut.req_pair)) begin
      turn_meetings++;
      if (dut.s1_valid_q) scan_meetings++;
    end
    if (rst_n && dut.host_read && dut.wr_en[dut.req_half]
        && (dut.wr_addr[dut.req_half] == dut.req_pair))
      ram_meetings++;
  end

  function automatic logic [31:0] rec_word(input rec_t r, input int word);
    if (word == 0) return {16'd0, r.gen, 4'd0, r.reason, r.missed, r.valid};
    return r.words[word];
  endfunction

  // A record read takes the RAM in the cycle after its request. A record
  // written to its row in that cycle moves the read one cycle later, so the
  // read returns the new record, as it does for a write in the request cycle.
  // A write in the cycle after that is not seen. Engine records are written
  // in the cycle they arrive, and missed records one cycle after the channel
  // becomes INACTIVE.
  task automatic case_read_meets_write();
    int met;
    int met_engine;
    begin_case();
    met            = 0;
    met_engine     = 0;
    turn_meetings  = 0;
    scan_meetings  = 0;
    ram_meetings   = 0;
    last_rec_cycle = -1;
    for (int kind = 0; kind < 2; kind++) begin
      int order[NUM_CHANNELS];
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        order[ch] = ch;
        set_channel(ch, 1'b1, 1'b0, POS_W'(head));
      end
      order.shuffle();
      set_head(head + 70);
      arm(head + 20, 3'($urandom_range(7)), NUM_CHANNELS, 0);
      wait_cycles(SCAN_MAX + 4);

      foreach (order[k]) begin
        int          ch;
        int          word;
        int          offset;
        int          write_delay;
        int          read_delay;
        bit          overrun;
        logic [31:0] value;
        rec_t        old_rec;
        rec_t        new_rec;
        ch          = order[k];
        word        = $urandom_range(7);
        offset      = (k < 2 || $urandom_range(1) == 0) ? 1 : 2 * $urandom_range(1);
        write_delay = (offset == 2) ? 1 : 0;
        read_delay  = (offset == 0) ? 1 : 0;
        overrun     = $urandom_range(1);
        old_rec     = expected[ch];
        fork
          begin
            wait_cycles(write_delay);
            if (kind == 0) begin
              engine_record(ch, new_rec);
            end else begin
              @(negedge clk);
              set_channel(ch, 1'b0, overrun, '0);
              new_rec = missed_record(overrun ? MISS_OVERRUN : MISS_DISABLE);
            end
          end
          begin
            wait_cycles(read_delay);
            reg_read(rec_ofs(ch, word), value, 1'b0, REC_WAIT_MAX);
          end
        join
        expected[ch] = new_rec;
        written_cnt++;

        if (kind == 0 && last_rec_cycle - access_first != offset) begin
          fail($sformatf("ch %0d record not at request + %0d", ch, offset));
        end
        if (offset == 1) begin
          met++;
          if (kind == 0) met_engine++;
        end
        expect_eq($sformatf("ch %0d word %0d, write at request + %0d", ch, word, offset), value,
                  rec_word((offset <= 1) ? new_rec : old_rec, word));
      end
      wait_cycles(4);
      check_status(1'b1, STATUS_WAIT_MAX);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);
    end
    $display("   record reads meeting a record write: %0d (%0d engine records), %0d seen", met,
             met_engine, turn_meetings);
    expect_eq("meetings seen", turn_meetings, met);
    expect_eq("engine and missed records both met", (met_engine > 0) && (met > met_engine), 1);
    expect_eq("record reads made in the cycle of a write of their row", ram_meetings, 0);
    end_case("meas_read_meets_write");
  endtask

  // Record reads during the scan, each aimed at the row that the scan writes
  // in the first cycle in which the read may take the read ports. Channels
  // are active or start late, so every row reads the same before and after
  // the scan writes it. A read that follows a yield waits longest. In some
  // rounds the channel of a read that meets the last scan write stops in that
  // cycle, so its missed record is due while the read is moved, and the read
  // may move only once.
  localparam int SCAN_ROUNDS = 24;

  task automatic case_read_meets_scan();
    int longest;
    int last_stops;
    begin_case();
    turn_meetings = 0;
    scan_meetings = 0;
    ram_meetings  = 0;
    longest       = 0;
    last_stops    = 0;
    for (int round = 0; round < SCAN_ROUNDS; round++) begin
      bit late[NUM_CHANNELS];
      int starts;
      bit stop_last;
      bit aim_last;
      int stops_before;
      // Whether a read meets the last scan write depends on the phase of the
      // reads against the scan, so every fourth round aims its first read
      // there, at a channel of the last pair that is not late.
      aim_last  = (round % 4 == 3);
      starts    = 0;
      stop_last = $urandom_range(1) || aim_last;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        late[ch] = ($urandom_range(3) == 0) && !(aim_last && ch >= NUM_CHANNELS - 2);
        starts += late[ch];
        set_channel(ch, 1'b1, 1'b0, POS_W'(head + (late[ch] ? 500 : 0)));
      end
      set_head(head + 70);
      arm(head + 20, 3'($urandom_range(7)), NUM_CHANNELS, starts);
      foreach (late[ch]) if (late[ch]) expected[ch] = missed_record(MISS_START);
      if (aim_last) wait_scan_pair(NUM_CHANNELS / 2 - 2);
      else wait_cycles($urandom_range(NUM_CHANNELS / 2));
      stops_before = last_stops;

      while (dut.scan_run_q) begin
        int          pair;
        int          ch;
        int          word;
        int          cycles;
        logic        err;
        logic [31:0] value;
        rec_t        want;
        @(negedge clk);
        pair = int'(dut.scan_pair_q) + ((dut.yield_q > 1) ? int'(dut.yield_q) - 1 : 0);
        if (pair > NUM_CHANNELS / 2 - 1) pair = NUM_CHANNELS / 2 - 1;
        ch   = 2 * pair + $urandom_range(1);
        word = $urandom_range(7);
        want = expected[ch];
        fork
          access_now(1'b0, rec_ofs(ch, word), '0, value, err, cycles);
          if (stop_last && !late[ch]) begin
            do @(negedge clk); while (!dut.host_turn && !regs.done);
            if (dut.host_turn && dut.s1_valid_q && !dut.scan_run_q
                && (int'(dut.s1_pair_q) == pair)) begin
              set_channel(ch, 1'b0, 1'b0, '0);
              expected[ch] = missed_record(MISS_DISABLE);
              last_stops++;
            end
          end
        join
        expect_eq($sformatf("error of read of ch %0d word %0d", ch, word), err, 0);
        expect_eq($sformatf("ch %0d word %0d in the scan", ch, word), value, rec_word(want, word));
        if (cycles > REC_WAIT_MAX) begin
          fail($sformatf("read of ch %0d in the scan took %0d wait states", ch, cycles));
        end
        if (cycles > longest) longest = cycles;
      end
      if (aim_last && last_stops == stops_before) begin
        fail($sformatf("round %0d first read did not meet the last scan write", round));
      end
      wait_cycles(SCAN_MAX + 4);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) set_channel(ch, 1'b0, 1'b0, '0);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (!late[ch]) expected[ch] = missed_record(MISS_DISABLE);
      end
      written_cnt = NUM_CHANNELS;
      wait_cycles(NUM_CHANNELS + 4);
      check_status(1'b1, STATUS_WAIT_MAX);
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);
    $display("   record reads meeting a scan write: %0d (%0d stops at the last), longest wait %0d",
             scan_meetings, last_stops, longest);
    expect_eq("scan writes met", scan_meetings > 0, 1);
    expect_eq("stops at the last scan write", last_stops > 0, 1);
    expect_eq("record reads made in the cycle of a write of their row", ram_meetings, 0);
    end_case("meas_read_meets_scan");
  endtask

  // ===========================================================================
  // Around the scan's last write
  // ===========================================================================
  // Cycles of the scan's last write and of each missed record write, sampled
  // late in the cycle, after the testbench has driven its inputs.
  localparam int PAIRS = NUM_CHANNELS / 2;

  int last_scan_cycle;
  int missed_write_cycle[NUM_CHANNELS];

  always @(negedge clk) begin
    #0.8;
    if (rst_n && dut.s1_valid_q && !dut.scan_run_q) last_scan_cycle = cycle;
    for (int h = 0; h < 2; h++) begin
      if (rst_n && dut.wr_en[h] && !dut.s1_valid_q && dut.wr_data[h].valid
          && dut.wr_data[h].missed) begin
        missed_write_cycle[2*int'(dut.wr_addr[h])+h] = cycle;
      end
    end
  end

  // waits for the falling edge in the cycle ahead of the scan step of a pair
  task automatic wait_scan_pair(input int pair);
    do @(negedge clk); while (dut.scan_busy && !(dut.scan_run_q && int'(dut.scan_pair_q) == pair));
    if (!dut.scan_run_q) fail($sformatf("scan ended before pair %0d", pair));
  endtask

  // Channels whose rows the scan has read stop in the cycles around its last
  // write. The write port stays shut in the cycle after that write, so each
  // missed record is written in the cycle after its channel becomes INACTIVE,
  // but not before the second cycle after the scan's last write, and one row
  // at a time, lowest channel first. Where the stop comes before the scan
  // reads the last pair, the last channel stops too, and the scan's last
  // write stores its missed record. The count of records is read after them.
  task automatic case_stop_at_scan_end();
    int checked;
    begin_case();
    checked = 0;
    for (int round = 0; round < 6; round++) begin
      int offset;
      int stops;
      int stop_cycle;
      bit last_stops;
      offset     = (round < 5) ? round : 2;
      stops      = (round < 5) ? 1 : 3;
      last_stops = (offset <= 1);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        set_channel(ch, 1'b1, 1'b0, POS_W'(head));
        missed_write_cycle[ch] = -1;
      end
      set_head(head + 70);
      last_scan_cycle = -1;
      arm(head + 20, 3'($urandom_range(7)), NUM_CHANNELS, 0);

      // offset 2 stops the channels in the cycle of the scan's last write
      wait_scan_pair(PAIRS - 2);
      wait_cycles(offset);
      stop_cycle = cycle;
      for (int ch = 0; ch < stops; ch++) begin
        set_channel(ch, 1'b0, 1'b0, '0);
        expected[ch] = missed_record(MISS_DISABLE);
      end
      if (last_stops) begin
        set_channel(NUM_CHANNELS - 1, 1'b0, 1'b1, '0);
        expected[NUM_CHANNELS-1] = missed_record(MISS_OVERRUN);
      end
      wait_cycles(stops + 4);
      if (last_scan_cycle < 0) fail("no scan write seen");
      expect_eq($sformatf("round %0d scan's last write, cycles after the stop", round),
                last_scan_cycle - stop_cycle, 2 - offset);
      for (int ch = 0; ch < stops; ch++) begin
        int due;
        due = (stop_cycle + 1 > last_scan_cycle + 2) ? stop_cycle + 1 : last_scan_cycle + 2;
        expect_eq($sformatf("round %0d ch %0d missed record, cycles after INACTIVE", round, ch),
                  missed_write_cycle[ch] - stop_cycle, due + ch - stop_cycle);
        checked++;
      end
      if (last_stops) begin
        expect_eq($sformatf("round %0d last channel's missed record not left to the port", round),
                  missed_write_cycle[NUM_CHANNELS-1], -1);
      end
      written_cnt = stops + int'(last_stops);
      check_status(1'b0, STATUS_WAIT_MAX);
      check_record(NUM_CHANNELS - 1);

      for (int ch = stops; ch < NUM_CHANNELS - int'(last_stops); ch++) begin
        set_channel(ch, 1'b0, 1'b0, '0);
        expected[ch] = missed_record(MISS_DISABLE);
      end
      written_cnt = NUM_CHANNELS;
      wait_cycles(NUM_CHANNELS + 4);
      check_status(1'b1, STATUS_WAIT_MAX);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);
    end
    $display("   missed records of channels stopping at the scan's end: %0d checked", checked);
    end_case("meas_stop_at_scan_end");
  endtask

  // Engine records in the cycle after the scan's last write, each met by a
  // record read of its row. In the first rounds the read takes its turn with
  // the record. In the later ones the read is moved by the scan's last write
  // first, so the record meets a read that has been moved once already. That
  // read is made all the same, and returns the engine record.
  int   after_scan_meetings;
  int   second_moves;
  logic after_scan_q;
  logic moved_q;

  always @(posedge clk) begin
    if (rst_n && after_scan_q && dut.host_turn && meas.rec_valid && (meas.rec_ch[$clog2(
            NUM_CHANNELS
        )-1:0] == dut.req_row)) begin
      after_scan_meetings++;
      if (moved_q) second_moves++;
    end
    after_scan_q <= rst_n && dut.s1_valid_q && !dut.scan_run_q;
    moved_q      <= rst_n && dut.host_turn && !dut.host_read;
  end

  localparam int AFTER_SCAN_ROUNDS = 4;

  task automatic case_record_after_scan();
    begin_case();
    after_scan_meetings = 0;
    second_moves        = 0;
    for (int round = 0; round < 2 * AFTER_SCAN_ROUNDS; round++) begin
      bit          moved_first;
      int          ch;
      int          word;
      logic [31:0] value;
      logic        err;
      int          cycles;
      rec_t        new_rec;
      moved_first = (round >= AFTER_SCAN_ROUNDS);
      ch = moved_first ? 2 * (PAIRS - 1) + $urandom_range(1) : $urandom_range(NUM_CHANNELS - 1);
      word = $urandom_range(7);
      for (int c = 0; c < NUM_CHANNELS; c++) set_channel(c, 1'b1, 1'b0, POS_W'(head));
      set_head(head + 70);
      arm(head + 20, 3'($urandom_range(7)), NUM_CHANNELS, 0);

      // the record arrives two cycles after this falling edge, in the cycle
      // after the scan's last write
      wait_scan_pair(PAIRS - 1);
      fork
        engine_record(ch, new_rec);
        begin
          if (!moved_first) @(negedge clk);
          access_now(1'b0, rec_ofs(ch, word), '0, value, err, cycles);
        end
      join
      expected[ch] = new_rec;
      written_cnt++;
      expect_eq($sformatf("round %0d error of read of ch %0d", round, ch), err, 0);
      expect_eq($sformatf("round %0d ch %0d word %0d", round, ch, word), value, rec_word(
                new_rec, word));
      if (cycles > REC_WAIT_MAX) begin
        fail($sformatf("round %0d read of ch %0d took %0d wait states", round, ch, cycles));
      end

      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (c == ch) continue;
        set_channel(c, 1'b0, 1'b0, '0);
        expected[c] = missed_record(MISS_DISABLE);
      end
      written_cnt = NUM_CHANNELS;
      wait_cycles(NUM_CHANNELS + 4);
      check_status(1'b1, STATUS_WAIT_MAX);
      for (int c = 0; c < NUM_CHANNELS; c++) check_record(c);
    end
    $display("   engine records after the scan's last write met by a read: %0d (%0d moved twice)",
             after_scan_meetings, second_moves);
    expect_eq("reads meeting an engine record after the scan", after_scan_meetings,
              2 * AFTER_SCAN_ROUNDS);
    expect_eq("reads moved by the scan and then by the record", second_moves, AFTER_SCAN_ROUNDS);
    end_case("meas_record_after_scan");
  endtask

  // ===========================================================================
  // Engine records during the scan
  // ===========================================================================
  // Records arrive at the engine's highest rate, one in two cycles, from the
  // first cycle their code part allows until after the scan's last write,
  // aimed behind, at and ahead of the scan. A record that arrives while the
  // scan is busy is written in the next cycle. Record reads of the row of the
  // next record run throughout. A read made in cycle r returns the record when
  // it arrived before r, or in r and was written there, and otherwise the row
  // as the scan leaves it.
  localparam int IN_SCAN_ROUNDS = 16;
  localparam int PHASES = 3;
  localparam int PLACES = 4;

  // where a record arrives: the scan waiting with its write stage empty,
  // stepping, or writing its last pair
  localparam int PHASE_WAIT = 0;
  localparam int PHASE_STEP = 1;
  localparam int PHASE_LAST = 2;

  // the record's pair against the scan
  localparam int PLACE_BEHIND = 0;
  localparam int PLACE_WRITE = 1;
  localparam int PLACE_READ = 2;
  localparam int PLACE_AHEAD = 3;

  int   arrive_cycle    [NUM_CHANNELS];
  bit   arrive_held     [NUM_CHANNELS];
  int   place_count     [      PHASES] [PLACES];
  int   host_read_cycle;
  int   scan_records;
  bit   in_scan_late    [NUM_CHANNELS];
  bit   in_scan_used    [NUM_CHANNELS];
  rec_t in_scan_new     [NUM_CHANNELS];
  rec_t in_scan_old     [NUM_CHANNELS];
  int   next_record_ch;
  int   read_target_ch;
  int   in_scan_gen;

  always @(negedge clk) begin
    #0.8;
    if (rst_n && dut.host_read) host_read_cycle = cycle;
    if (rst_n && meas.rec_valid && (int'(meas.rec_ch) < NUM_CHANNELS)) begin
      int ch;
      int pair;
      int phase;
      int place;
      ch               = int'(meas.rec_ch);
      pair             = ch / 2;
      arrive_cycle[ch] = cycle;
      arrive_held[ch]  = dut.scan_busy;
      if (dut.scan_busy) begin
        scan_records++;
        phase = dut.scan_run_q ? (dut.s1_valid_q ? PHASE_STEP : PHASE_WAIT) : PHASE_LAST;
        if (dut.s1_valid_q && (pair == int'(dut.s1_pair_q))) place = PLACE_WRITE;
        else if (dut.scan_run_q && (pair == int'(dut.scan_pair_q))) place = PLACE_READ;
        else if (dut.scan_run_q && (pair > int'(dut.scan_pair_q))) place = PLACE_AHEAD;
        else place = PLACE_BEHIND;
        place_count[phase][place]++;
      end
    end
  end

  // an unrecorded channel that has no START record, in the pair nearest the
  // target
  function automatic int pick_channel(input int target);
    int first_half;
    first_half = $urandom_range(1);
    for (int distance = 0; distance < PAIRS; distance++) begin
      for (int side = 0; side < 2; side++) begin
        int pair;
        pair = side ? target - distance : target + distance;
        if (pair < 0 || pair >= PAIRS) continue;
        for (int k = 0; k < 2; k++) begin
          int ch;
          ch = 2 * pair + (k ^ first_half);
          if (!in_scan_used[ch] && !in_scan_late[ch]) return ch;
        end
      end
    end
    return -1;
  endfunction

  // code part in one cycle and the record in the next, then a new channel
  // chosen against the scan as it stands
  task automatic send_records_in_scan();
    int tail;
    do begin
      @(negedge clk);
      #0.5;
    end while (!dut.arm_accept);
    wait_cycles($urandom_range(1));
    tail = 2 + $urandom_range(2);
    while (tail > 0) begin
      int   target;
      int   ch;
      rec_t r;
      @(negedge clk);
      meas.rec_valid = 1'b0;
      if (!dut.scan_busy) tail--;
      target = dut.scan_run_q ? int'(dut.scan_pair_q) + $urandom_range(6) - 3 :
          $urandom_range(PAIRS - 1);
      if (dut.scan_run_q && (int'(dut.scan_pair_q) >= PAIRS - 2)) target = PAIRS - 1;
      ch = pick_channel(target);
      if (ch < 0) break;
      // now and then the channel that a record read is waiting for
      if (read_target_ch >= 0 && !in_scan_used[read_target_ch] && ($urandom_range(1) == 0)) begin
        ch = read_target_ch;
      end
      in_scan_used[ch] = 1'b1;
      next_record_ch = ch;
      meas.code_valid = 1'b1;
      meas.code_ch = CH_W'(ch);
      @(negedge clk);
      record_fields(ch, in_scan_gen, r);
      in_scan_new[ch] = r;
      // now and then a cycle more before the next code part
      if ($urandom_range(3) == 0) begin
        @(negedge clk);
        meas.rec_valid = 1'b0;
      end
    end
    @(negedge clk);
    meas.rec_valid  = 1'b0;
    meas.code_valid = 1'b0;
  endtask

  task automatic case_record_in_scan();
    int                   reads;
    int                   read_meetings;
    int                   held_at_read;
    int                   longest;
    logic [BLK_IDX_W-1:0] head_before;
    begin_case();
    head_before = head;
    foreach (place_count[phase, place]) place_count[phase][place] = 0;
    reads         = 0;
    read_meetings = 0;
    held_at_read  = 0;
    longest       = 0;
    for (int round = 0; round < IN_SCAN_ROUNDS; round++) begin
      int starts;
      int records;
      int events;
      int scan_bound;
      bit records_done;
      starts = 0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        in_scan_late[ch] = ($urandom_range(4) == 0);
        in_scan_used[ch] = 1'b0;
        arrive_cycle[ch] = -1;
        starts += int'(in_scan_late[ch]);
        set_channel(ch, 1'b1, 1'b0, POS_W'(head + (in_scan_late[ch] ? 500 : 0)));
      end
      set_head(head + 70);
      events         = ev_count;
      scan_max       = 0;
      scan_records   = 0;
      next_record_ch = -1;
      read_target_ch = -1;
      records_done   = 1'b0;
      meas_blk       = head + 20;
      in_scan_gen    = gen + 1;

      fork
        begin
          send_records_in_scan();
          records_done = 1'b1;
        end
        begin
          arm(meas_blk, 3'($urandom_range(7)), NUM_CHANNELS, starts);
          foreach (in_scan_late[ch]) if (in_scan_late[ch]) expected[ch] = missed_record(MISS_START);
          in_scan_old = expected;
          while (!records_done) begin
            int          ch;
            int          word;
            int          cycles;
            int          arrived;
            logic        err;
            logic [31:0] value;
            rec_t        want;
            ch = (next_record_ch >= 0) ? next_record_ch : $urandom_range(NUM_CHANNELS - 1);
            if ($urandom_range(1) == 0) begin
              ch = pick_channel($urandom_range(PAIRS - 1));
              if (ch < 0) ch = $urandom_range(NUM_CHANNELS - 1);
              read_target_ch = ch;
            end
            word = $urandom_range(7);
            wait_cycles($urandom_range(1));
            access (1'b0, rec_ofs(ch, word), '0, value, err, cycles);
            arrived = arrive_cycle[ch];
            want    = in_scan_old[ch];
            if (arrived >= 0 && (arrived < host_read_cycle
                                 || (arrived == host_read_cycle && !arrive_held[ch]))) begin
              want = in_scan_new[ch];
            end
            if (arrived >= 0 && arrived >= host_read_cycle - 1 && arrived <= host_read_cycle) begin
              read_meetings++;
              if (arrived == host_read_cycle && arrive_held[ch]) held_at_read++;
            end
            expect_eq($sformatf("round %0d error of read of ch %0d", round, ch), err, 0);
            expect_eq($sformatf(
                      "round %0d ch %0d word %0d, record at %0d, read at %0d",
                      round,
                      ch,
                      word,
                      arrived,
                      host_read_cycle
                      ), value, rec_word(want, word));
            if (cycles > REC_WAIT_MAX) begin
              fail($sformatf("round %0d read of ch %0d took %0d wait states", round, ch, cycles));
            end
            if (cycles > longest) longest = cycles;
            reads++;
          end
        end
      join

      records = 0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (in_scan_used[ch]) begin
          expected[ch] = in_scan_new[ch];
          records++;
        end
      end
      written_cnt = starts + records;
      wait_cycles(SCAN_MAX + 4);
      check_status(written_cnt == NUM_CHANNELS, STATUS_WAIT_MAX);
      scan_bound = PAIRS + 2 * scan_records + (PAIRS + 2 * scan_records + 6) / 7 + 1;
      if (scan_max > scan_bound) begin
        fail($sformatf(
             "round %0d scan of %0d cycles with %0d records, bound %0d",
             round,
             scan_max,
             scan_records,
             scan_bound
             ));
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);

      // the rest stop, and their missed records complete the measurement
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (in_scan_used[ch] || in_scan_late[ch]) continue;
        set_channel(ch, 1'b0, 1'b0, '0);
        expected[ch] = missed_record(MISS_DISABLE);
      end
      written_cnt = NUM_CHANNELS;
      wait_cycles(NUM_CHANNELS + 4);
      check_status(1'b1, STATUS_WAIT_MAX);
      expect_eq($sformatf("round %0d one event", round), ev_count - events, 1);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);
    end

    $display("   records in the scan (phase wait, step, last x behind, write, read, ahead):");
    for (int phase = 0; phase < PHASES; phase++) begin
      $display("     %0d %0d %0d %0d", place_count[phase][PLACE_BEHIND],
               place_count[phase][PLACE_WRITE], place_count[phase][PLACE_READ],
               place_count[phase][PLACE_AHEAD]);
    end
    $display(
        "   record reads: %0d, meeting a record: %0d (%0d held in the read cycle), longest %0d",
        reads, read_meetings, held_at_read, longest);
    for (int place = 0; place < PLACES; place++) begin
      expect_eq($sformatf("records at place %0d while the scan steps", place),
                place_count[PHASE_STEP][place] > 0, 1);
    end
    expect_eq("records behind the scan's last write", place_count[PHASE_LAST][PLACE_BEHIND] > 0, 1);
    expect_eq("records at the scan's last write", place_count[PHASE_LAST][PLACE_WRITE] > 0, 1);
    expect_eq("records while the scan waits",
              place_count[PHASE_WAIT][PLACE_READ] + place_count[PHASE_WAIT][PLACE_AHEAD] > 0, 1);
    expect_eq("record reads meeting a record", read_meetings > 0, 1);

    // The later cases stop channels with their positions at zero, and their
    // START choices hold only for the head that they were written for.
    set_head(head_before);
    end_case("meas_record_in_scan");
  endtask

  // ===========================================================================
  // Record count across missed records
  // ===========================================================================
  // Status reads run back to back while records are written. A read counts
  // every record written before the cycle of its request and none written in
  // or after the cycle of its answer. The write cycles are those of section
  // 13.1: an engine record in the cycle it arrives, a missed record in the
  // cycle after INACTIVE unless an engine record or a lower channel takes the
  // port there.
  localparam int COUNT_ROUNDS = 3;
  localparam int COUNT_RECORDS = 5;

  task automatic case_count_across_missed();
    int reads;
    begin_case();
    reads = 0;
    for (int round = 0; round < COUNT_ROUNDS; round++) begin
      int   due         [COUNT_RECORDS];
      int   read_first  [            $];
      int   read_answer [            $];
      int   read_count  [            $];
      bit   events_done;
      rec_t r;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        set_channel(ch, 1'b1, 1'b0, POS_W'(head));
        missed_write_cycle[ch] = -1;
      end
      set_head(head + 70);
      arm(head + 20, 3'($urandom_range(7)), NUM_CHANNELS, 0);
      wait_cycles(SCAN_MAX + 4);
      events_done = 1'b0;

      fork
        begin
          // one stop alone
          wait_cycles(3);
          set_channel(0, 1'b0, 1'b0, '0);
          expected[0] = missed_record(MISS_DISABLE);
          due[0] = cycle + 1;

          // a stop in the cycle before an engine record, which takes the port
          wait_cycles(3);
          fork
            engine_record(2, r);
            begin
              @(negedge clk);
              set_channel(1, 1'b0, 1'b1, '0);
              expected[1] = missed_record(MISS_OVERRUN);
              due[1] = cycle + 2;
              due[2] = cycle + 1;
            end
          join
          expected[2] = r;

          // two stops in one cycle, lowest channel first
          wait_cycles(2);
          set_channel(3, 1'b0, 1'b0, '0);
          set_channel(4, 1'b0, 1'b0, '0);
          expected[3] = missed_record(MISS_DISABLE);
          expected[4] = missed_record(MISS_DISABLE);
          due[3] = cycle + 1;
          due[4] = cycle + 2;
          wait_cycles(4);
          events_done = 1'b1;
        end
        begin
          wait_cycles(round);
          while (!events_done) begin
            logic [31:0] word;
            logic        err;
            int          cycles;
            access (1'b0, MEAS_STATUS, '0, word, err, cycles);
            read_first.push_back(access_first);
            read_answer.push_back(access_first + cycles - 1);
            read_count.push_back(int'(word[22:16]));
            expect_eq("error of a status read", err, 0);
          end
        end
      join

      expect_eq($sformatf("round %0d engine record, cycle", round), last_rec_cycle, due[2]);
      foreach (due[ch]) begin
        if (ch == 2) continue;
        expect_eq($sformatf("round %0d ch %0d missed record, cycle", round, ch),
                  missed_write_cycle[ch], due[ch]);
      end
      foreach (read_first[k]) begin
        int written_before;
        int by_answer;
        written_before = 0;
        by_answer = 0;
        foreach (due[ch]) begin
          if (due[ch] < read_first[k]) written_before++;
          if (due[ch] < read_answer[k]) by_answer++;
        end
        if (read_count[k] < written_before || read_count[k] > by_answer) begin
          fail($sformatf(
               "round %0d status read at %0d counts %0d records, expected %0d to %0d",
               round,
               read_first[k],
               read_count[k],
               written_before,
               by_answer
               ));
        end
        reads++;
      end
      written_cnt = COUNT_RECORDS;
      check_status(1'b0, STATUS_WAIT_MAX);

      for (int ch = COUNT_RECORDS; ch < NUM_CHANNELS; ch++) begin
        set_channel(ch, 1'b0, 1'b0, '0);
        expected[ch] = missed_record(MISS_DISABLE);
      end
      written_cnt = NUM_CHANNELS;
      wait_cycles(NUM_CHANNELS + 4);
      check_status(1'b1, STATUS_WAIT_MAX);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);
    end
    $display("   status reads around record writes: %0d", reads);
    end_case("meas_count_across_missed");
  endtask

  // ===========================================================================
  // Head advancing a block per cycle
  // ===========================================================================
  // Every head advances a block per cycle, as while the sample FIFO drains a
  // backlog after clk was held, band L5 one block ahead of band L1. An
  // accepted ARM arms the channels no later than the cycle of its answer, and
  // every head is then at least MEAS_MARGIN - HEAD_AGE_MAX blocks behind
  // MEAS_BLK. An ARM refused for its index has some head less than
  // MEAS_MARGIN blocks behind MEAS_BLK in the cycle of the answer.
  localparam int HEAD_AGE_MAX = 2;
  localparam int HEAD_FIRST = 4;
  localparam int HEAD_STEPS = 18;
  localparam int HEAD_TRIALS = 2 * HEAD_STEPS;
  localparam int LOG_DEPTH = 1024;

  bit                                     head_running;
  logic [   NUM_BANDS-1:0][BLK_IDX_W-1:0] head_log     [LOG_DEPTH];
  logic [NUM_CHANNELS-1:0]                pending_log  [LOG_DEPTH];

  always @(negedge clk) begin
    if (head_running) begin
      for (int b = 0; b < NUM_BANDS; b++) csr.head[b] = csr.head[b] + 1'b1;
      head = csr.head[0];
    end
    #0.8;
    head_log[cycle%LOG_DEPTH]    = csr.head;
    pending_log[cycle%LOG_DEPTH] = meas.pending;
  end

  // index minus a head as a signed distance
  function automatic longint ahead_of(input logic [BLK_IDX_W-1:0] blk,
                                      input logic [BLK_IDX_W-1:0] at);
    return longint'(signed'(blk - at));
  endfunction

  task automatic case_head_advancing();
    int accepted;
    int refused;
    int nearest;
    begin_case();
    accepted = 0;
    refused  = 0;
    nearest  = 1 << 30;
    for (int b = 0; b < NUM_BANDS; b++) csr.head[b] = head + BLK_IDX_W'(b);
    for (int trial = 0; trial < HEAD_TRIALS; trial++) begin
      logic   [31:0] word;
      logic          err;
      int            cycles;
      int            answer_cycle;
      int            armed_cycle;
      longint        at_answer;
      longint        at_arm;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) set_channel(ch, 1'b1, 1'b0, POS_W'(head));
      expect_eq("no pending flag ahead of the ARM", meas.pending, 0);
      head_running = 1'b1;
      meas_sample  = 3'($urandom_range(7));
      reg_write(MEAS_SAMPLE, 32'(meas_sample), 1'b0, REG_WRITE_WAIT_MAX);
      // one block more per trial, so every distance around the margin is met
      meas_blk = head + BLK_IDX_W'(HEAD_FIRST + trial % HEAD_STEPS);
      reg_write(MEAS_BLK, meas_blk, 1'b0, REG_WRITE_WAIT_MAX);
      wait_cycles(trial / HEAD_STEPS);
      access (1'b1, MEAS_CMD, MEAS_ARM, word, err, cycles);
      answer_cycle = access_first + cycles - 1;
      if (cycles + 1 > ARM_WAIT_MAX) fail($sformatf("ARM took %0d wait states", cycles + 1));

      at_answer = 1 << 40;
      for (int b = 0; b < NUM_BANDS; b++) begin
        longint distance;
        distance = ahead_of(meas_blk, head_log[answer_cycle%LOG_DEPTH][b]);
        if (distance < at_answer) at_answer = distance;
      end

      if (err) begin
        refused++;
        if (at_answer >= MEAS_MARGIN) begin
          fail($sformatf("ARM refused with every head %0d or more blocks behind MEAS_BLK", at_answer
               ));
        end
        expect_eq("pending flags after a refused ARM", meas.pending, 0);
      end else begin
        accepted++;
        gen++;
        armed_cycle = -1;
        for (int c = access_first; c <= answer_cycle; c++) begin
          if (armed_cycle < 0 && pending_log[c%LOG_DEPTH] != '0) armed_cycle = c;
        end
        if (armed_cycle < 0) fail("channels not armed by the answer to the ARM");
        else begin
          at_arm = 1 << 40;
          for (int b = 0; b < NUM_BANDS; b++) begin
            longint distance;
            distance = ahead_of(meas_blk, head_log[armed_cycle%LOG_DEPTH][b]);
            if (distance < at_arm) at_arm = distance;
          end
          if (at_arm < nearest) nearest = int'(at_arm);
          if (at_arm < MEAS_MARGIN - HEAD_AGE_MAX) begin
            fail($sformatf("channels armed with a head %0d blocks behind MEAS_BLK", at_arm));
          end
        end

        // the measurement ends with a missed record for every channel
        armed_cnt = NUM_CHANNELS;
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          set_channel(ch, 1'b0, 1'b0, '0);
          expected[ch] = missed_record(MISS_DISABLE);
        end
        written_cnt = NUM_CHANNELS;
        wait_cycles(SCAN_MAX + NUM_CHANNELS + 4);
        check_status(1'b1, STATUS_WAIT_MAX);
      end
      head_running = 1'b0;
      set_head(head);
      for (int b = 0; b < NUM_BANDS; b++) csr.head[b] = head + BLK_IDX_W'(b);
    end
    head_running = 1'b0;
    set_head(head + NUM_BANDS);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);
    $display("   ARMs with the head advancing: %0d accepted, %0d refused, nearest head %0d behind",
             accepted, refused, nearest);
    expect_eq("ARMs accepted and refused", (accepted > 0) && (refused > 0), 1);
    end_case("meas_head_advancing");
  endtask

  // ===========================================================================
  // START choice with moving positions
  // ===========================================================================
  // Positions move after the ARM, as while a backlog drains, and the START
  // choice stays the one made in the cycle after the ARM. Tracking channels on
  // the rows the scan reaches last start long before MEAS_BLK - 4. They either
  // move into (MEAS_BLK - 4, MEAS_BLK] ahead of the scan, or stay while a START
  // channel on the last row passes MEAS_BLK and offers an engine record ahead
  // of the scan.
  task automatic case_start_moving(input bit visited);
    int                      tracking;
    int                      first;
    int                      late;
    int                      arm_cycle;
    int                      events;
    logic [NUM_CHANNELS-1:0] tracking_set;
    rec_t                    r;
    begin_case();
    tracking = 1 + $urandom_range(7);
    late     = NUM_CHANNELS - 1;
    first    = NUM_CHANNELS - tracking - int'(visited);
    meas_blk = head + 8 + $urandom_range(1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      tracking_set[ch] = (ch >= first) && (ch < first + tracking);
      set_channel(ch, tracking_set[ch], 1'b0, POS_W'(head));
    end
    if (visited) set_channel(late, 1'b1, 1'b0, POS_W'(meas_blk - 3 + $urandom_range(3)));
    events = ev_count;
    arm(meas_blk, 3'($urandom_range(7)), tracking + int'(visited), int'(visited));
    arm_cycle = access_first;
    if (visited) expected[late] = missed_record(MISS_START);

    // positions move in the second cycle after the ARM
    if (visited) begin
      set_channel(late, 1'b1, 1'b0, POS_W'(meas_blk + 1 + $urandom_range(3)));
      // The checker flags a record of a channel without a pending flag. The
      // assertions are off only for the cycles of this record, because
      // $assertoff under Verilator turns off every one of them.
      $assertoff(0, dut.u_meas_chk.a_latch_pending, dut.u_meas_chk.a_record_event_pending);
      engine_record(late, r);
      $asserton(0, dut.u_meas_chk.a_latch_pending, dut.u_meas_chk.a_record_event_pending);
      expect_eq("record of the START channel offered ahead of the scan", dut.scan_run_q, 1);
    end else begin
      for (int ch = first; ch < first + tracking; ch++) begin
        set_channel(ch, 1'b1, 1'b0, POS_W'(meas_blk - 3 + $urandom_range(3)));
      end
      expect_eq("positions moved ahead of the scan",
                dut.scan_run_q && (int'(dut.scan_pair_q) <= first / 2), 1);
      wait_cycles(1);
    end
    expect_eq("pending flags in the second cycle after the ARM",
              pending_log[(arm_cycle+2)%LOG_DEPTH], tracking_set);

    // rows ahead of the scan first
    for (int ch = NUM_CHANNELS - 1; ch >= 0; ch--) check_record(ch);
    latch_records(tracking_set);
    wait_cycles(3);
    check_status(1'b1, STATUS_WAIT_MAX);
    expect_eq("one event", ev_count - events, 1);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);
    end_case(visited ? "meas_start_visited" : "meas_start_moving");
  endtask

  // a core reset clears the status and the VALID bits, and keeps the rest
  task automatic case_reset();
    logic [31:0] word;
    begin_case();
    core_reset(3);
    reg_read(MEAS_STATUS, word, 1'b0, STATUS_WAIT_MAX);
    expect_eq("status after a core reset", word, 0);
    reg_read(MEAS_BLK, word, 1'b0, REG_READ_WAIT_MAX);
    expect_eq("MEAS_BLK after a core reset", word, 0);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      expected[ch].valid = 1'b0;
      check_record(ch);
    end
    end_case("meas_reset");
  endtask

  // ===========================================================================
  // Records from before a core reset
  // ===========================================================================
  // Every row holds a latched record of GEN 1 when the core is reset, and the
  // next ARM has GEN 1 and the same MEAS_BLK and MEAS_SAMPLE again. In the
  // first round the rows are read right after the reset, ahead of the scan
  // that clears VALID. In the second an ARM is made during that scan, and
  // another in the first cycle after it.
  task automatic case_reset_records();
    begin_case();
    for (int round = 0; round < 2; round++) begin
      logic [   BLK_IDX_W-1:0] blk;
      logic [             2:0] sample;
      logic [NUM_CHANNELS-1:0] chosen;
      int                      out_of_reset;
      int                      scan_end;
      int                      in_scan;

      // GEN 1 in every row
      core_reset(1 + $urandom_range(4));
      wait_cycles(SCAN_MAX);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) set_channel(ch, 1'b1, 1'b0, POS_W'(head));
      blk    = head + 8 + $urandom_range(60);
      sample = 3'($urandom_range(7));
      arm(blk, sample, NUM_CHANNELS, 0);
      latch_records('1);
      wait_cycles(3);
      check_status(1'b1, STATUS_WAIT_MAX);

      // some of the channels again
      for (int ch = 0; ch < NUM_CHANNELS; ch++) chosen[ch] = 1'($urandom_range(1));
      chosen[0]              = 1'b1;
      chosen[NUM_CHANNELS-1] = 1'b0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) set_channel(ch, chosen[ch], 1'b0, POS_W'(head));

      core_reset(1 + $urandom_range(4));
      out_of_reset = cycle;
      scan_end     = out_of_reset + NUM_CHANNELS / 2 + 1;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) expected[ch].valid = 1'b0;
      if (round == 0) begin
        for (int ch = NUM_CHANNELS - 1; ch >= 0; ch--) check_record(ch);
        arm(blk, sample, $countones(chosen), 0);
      end else begin
        reg_write(MEAS_BLK, blk, 1'b0, REG_WRITE_WAIT_MAX);
        reg_write(MEAS_SAMPLE, 32'(sample), 1'b0, REG_WRITE_WAIT_MAX);
        reg_write(MEAS_CMD, MEAS_ARM, 1'b1, ARM_WAIT_MAX);
        in_scan = access_first - out_of_reset;
        if (access_first >= scan_end) fail("ARM meant for the scan after the reset made after it");
        while (cycle < scan_end - 1) @(negedge clk);
        arm_command($countones(chosen), 0);
        $display("   ARMs %0d and %0d cycles after the reset", in_scan, access_first - out_of_reset);
      end

      // rows of the ARM before their records, and the others
      for (int ch = NUM_CHANNELS - 1; ch >= 0; ch--) check_record(ch);
      latch_records(chosen);
      wait_cycles(3);
      check_status(1'b1, STATUS_WAIT_MAX);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);
    end
    end_case("meas_reset_records");
  endtask

  // ===========================================================================
  // Core reset after GEN wraps
  // ===========================================================================
  // The last pair holds latched records of GEN 0 when the core is reset, so
  // their GEN equals the GEN after the reset. The last channel is read before
  // the scan after the reset reaches it, and every channel once it has ended.
  task automatic case_gen_wrap_reset();
    logic [NUM_CHANNELS-1:0] chosen;
    logic [            31:0] word;
    begin_case();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) set_channel(ch, 1'b0, 1'b0, '0);

    // ARMs without a channel up to GEN 255
    arm(head + 20, 3'($urandom_range(7)), 0, 0);
    while (gen % 256 != 255) begin
      wait_cycles(SCAN_MAX);
      arm_command(0, 0);
    end
    check_status(1'b1, STATUS_WAIT_MAX);
    wait_cycles(SCAN_MAX);

    // GEN 0 latches the last pair
    chosen = '0;
    chosen[NUM_CHANNELS-2+:2] = 2'b11;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) set_channel(ch, chosen[ch], 1'b0, POS_W'(head));
    arm_command(2, 0);
    latch_records(chosen);
    wait_cycles(3);
    check_status(1'b1, STATUS_WAIT_MAX);
    for (int ch = NUM_CHANNELS - 2; ch < NUM_CHANNELS; ch++) check_record(ch);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) set_channel(ch, 1'b0, 1'b0, '0);

    // reset, then read ahead of the scan and after it
    core_reset(1 + $urandom_range(4));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) expected[ch].valid = 1'b0;
    expect_eq("scan after the reset short of the last pair",
              dut.scan_run_q && (int'(dut.scan_pair_q) < NUM_CHANNELS / 2 - 1), 1);
    check_record(NUM_CHANNELS - 1);
    reg_read(MEAS_STATUS, word, 1'b0, STATUS_WAIT_MAX);
    expect_eq("status after a core reset", word, 0);
    wait_cycles(SCAN_MAX);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) check_record(ch);

    // the next ARM is GEN 1, MEAS_BLK written again after its reset
    arm(head + 20, 3'($urandom_range(7)), 0, 0);
    check_status(1'b1, STATUS_WAIT_MAX);
    for (int ch = NUM_CHANNELS - 2; ch < NUM_CHANNELS; ch++) check_record(ch);
    end_case("meas_gen_wrap_reset");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors          = 0;
    ev_count        = 0;
    gen             = 0;
    regs.req        = 1'b0;
    regs.we         = 1'b0;
    regs.addr       = '0;
    regs.wdata      = '0;
    meas.rec_valid  = 1'b0;
    meas.code_valid = 1'b0;
    meas.active     = '0;
    meas.overrun    = '0;
    meas.pos        = '0;
    set_head('0);
    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    // no ARM until the scan after the reset has ended
    wait_cycles(SCAN_MAX);

    // one case alone for unit_meas_after_scan
    if ($test$plusargs("record_after_scan")) begin
      case_record_after_scan();
    end else begin
      case_refusals();
      case_no_channel();
      case_records();
      case_burst();
      case_read_during_scan();
      case_all_start();
      case_far();
      case_start_edges();
      case_read_meets_write();
      case_read_meets_scan();
      case_stop_at_scan_end();
      case_record_after_scan();
      case_record_in_scan();
      case_count_across_missed();
      case_head_advancing();
      case_start_moving(1'b0);
      case_start_moving(1'b1);
      case_reset();
      case_reset_records();
      case_gen_wrap_reset();
    end

    $display("%0d errors", errors);
    if (errors != 0) $fatal(1, "unit_meas failed");
    $finish;
  end

  initial begin
    #(2 * MAX_CYCLES);
    $display("FAIL meas_watchdog");
    $fatal(1, "watchdog");
  end

endmodule
