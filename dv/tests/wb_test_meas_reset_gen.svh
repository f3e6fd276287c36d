// =============================================================================
// wb_test_meas_reset_gen.svh : measurement records across a short core reset
// =============================================================================
class wb_test_meas_reset_gen extends wb_test_meas_scan;
  localparam int ROW_CHECK_AT          = 80;
  localparam int RESET_LEAD            = 24;
  localparam int RESET_SPREAD          = 24;
  localparam int RESET_PHASE           = 40;
  localparam int DONE_GAP              = 32;
  localparam int DONE_CYCLES_PER_BLOCK = 80;
  localparam int HEAD_MARGIN           = 8;

  // one word of a record row and the bits that must match
  typedef struct {
    bit [31:0] addr;
    bit [31:0] want;
    bit [31:0] mask;
    int        channel;
    int        word;
  } row_word_t;

  // rst_n low cycles, wait states of the record read that the reset cuts
  // (-1 for a reset between transfers), and an ARM right after the release
  int                 reset_cycles = 1;
  int                 reset_cut    = -1;
  bit                 early_arm;

  int                 channels[$];
  bit                 second[int];

  // rows of the case hold the records of the first ARM
  bit                 kept;

  wb_test_reset_short timing;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  virtual task run();
    bit every[int];
    bit none[int];
    row_word_t words[$];
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("reset_cut=%d", reset_cut));
    early_arm = $test$plusargs("early_arm");
    if (reset_cycles < 1) begin
      tb_error($sformatf("+reset_cycles=%0d: one cycle at least", reset_cycles));
      return;
    end
    if (!env.load_case()) return;
    if (!load_records({env.case_dir, "/meas_expect.txt"})) return;
    if (meas_gen != 8'd1)
      tb_error($sformatf("model ARM has GEN %0d, the first ARM is 1", meas_gen));
    foreach (record_words[channel]) begin
      channels.push_back(channel);
      every[channel] = 1'b1;
    end
    if (channels.size() < 2) begin
      tb_error("the case needs two channels at least");
      return;
    end
    timing = new(env);

    // power-on reset, before any ARM
    row_words(none, words);
    check_rows("power-on", words);

    // every channel of the case
    env.run_script();
    measure("first ARM", every);
    kept = 1'b1;

    // a strict subset of them after the reset
    foreach (channels[i]) if ($urandom_range(1, 0) == 1) second[channels[i]] = 1'b1;
    if (second.size() == 0) second[channels[$urandom_range(channels.size() - 1, 0)]] = 1'b1;
    if (second.size() == channels.size())
      second.delete(channels[$urandom_range(channels.size() - 1, 0)]);
    core_reset_round();

    env.script.enabled.delete();
    foreach (channels[i]) if (!second.exists(channels[i])) env.script.skip[channels[i]] = 1'b1;
    env.run_script();
    measure("second ARM", second);

    // dumps up to here against the model, the rest of the file is not played
    env.scoreboard.restart();
    env.scoreboard.ignore = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // One ARM: status, every row before the index, records at DONE
  // ---------------------------------------------------------------------------
  task automatic measure(string what, bit latched[int]);
    wb_tb_txn          arm;
    bit         [31:0] head;
    bit         [31:0] value;
    bit                none  [int];
    row_word_t         words [$];
    longint            limit;
    string             armed_list;
    foreach (latched[channel]) armed_list = $sformatf("%s %0d", armed_list, channel);
    env.master.wr(32'(MEAS_BASE) + 32'(MEAS_BLK), meas_block);
    env.master.wr(32'(MEAS_BASE) + 32'(MEAS_SAMPLE), 32'(meas_sample));
    arm = new(wb_tb_txn::ACCESS, 32'(MEAS_BASE) + 32'(MEAS_CMD), 1'b1, MEAS_ARM);
    env.master.run_txn(arm);
    env.master.rd(32'(REG_HEAD_L1), head);
    tb_note($sformatf(
            "%s of MEAS_BLK %0d sample %0d near head %0d, channels%s: %s",
            what,
            meas_block,
            meas_sample,
            head,
            armed_list,
            response(
                arm.error
            )
            ));
    if (arm.error) begin
      tb_error($sformatf("%s refused", what));
      return;
    end
    expect_read(32'(MEAS_BASE) + 32'(MEAS_STATUS), status_word(latched.size(), 0), '1, {
                what, ": MEAS_STATUS"});

    // the scan has ended and the head is far short of MEAS_BLK
    while (env.master.cycle < arm.done_cycle + ROW_CHECK_AT) #(CLK_PS);
    row_words(none, words);
    check_rows($sformatf("%s + %0d cycles", what, ROW_CHECK_AT), words);
    env.master.rd(32'(REG_HEAD_L1), head);
    tb_note($sformatf("%s: head %0d after the row reads", what, head));
    if (head + HEAD_MARGIN > meas_block)
      tb_error($sformatf(
               "%s: head %0d after the row reads, too near MEAS_BLK %0d for the check",
               what,
               head,
               meas_block
               ));

    limit = env.master.cycle + longint'(meas_block + 64) * DONE_CYCLES_PER_BLOCK;
    do begin
      #(DONE_GAP * CLK_PS);
      env.master.rd(32'(MEAS_BASE) + 32'(MEAS_STATUS), value);
      if (env.master.cycle > limit) begin
        tb_error($sformatf("%s: not DONE, MEAS_STATUS %08h", what, value));
        return;
      end
    end while (!value[1]);
    expect_read(32'(MEAS_BASE) + 32'(MEAS_STATUS), status_word(latched.size(), latched.size()), '1,
                {what, " done: MEAS_STATUS"});
    expect_read(32'(REG_IRQ_STATUS), IRQ_MEAS, IRQ_MEAS, {what, " done: IRQ_STATUS"});
    if (env.vif.irq_meas !== 1'b1) tb_error($sformatf("%s done: irq_meas is not raised", what));
    row_words(latched, words);
    check_rows({what, " done"}, words);
    env.master.wr(32'(REG_IRQ_STATUS), IRQ_MEAS);
  endtask

  function automatic bit [31:0] status_word(int armed, int written);
    return 32'h1 | (armed == written ? 32'h2 : 32'h0) | 32'(armed) << 8 | 32'(written) << 16
           | 32'(meas_gen) << 24;
  endfunction

  // ---------------------------------------------------------------------------
  // Core reset in mid-traffic, then the rows before any ARM
  // ---------------------------------------------------------------------------
  // The accesses after the reset are queued behind it back to back, so the
  // first one is offered in the first cycle that sees rst_n high.
  task automatic core_reset_round();
    int               at = int'(meas_block) + RESET_LEAD + $urandom_range(RESET_SPREAD, 0);
    int               channel = channels[0];
    bit        [31:0] value;
    bit               none      [int];
    row_word_t        words     [$];
    wb_tb_txn         last_read;
    wb_tb_txn         reset;
    wb_tb_txn         block_write;
    wb_tb_txn         early;
    wb_tb_txn         reads     [$];
    string            what = $sformatf("core reset of %0d cycles", reset_cycles);

    wait_lines(at * BLOCK_SAMPLES);
    if (env.adc.state != wb_tb_adc::PLAYING) begin
      tb_error($sformatf("%s: playback ended before block %0d", what, at));
      return;
    end
    status(channel, value);
    if (value[1:0] == OWN_INACTIVE)
      tb_error($sformatf("%s: channel %0d inactive before the reset", what, channel));
    quiet_collector();
    env.wait_idle();
    repeat ($urandom_range(RESET_PHASE - 1, 0)) #(CLK_PS);

    last_read = new(wb_tb_txn::ACCESS, record_addr(channel, 0), 1'b0);
    if (reset_cut >= 0) begin
      env.master.cut_waits  = reset_cut;
      env.master.cut_cycles = reset_cycles;
      env.master.cut_txn    = last_read;
    end else begin
      reset = new(wb_tb_txn::CORE_RESET);
      reset.reset_cycles = reset_cycles;
      reset.back_to_back = 1'b1;
    end
    if (early_arm) begin
      block_write = new(wb_tb_txn::ACCESS, 32'(MEAS_BASE) + 32'(MEAS_BLK), 1'b1, meas_block);
      early = new(wb_tb_txn::ACCESS, 32'(MEAS_BASE) + 32'(MEAS_CMD), 1'b1, MEAS_ARM);
      block_write.back_to_back = 1'b1;
      early.back_to_back = 1'b1;
    end
    row_words(none, words);
    foreach (words[i]) begin
      wb_tb_txn read = new(wb_tb_txn::ACCESS, words[i].addr, 1'b0);
      read.back_to_back = 1'b1;
      reads.push_back(read);
    end

    fork
      timing.watch_reset();
    join_none
    env.master.queue.push_back(last_read);
    if (reset != null) env.master.queue.push_back(reset);
    if (early_arm) begin
      env.master.queue.push_back(block_write);
      env.master.queue.push_back(early);
    end
    foreach (reads[i]) env.master.queue.push_back(reads[i]);
    while (!reads[reads.size()-1].done) #(CLK_PS);
    env.adc.stop();
    tb_note($sformatf(
            "%s at block %0d, record read before it %s",
            what,
            at,
            last_read.reset_cut ? $sformatf("cut after %0d wait states", last_read.waits)
                                : "completed"
            ));

    // the reset itself
    if (timing.low_edges != reset_cycles)
      tb_error($sformatf("%s: rst_n low at %0d edges", what, timing.low_edges));
    if (reset_cut >= 0 && !last_read.reset_cut) begin
      env.master.cut_txn = null;
      tb_error($sformatf(
               "%s: the record read ended after %0d wait states, before the reset", what,
               last_read.waits));
    end
    if (reset_cut < 0 && (last_read.error || last_read.rdata != record_words[channel][0]))
      tb_error($sformatf(
               "%s: channel %0d record word 0 before it read %08h %s, expected %08h",
               what,
               channel,
               last_read.rdata,
               response(
                   last_read.error
               ),
               record_words[channel][0]
               ));

    // An ARM in the first cycles must meet the scan that the reset starts,
    // which runs for NUM_CHANNELS / 2 + 1 cycles from the units' first cycle
    // out of reset. The ARM's data phase starts as the MEAS_BLK write ends,
    // and its request reaches the unit in the second cycle of that phase.
    if (early_arm) begin
      int lag = int'(block_write.done_cycle - block_write.addr_cycle) + 2;
      tb_note($sformatf(
              "MEAS_BLK write %s, ARM %s, request %0d cycles after the release",
              response(
                  block_write.error
              ),
              response(
                  early.error
              ),
              lag
              ));
      if (block_write.error) tb_error("MEAS_BLK write after the reset got ERROR");
      if (lag > NUM_CHANNELS / 2)
        tb_error($sformatf("the ARM after the reset came %0d cycles late for the scan", lag));
      else if (!early.error)
        tb_error($sformatf("ARM %0d cycles after the reset accepted during the scan", lag));
    end

    check_reads("after the reset", words, reads);
    expect_read(32'(MEAS_BASE) + 32'(MEAS_STATUS), 32'd0, '1, "after the reset: MEAS_STATUS");
    expect_read(32'(MEAS_BASE) + 32'(MEAS_BLK), early_arm ? meas_block : 32'd0, '1,
                "after the reset: MEAS_BLK");
    expect_read(32'(MEAS_BASE) + 32'(MEAS_SAMPLE), 32'd0, '1, "after the reset: MEAS_SAMPLE");
    expect_read(32'(REG_IRQ_STATUS), 32'd0, '1, "after the reset: IRQ_STATUS");
    if (env.vif.irq_meas !== 1'b0) tb_error("irq_meas high after the reset");

    env.scoreboard.restart();
    env.collector.enabled = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Record rows
  // ---------------------------------------------------------------------------
  // Rows written by the current ARM hold the model's record. The other rows
  // of the case hold the first ARM's record with VALID clear once it has
  // been written, and word 0 of every other row has VALID clear.
  function automatic void row_words(bit latched[int], ref row_word_t words[$]);
    words.delete();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (latched.exists(channel) || (kept && record_words.exists(channel))) begin
        for (int w = 0; w < REC_WORDS; w++) begin
          bit [31:0] want = record_words[channel][w];
          if (w == 0 && !latched.exists(channel)) want[0] = 1'b0;
          words.push_back('{record_addr(channel, w), want, 32'hFFFF_FFFF, channel, w});
        end
      end else begin
        words.push_back('{record_addr(channel, 0), 32'd0, 32'd1, channel, 0});
      end
    end
  endfunction

  task automatic check_rows(string what, row_word_t words[$]);
    wb_tb_txn reads[$];
    foreach (words[i]) begin
      wb_tb_txn read = new(wb_tb_txn::ACCESS, words[i].addr, 1'b0);
      reads.push_back(read);
      env.master.queue.push_back(read);
    end
    while (!reads[reads.size()-1].done) #(CLK_PS);
    check_reads(what, words, reads);
  endtask

  function automatic void check_reads(string what, row_word_t words[$], wb_tb_txn reads[$]);
    int wrong;
    int valid;
    foreach (words[i]) begin
      bit [31:0] seen = reads[i].rdata & words[i].mask;
      if (!reads[i].done || reads[i].error || seen != words[i].want) begin
        if (wrong < 8)
          tb_error($sformatf(
                   "%s: channel %0d record word %0d read %08h %s, expected %08h under mask %08h",
                   what,
                   words[i].channel,
                   words[i].word,
                   reads[i].rdata,
                   response(
                       reads[i].error
                   ),
                   words[i].want,
                   words[i].mask
                   ));
        wrong++;
      end
      if (words[i].word == 0 && reads[i].rdata[0]) valid++;
    end
    tb_note($sformatf(
            "%s: %0d record words read, %0d rows VALID, %0d words wrong", what, words.size(), valid,
            wrong));
    if (wrong > 8) tb_error($sformatf("%s: %0d record words wrong in all", what, wrong));
  endfunction
endclass
