// =============================================================================
// wb_test_commit_behind.svh : commits whose head passes the target in the wait states
// =============================================================================
class wb_test_commit_behind extends wb_test_base;
  localparam int SHADOW_WORDS = (SHADOW_ROW_W + 31) / 32;
  localparam int HOLD_FIRST = 4;
  localparam int HOLD_LAST = 30;
  localparam int LEAD_BLOCKS = 10;

  typedef struct {
    int channel;
    int target;
    int mask;
    bit [31:0] words[SHADOW_WORDS];
  } commit_t;

  // outcome of one timed COMMIT
  typedef struct {
    bit     error;
    int     waits;
    longint addr_cycle;
    longint store_cycle;
    int     head_at_store;
    int     head_at_done;
  } timed_t;

  commit_t commits             [$];
  int      calibration_channel;

  // Core clock periods that clk is held in the COMMIT's wait states, four and
  // a half blocks, so that the FIFO holds four blocks when clk runs again.
  int      hold_cycles;

  // store cycle of each channel's commit, the head in that cycle and the
  // cycle its target block was issued, watched inside the design
  longint  store_cycle[int];
  int      store_head[int];
  int      watch_target[int];
  longint  issue_cycle[int];
  bit      watching;

  int      passed;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int channels[$];
    int hold_at;
    if (!env.load_case()) return;
    if (!load_commits({env.case_dir, "/commits.txt"})) return;
    case_channels(channels);
    calibration_channel = -1;
    foreach (channels[i]) if (channels[i] != commits[0].channel) calibration_channel = channels[i];
    if (calibration_channel < 0) begin
      tb_error("the case has no channel without commits");
      return;
    end
    hold_cycles = 18 * env.adc.period_half;

`ifdef WB_GATE_LEVEL
    tb_error("the test watches the channel registers, absent in a netlist");
    return;
`endif
    fork
      env.run_script();
      watch();
    join_none
    #(CLK_PS);
    while (!env.script.played || !env.master.ctrl_value[0]) #(CLK_PS);

    // The script waits in its head poll, and THRESHOLD 1 lets a channel's
    // visit start as soon as the head passes its position.
    env.script.pause++;
    env.master.wr(32'(REG_THRESHOLD), 32'd1);
    calibrate(hold_at);
    if (hold_at >= 0) foreach (commits[i]) commit_round(commits[i], hold_at);
    env.script.pause--;
    while (env.script.running) #(64 * CLK_PS);
    watching = 1'b0;

    tb_note($sformatf(
            "%0d of %0d commits saw the head pass their target in the wait states",
            passed,
            commits.size()
            ));
    if (passed == 0) tb_error("no COMMIT saw the head pass its target in its wait states");
  endtask

  // ---------------------------------------------------------------------------
  // Commits of the case
  // ---------------------------------------------------------------------------
  function automatic bit load_commits(string path);
    int fd;
    string line;
    string tokens[$];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return 0;
    end
    while ($fgets(
        line, fd
    )) begin
      commit_t commit;
      split(line, tokens);
      if (tokens.size() == 0 || tokens[0][0] == "#") continue;
      if (tokens[0] != "C" || tokens.size() != 4 + SHADOW_WORDS) begin
        tb_error($sformatf("%s: cannot parse %s", path, line));
        return 0;
      end
      commit.channel = tokens[1].atoi();
      commit.target  = tokens[2].atoi();
      commit.mask    = tokens[3].atohex();
      for (int w = 0; w < SHADOW_WORDS; w++) commit.words[w] = tokens[4+w].atohex();
      commits.push_back(commit);
    end
    $fclose(fd);
    if (commits.size() == 0) tb_error($sformatf("%s holds no commit", path));
    return commits.size() > 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Hold placed after the target check
  // ---------------------------------------------------------------------------
  // A hold that ends before the check lets the FIFO backlog through first, and
  // the COMMIT gets ERROR. The first hold offset that is accepted therefore
  // ends at about the check, and the case's commits are held from three
  // cycles later, so that the backlog reaches the head after the check and
  // before the response. The calibration commits go to the other channel and
  // adjust its epoch count by zero, so they change no record.
  task automatic calibrate(output int hold_at);
    hold_at = -1;
    for (int offset = HOLD_FIRST; offset <= HOLD_LAST; offset++) begin
      bit [31:0] head;
      bit [31:0] words[SHADOW_WORDS];
      int target;
      timed_t result;
      wait_no_commit(calibration_channel);
      env.master.rd(32'(REG_HEAD_L1), head);
      target = int'(head) + LEAD_BLOCKS;
      target_words(target, words);
      write_shadow(calibration_channel, words);
      timed_commit(calibration_channel, target, 32'(1 << GRP_EPOCH_ADJ), offset, result);
      tb_note(
          $sformatf(
          "calibration: hold from %0d cycles into the COMMIT, %s", offset, response(result.error)));
      if (!result.error) begin
        hold_at = offset + 3;
        return;
      end
    end
    tb_error($sformatf(
             "every COMMIT held from %0d to %0d cycles into it got ERROR", HOLD_FIRST, HOLD_LAST));
  endtask

  // ---------------------------------------------------------------------------
  // A commit of the case
  // ---------------------------------------------------------------------------
  task automatic commit_round(commit_t commit, int hold_at);
    timed_t result;
    wait_no_commit(commit.channel);
    write_shadow(commit.channel, commit.words);
    timed_commit(commit.channel, commit.target, commit.mask, hold_at, result);
    if (result.error) begin
      tb_error($sformatf(
               "channel %0d: COMMIT with target %0d got ERROR", commit.channel, commit.target));
      return;
    end
    if (result.head_at_done > commit.target) passed++;

    // The target is at most one block behind the head at the store, also while
    // the backlog moves the head a block a cycle (section 5.5).
    if (result.head_at_store > commit.target + 1)
      tb_error($sformatf(
               "channel %0d: target %0d stored with the head at %0d",
               commit.channel,
               commit.target,
               result.head_at_store
               ));

    // No visit of the channel starts from the first wait state of the COMMIT
    // until the commit is stored (section 5.5), so the target block is
    // issued after the store.
    while (watch_target.exists(commit.channel)) #(CLK_PS);
    if (issue_cycle[commit.channel] <= result.store_cycle)
      tb_error($sformatf(
               "channel %0d: block %0d issued in cycle %0d, the commit stored in cycle %0d",
               commit.channel,
               commit.target,
               issue_cycle[commit.channel],
               result.store_cycle
               ));
    tb_note($sformatf(
            "channel %0d: target %0d stored %0d cycles into the COMMIT with the head at %0d, at least %0d at the response, block issued %0d cycles after the store",
            commit.channel,
            commit.target,
            result.store_cycle - result.addr_cycle,
            result.head_at_store,
            result.head_at_done,
            issue_cycle[commit.channel] - result.store_cycle
            ));
  endtask

  // ---------------------------------------------------------------------------
  // COMMIT one block after the head steps to the block before its target
  // ---------------------------------------------------------------------------
  // clk is held from a number of cycles into the COMMIT, and a read of
  // HEAD_L1 follows the COMMIT back to back. The head steps by one block a
  // cycle at most, so its value at the response is at least the value read
  // less the cycles from the response to that read.
  task automatic timed_commit(int channel, int target, bit [31:0] mask, int hold_at,
                              output timed_t result);
    longint step_cycle;
    bit stepped;
    wb_tb_txn commit;
    wb_tb_txn read;
    env.adc.wait_lines((target - LEAD_BLOCKS / 2) * BLOCK_SAMPLES);
    quiet_collector();
    wait_step(target - 1, step_cycle, stepped);
    if (!stepped) begin
      env.collector.enabled = 1'b1;
      result.error = 1'b1;
      return;
    end
    commit = new(wb_tb_txn::ACCESS, chan_addr(channel, PAGE_COMMIT), 1'b1, mask);
    read = new(wb_tb_txn::ACCESS, 32'(REG_HEAD_L1), 1'b0);
    commit.back_to_back = 1'b1;
    read.back_to_back = 1'b1;
    store_cycle.delete(channel);
    watch_target[channel] = target;
    fork
      begin
        while (!commit.done && commit.addr_cycle == 0) #(CLK_PS);
        while (!commit.done && env.master.cycle < commit.addr_cycle + hold_at) #(CLK_PS);
        if (!commit.done) env.master.hold_cycles = hold_cycles;
      end
    join_none
    env.master.idle_left = 0;
    env.master.queue.push_back(commit);
    env.master.queue.push_back(read);
    while (!read.done) #(CLK_PS);
    env.collector.enabled = 1'b1;

    result.error          = commit.error;
    result.waits          = commit.waits;
    result.addr_cycle     = commit.addr_cycle;
    if (commit.error) begin
      watch_target.delete(channel);
      return;
    end
    result.head_at_done = int'(read.rdata) - int'(read.done_cycle - commit.done_cycle);
    if (!store_cycle.exists(channel)) begin
      tb_error($sformatf("channel %0d: COMMIT accepted, no store seen", channel));
      result.store_cycle   = commit.done_cycle;
      result.head_at_store = result.head_at_done;
    end else begin
      result.store_cycle   = store_cycle[channel];
      result.head_at_store = store_head[channel];
    end
  endtask

  // back-to-back reads of HEAD_L1 until it steps to a block
  task automatic wait_step(int block, output longint step_cycle, output bit stepped);
    wb_tb_txn read;
    do begin
      read = new(wb_tb_txn::ACCESS, 32'(REG_HEAD_L1), 1'b0);
      read.back_to_back = 1'b1;
      env.master.idle_left = 0;
      env.master.run_txn(read);
    end while (int'(read.rdata) < block);
    step_cycle = read.done_cycle;
    stepped    = int'(read.rdata) == block;
    if (!stepped)
      tb_error($sformatf("head %0d passed block %0d before the COMMIT", read.rdata, block));
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic quiet_collector();
    env.collector.enabled = 1'b0;
    while (env.collector.busy) #(CLK_PS);
  endtask

  task automatic wait_no_commit(int channel);
    bit [31:0] value;
    longint limit = env.master.cycle + 400_000;
    do begin
      status(channel, value);
      if (env.master.cycle > limit) begin
        tb_error($sformatf("channel %0d: STATUS.COMMIT still set, %08h", channel, value));
        return;
      end
      if (value[3]) repeat (200) #(CLK_PS);
    end while (value[3]);
  endtask

  task automatic write_shadow(int channel, bit [31:0] words[SHADOW_WORDS]);
    for (int w = 0; w < SHADOW_WORDS; w++)
      env.master.wr(chan_addr(channel, PAGE_SHADOW) + 32'(4 * w), words[w]);
  endtask

  function automatic void target_words(int target, output bit [31:0] words[SHADOW_WORDS]);
    shadow_row_t shadow = '0;
    bit [SHADOW_WORDS*32-1:0] flat;
    shadow.commit_target = 32'(target);
    flat = (SHADOW_WORDS * 32)'(shadow);
    for (int w = 0; w < SHADOW_WORDS; w++) words[w] = flat[32*w+:32];
  endfunction

  // stores with the head of their cycle, and the first issue of each
  // watched target block
  task automatic watch();
`ifndef WB_GATE_LEVEL
    watching = 1'b1;
    while (watching) begin
      @(posedge $root.tb_top.clk);
      #2;
      if ($root.tb_top.dut.u_sched.u_core.u_regs.commit_valid === 1'b1) begin
        int channel = int'($root.tb_top.dut.u_sched.u_core.u_regs.commit_ch);
        store_cycle[channel] = env.master.cycle;
        store_head[channel]  = int'($root.tb_top.dut.u_sched.u_core.u_regs.head[0]);
      end
      if ($root.tb_top.dut.visit.blk_valid === 1'b1) begin
        int channel = int'($root.tb_top.dut.visit.blk_ch);
        if (watch_target.exists(
                channel
            ) && int'($root.tb_top.dut.visit.blk_idx) == watch_target[channel]) begin
          issue_cycle[channel] = env.master.cycle;
          watch_target.delete(channel);
        end
      end
    end
`endif
  endtask
endclass
