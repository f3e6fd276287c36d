// =============================================================================
// wb_test_meas_scan.svh : engine records and moving positions during the scan after a held ARM
// =============================================================================
class wb_test_meas_scan extends wb_test_hold_check;
  localparam int REC_WORDS = 8;
  localparam int DONE_WAIT = 20_000;
  localparam int SCAN_READS = 8;
  localparam int SPARE_CHANNEL = 8;
  localparam int REASON_START = 3;
  localparam bit [13:0] MEAS_SCRIPT_REGS[4] = '{MEAS_BLK, MEAS_SAMPLE, MEAS_CMD, MEAS_STATUS};

  // measurement of the case and its records from the model
  bit [31:0] meas_block;
  bit [ 2:0] meas_sample;
  bit [ 7:0] meas_gen;
  bit [31:0] record_words[int][$];
  bit        start_channel[int];

  // MEAS_BLK ahead of the head at the ARM, the hold in adc_clk cycles, and
  // the cycle of the ARM's data phase that starts it
  int        lead                  = 8;
  int        hold_adc              = 88;
  int        hold_from             = 1;

  // Seen while the scan after the ARM is busy: engine records, blocks
  // MEAS_BLK - 4 to MEAS_BLK - 1 issued to a latching channel, which move its
  // position into (MEAS_BLK - 4, MEAS_BLK], and the block of m issued to a
  // START channel. +meas_window and +meas_start_run ask for the last two in
  // place of the first.
  int        scan_records;
  int        all_records;
  int        window_blocks;
  int        start_blocks;
  bit        watching;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  // ---------------------------------------------------------------------------
  // Model records: A block sample gen, V channel words, X channel 3 for a
  // missed START record. The D lines of the case's own test are not used.
  // ---------------------------------------------------------------------------
  function automatic bit load_records(string path);
    int fd;
    string line;
    string tokens[$];
    bit header;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return 0;
    end
    while ($fgets(
        line, fd
    )) begin
      split(line, tokens);
      if (tokens.size() == 0 || tokens[0][0] == "#") continue;
      if (tokens[0] == "A" && tokens.size() == 4) begin
        meas_block  = tokens[1].atohex();
        meas_sample = 3'(tokens[2].atohex());
        meas_gen    = 8'(tokens[3].atohex());
        header      = 1'b1;
      end else if (tokens[0] == "V" && tokens.size() == 2 + REC_WORDS) begin
        for (int w = 0; w < REC_WORDS; w++)
        record_words[tokens[1].atoi()].push_back(tokens[2+w].atohex());
      end else if (tokens[0] == "X" && tokens.size() == 3 && tokens[2].atoi() == REASON_START
                   && header) begin
        // words 1 to 5 of a missed record are zero (section 13.2)
        start_channel[tokens[1].atoi()] = 1'b1;
        record_words[tokens[1].atoi()]  = {
          32'h3 | 32'(REASON_START) << 2 | 32'(meas_gen) << 8, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0,
          meas_block, 32'(meas_sample)
        };
      end else if (tokens[0] == "X") begin
        tb_error($sformatf("%s: the case must latch or START every channel, '%s'", path, line));
        $fclose(fd);
        return 0;
      end
    end
    $fclose(fd);
    if (!header || record_words.size() == 0) tb_error($sformatf("%s has no A or V line", path));
    return header && record_words.size() > 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  // The script enables the channels and starts playback, and its own ARM is
  // left out. The ARM is written with MEAS_BLK the lead ahead of the head,
  // and clk is held in its data phase for long enough that the FIFO
  // overflows. The backlog then brings the head past MEAS_BLK while the scan
  // after the ARM runs, so engine records arrive during the scan, and the
  // positions of latching channels cross (MEAS_BLK - 4, MEAS_BLK] before the
  // scan reaches their rows. Every armed channel, START channels included,
  // must have the model's record when DONE is set.
  virtual task run();
    held_t         result;
    bit     [31:0] value;
    longint        limit;
    bit            need_window = $test$plusargs("meas_window");
    bit            need_start = $test$plusargs("meas_start_run");
    bit            ok;
    load_expect(ok);
    if (ok) play_to_index(ok);
    if (!ok) return;

    held_arm(int'(meas_block) - lead, result);
    tb_note($sformatf(
            "ARM of MEAS_BLK %0d at head %0d, clk held %0d adc_clk cycles from %0d: %s",
            meas_block,
            result.head_before,
            hold_adc,
            hold_from,
            response(
                result.error
            )
            ));
    if (result.error) begin
      tb_error("held ARM refused");
      return;
    end

    // completion, the interrupt and the records of the model
    limit = env.master.cycle + DONE_WAIT;
    do begin
      env.master.rd(32'(MEAS_BASE) + 32'(MEAS_STATUS), value);
      if (env.master.cycle > limit) begin
        tb_error($sformatf("measurement not DONE, MEAS_STATUS %08h", value));
        break;
      end
    end while (!value[1]);
    watching = 1'b0;
    value = 32'h3 | 32'(record_words.size()) << 8 | 32'(record_words.size()) << 16
            | 32'(meas_gen) << 24;
    expect_read(32'(MEAS_BASE) + 32'(MEAS_STATUS), value, '1, "measurement status:");
    expect_read(32'(REG_IRQ_STATUS), IRQ_MEAS | IRQ_ERROR, IRQ_MEAS | IRQ_ERROR,
                "measurement and overflow interrupts:");
    if (env.vif.irq_meas !== 1'b1) tb_error("irq_meas is not raised");
    check_records();
    expect_read(32'(REG_BAND_STATUS), 32'h1, 32'h1, "overflow of the hold:");
    expect_write(32'(MEAS_BASE) + 32'(MEAS_BLK), meas_block + 32'd1000, 1'b0);

    tb_note($sformatf(
            "in the scan: %0d of %0d engine records, %0d blocks into the window, %0d START blocks of m",
            scan_records,
            all_records,
            window_blocks,
            start_blocks
            ));
    if (need_window && window_blocks == 0)
      tb_error("no latching channel moved into (MEAS_BLK - 4, MEAS_BLK] while the scan ran");
    if (need_start && start_blocks == 0)
      tb_error("no START channel was issued the block of m while the scan ran");
    if (!need_window && !need_start && scan_records == 0)
      tb_error("no engine record arrived while the scan ran");
    env.master.wr(32'(REG_BAND_STATUS), 32'hF);
    env.master.wr(32'(REG_IRQ_STATUS), IRQ_MEAS | IRQ_ERROR);
    // a record of the case that the collector is reading reaches the scoreboard
    #(16 * CLK_PS);
    while (env.collector.busy) #(CLK_PS);
  endtask

  // ---------------------------------------------------------------------------
  // Case, script and index
  // ---------------------------------------------------------------------------
  // the case and the model's records, with the index, lead and hold
  task automatic load_expect(output bit ok);
    ok = 1'b0;
    void'($value$plusargs("meas_lead=%d", lead));
    void'($value$plusargs("meas_hold_adc=%d", hold_adc));
    void'($value$plusargs("meas_hold_from=%d", hold_from));
`ifdef WB_GATE_LEVEL
    tb_error("the test watches the measurement unit, absent in a netlist");
    return;
`endif
    if (!env.load_case()) return;
    if (!load_records({env.case_dir, "/meas_expect.txt"})) return;
    hold_cycles = (hold_adc * env.adc.period_half + 1) / 2;

    ok = 1'b1;
  endtask

  // The script runs to its head poll without its measurement accesses, then
  // MEAS_BLK and MEAS_SAMPLE are written, and the head is awaited near the ARM.
  task automatic play_to_index(output bit ok);
    ok = 1'b0;
    foreach (MEAS_SCRIPT_REGS[i]) begin
      env.script.drop_address[18'(MEAS_BASE)+18'(MEAS_SCRIPT_REGS[i])] = 1'b1;
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      for (int w = 0; w < REC_WORDS; w++) begin
        env.script.drop_address[18'(record_addr(channel, w))] = 1'b1;
      end
    end
    env.script.stop_at_poll = 1'b1;
    fork
      env.script.run();
      watch_records();
    join_none
    #(CLK_PS);
    while (env.script.running) #(CLK_PS);
    if (!env.script.played) begin
      tb_error("the script did not start playback");
      return;
    end

    // dumps from the hold on may follow a dropped word
    foreach (record_words[channel]) begin
      env.scoreboard.cut[channel]      = meas_block - 32'(lead);
      env.scoreboard.soft_cut[channel] = 1'b1;
    end
    env.master.wr(32'(MEAS_BASE) + 32'(MEAS_BLK), meas_block);
    env.master.wr(32'(MEAS_BASE) + 32'(MEAS_SAMPLE), 32'(meas_sample));
    wait_lines((int'(meas_block) - lead - LEAD_STEPS - 4) * BLOCK_SAMPLES);
    ok = 1'b1;
  endtask

  task automatic check_records();
    foreach (record_words[channel]) begin
      for (int w = 0; w < REC_WORDS; w++)
      expect_read(record_addr(channel, w), record_words[channel][w], '1, $sformatf(
                  "channel %0d record word %0d:", channel, w));
    end
  endtask

  function automatic bit [31:0] record_addr(int channel, int word);
    return 32'(MEAS_BASE) + 32'(MEAS_REC) + 32'(channel * MEAS_REC_STRIDE) + 32'(4 * word);
  endfunction

  // The ARM follows a head step back to back, as in held_access, and record
  // reads of a channel that is not armed follow it back to back. Each one
  // takes the read ports from the scan once, so the scan runs longer and
  // meets the first records after the backlog.
  task automatic held_arm(int block, output held_t result);
    wb_tb_txn access;
    wb_tb_txn reads  [$];
    quiet_collector();
    head_step(block);
    result.head_before = block;
    access = new(wb_tb_txn::ACCESS, 32'(MEAS_BASE) + 32'(MEAS_CMD), 1'b1, MEAS_ARM);
    access.back_to_back = 1'b1;
    for (int i = 0; i < SCAN_READS; i++) begin
      wb_tb_txn read = new(wb_tb_txn::ACCESS, record_addr(SPARE_CHANNEL, i % REC_WORDS), 1'b0);
      read.back_to_back = 1'b1;
      reads.push_back(read);
    end
    fork
      begin
        while (!access.done && access.addr_cycle == 0) #(CLK_PS);
        while (!access.done && env.master.cycle < access.addr_cycle + hold_from) #(CLK_PS);
        if (!access.done) env.master.hold_cycles = hold_cycles;
      end
    join_none
    env.master.idle_left = 0;
    env.master.queue.push_back(access);
    foreach (reads[i]) env.master.queue.push_back(reads[i]);
    while (!reads[SCAN_READS-1].done) #(CLK_PS);
    env.collector.enabled = 1'b1;
    result.error          = access.error;
    result.waits          = access.waits;
    foreach (reads[i]) if (reads[i].error) tb_error("record read after the ARM got ERROR");
  endtask

  task automatic watch_records();
`ifndef WB_GATE_LEVEL
    watching = 1'b1;
    while (watching) begin
      @(posedge $root.tb_top.clk);
      #2;
      if ($root.tb_top.dut.meas.rec_valid === 1'b1) begin
        all_records++;
        if ($root.tb_top.dut.u_meas.scan_busy === 1'b1) scan_records++;
      end
      if ($root.tb_top.dut.visit.blk_valid === 1'b1 && $root.tb_top.dut.u_meas.scan_busy === 1'b1)
      begin
        int channel = int'($root.tb_top.dut.visit.blk_ch);
        int offset = int'($root.tb_top.dut.visit.blk_idx - meas_block);
        if (start_channel.exists(channel)) start_blocks += int'(offset == 0);
        else if (record_words.exists(channel)) window_blocks += int'(offset inside {[-4 : -1]});
      end
    end
`endif
  endtask
endclass
