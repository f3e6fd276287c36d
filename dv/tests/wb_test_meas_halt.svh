// =============================================================================
// wb_test_meas_halt.svh : missed records of halted and disabled channels
// =============================================================================
class wb_test_meas_halt extends wb_test_overrun;
  bit [31:0] meas_block;
  bit [ 2:0] meas_sample;
  bit [ 7:0] meas_gen;
  bit [31:0] valid_words[int]   [$];
  int        missed_reason[int];
  int        race_line[int];

  // MEAS_STATUS as polled during the run
  bit        polling;
  int        status_reads;
  int        scan_reads;
  longint    scan_end;
  int        count_steps;

  localparam int REC_WORDS = 8;
  localparam int STATUS_GAP = 200;
  localparam int SCAN_WINDOW = 64;
  localparam int REASON_DISABLE = 1;
  localparam int REASON_OVERRUN = 2;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  function automatic bit [31:0] meas_addr(bit [13:0] offset);
    return 32'(MEAS_BASE) + 32'(offset);
  endfunction

  function automatic bit [31:0] record_addr(int channel, int word);
    return meas_addr(MEAS_REC) + 32'(channel) * 32'(MEAS_REC_STRIDE) + 32'(4 * word);
  endfunction

  // ---------------------------------------------------------------------------
  // Model records: A block sample gen, V channel words, X channel reason,
  // D channel line (a DISABLE once that sample line has been driven)
  // ---------------------------------------------------------------------------
  function automatic bit load_expect(string path);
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
        valid_words[tokens[1].atoi()].push_back(tokens[2+w].atohex());
      end else if (tokens[0] == "X" && tokens.size() == 3) begin
        missed_reason[tokens[1].atoi()] = tokens[2].atoi();
      end else if (tokens[0] == "D" && tokens.size() == 3) begin
        race_line[tokens[1].atoi()] = tokens[2].atoi();
      end else begin
        tb_error($sformatf("%s: cannot parse '%s'", path, line));
        $fclose(fd);
        return 0;
      end
    end
    $fclose(fd);
    if (!header) tb_error($sformatf("%s has no A line", path));
    return header;
  endfunction

  function automatic void missed_words(int reason, ref bit [31:0] words[$]);
    words.delete();
    words.push_back(32'h3 | 32'(reason) << 2 | 32'(meas_gen) << 8);
    repeat (5) words.push_back('0);
    words.push_back(meas_block);
    words.push_back(32'(meas_sample));
  endfunction

  task automatic check_done();
    int armed = valid_words.size() + missed_reason.size();
    bit [31:0] status = 32'h3 | 32'(armed) << 8 | 32'(armed) << 16 | 32'(meas_gen) << 24;
    expect_read(meas_addr(MEAS_STATUS), status, '1, "measurement status:");
    expect_read(32'(REG_IRQ_STATUS), IRQ_MEAS, IRQ_MEAS, "measurement interrupt:");
    if (env.vif.irq_meas !== 1'b1) tb_error("irq_meas is not raised");
  endtask

  // The record count of one ARM only grows, never passes the armed count, and
  // equals it once DONE is set, across the missed records of halted and
  // disabled channels. MEAS_STATUS is read once in STATUS_GAP cycles, which
  // leaves the collector its share of the bus, and back to back through the
  // scan after an ARM of the script.
  task automatic poll_status();
    bit [ 7:0] gen = '0;
    int        armed = -1;
    int        written = -1;
    longint    next_read = 0;
    fork
      watch_arm();
    join_none
    while (polling) begin
      @(posedge env.vif.clk);
      if (env.master.cycle < next_read && env.master.cycle > scan_end) continue;
      status_check(gen, armed, written, env.master.cycle <= scan_end);
      next_read = env.master.cycle + STATUS_GAP;
    end
  endtask

  // address phase of an ARM write, seen on the bus whoever makes it
  task automatic watch_arm();
    while (polling) begin
      @(posedge env.vif.clk);
      if (env.vif.HSEL && env.vif.HTRANS[1] && env.vif.HWRITE && env.vif.HREADY &&
          env.vif.HADDR[17:0] == 18'(MEAS_BASE) + 18'(MEAS_CMD))
        scan_end = env.master.cycle + SCAN_WINDOW;
    end
  endtask

  task automatic status_check(ref bit [7:0] gen, ref int armed, ref int written, input bit in_scan);
    wb_tb_txn read = new(wb_tb_txn::ACCESS, meas_addr(MEAS_STATUS), 1'b0);
    bit [31:0] value;
    read.back_to_back = in_scan;
    env.master.run_txn(read);
    value = read.rdata;
    status_reads++;
    if (in_scan) scan_reads++;
    if (read.error) begin
      tb_error("MEAS_STATUS read got ERROR");
      return;
    end
    if (!value[0]) return;
    if (armed >= 0 && value[31:24] == gen) begin
      if (int'(value[14:8]) != armed)
        tb_error($sformatf("MEAS_STATUS %08h: armed count changed from %0d", value, armed));
      if (int'(value[22:16]) < written)
        tb_error($sformatf("MEAS_STATUS %08h: record count fell from %0d", value, written));
      if (int'(value[22:16]) > written) count_steps++;
    end
    if (value[22:16] > value[14:8])
      tb_error($sformatf("MEAS_STATUS %08h: more records than armed channels", value));
    if (value[1] && value[22:16] != value[14:8])
      tb_error($sformatf("MEAS_STATUS %08h: DONE with records missing", value));
    gen     = value[31:24];
    armed   = int'(value[14:8]);
    written = int'(value[22:16]);
  endtask

  task automatic check_record(int channel, bit [31:0] want[$], string what);
    for (int w = 0; w < REC_WORDS; w++)
      expect_read(record_addr(channel, w), want[w], '1, $sformatf(
                  "channel %0d %s record word %0d:", channel, what, w));
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  virtual task run();
    int overrun;
    int disabled;
    int latched;
    if (!load_expect({env.case_dir, "/meas_expect.txt"})) return;
    polling = 1'b1;
    fork
      poll_status();
    join_none
    super.run();
    polling = 1'b0;
    check_done();
    tb_note($sformatf(
            "MEAS_STATUS: %0d reads during the run, %0d in the scan after an ARM, %0d steps of the record count",
            status_reads,
            scan_reads,
            count_steps
            ));
    if (count_steps == 0) tb_error("no step of the record count was seen during the run");
    if (scan_reads == 0) tb_error("no MEAS_STATUS read in the scan after an ARM");

    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      bit [31:0] want[$];
      bit halted;
      string what;
      halted = env.scoreboard.cut.exists(channel) && env.scoreboard.cut[channel] <= meas_block;
      if (missed_reason.exists(channel)) begin
        missed_words(missed_reason[channel], want);
        what = "disabled";
        disabled++;
      end else if (!valid_words.exists(channel)) begin
        continue;
      end else if (halted) begin
        missed_words(REASON_OVERRUN, want);
        what = "halted";
        overrun++;
      end else begin
        want = valid_words[channel];
        what = "latched";
        latched++;
      end
      check_record(channel, want, what);
    end
    tb_note($sformatf("records: %0d latched, %0d halted, %0d disabled", latched, overrun, disabled
            ));
    if (overrun == 0) tb_error("no channel was halted before the measurement index");
    if (disabled == 0) tb_error("no channel was disabled before the measurement index");
    if (latched == 0) tb_error("no channel latched a record");
  endtask
endclass


// =============================================================================
// Disables around the block that holds the index
// =============================================================================
class wb_test_meas_race extends wb_test_meas_halt;
  function new(wb_tb_env env);
    super.new(env);
  endfunction

  // The stop position decides the record: a channel that issued the block
  // holding m has latched, and any other gets a missed DISABLE record.
  virtual task run();
    bit [31:0] stop[int];
    int latched;
    int disabled;
    if (!load_expect({env.case_dir, "/meas_expect.txt"})) return;
    if (!env.load_case()) return;
    if (race_line.size() == 0) begin
      tb_error("meas_expect.txt has no D line");
      return;
    end
    fork
      env.script.run();
    join_none
    #(CLK_PS);

    foreach (race_line[channel]) begin
      wait_lines(race_line[channel]);
      env.script.skip[channel] = 1'b1;
      env.master.wr(chan_addr(channel, PAGE_CMD), CMD_DISABLE);
    end
    foreach (race_line[channel]) begin
      wait_inactive(channel, 20_000);
      env.master.rd(chan_addr(channel, PAGE_DYN), stop[channel]);
      env.scoreboard.cut[channel] = stop[channel];
      tb_note($sformatf("channel %0d stopped at block %0d", channel, stop[channel]));
    end
    while (env.script.running) #(CLK_PS);
    if (!env.script.ended) tb_error("host script stopped before END");

    check_done();
    foreach (valid_words[channel]) begin
      bit [31:0] want[$];
      if (!stop.exists(channel)) begin
        check_record(channel, valid_words[channel], "running");
      end else if (stop[channel] > meas_block) begin
        check_record(channel, valid_words[channel], "latched");
        latched++;
      end else begin
        missed_words(REASON_DISABLE, want);
        check_record(channel, want, "disabled");
        disabled++;
      end
    end
    tb_note($sformatf("records: %0d latched before the stop, %0d disabled", latched, disabled));
    if (latched == 0 || disabled == 0) tb_error("the disables do not straddle the index");
  endtask
endclass
