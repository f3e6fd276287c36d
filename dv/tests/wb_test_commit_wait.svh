// =============================================================================
// wb_test_commit_wait.svh : COMMIT wait states against shadow applies
// =============================================================================
class wb_test_commit_wait extends wb_test_base;
  localparam int SHADOW_WORDS = (SHADOW_ROW_W + 31) / 32;
  localparam int MEASURED = 2;
  localparam int STEP_TIMEOUT = 4000;

  // The measured COMMIT starts from first_start to first_start + STARTS - 1
  // cycles after the head steps past the dump block, one start a round, so
  // that the applies of the dump visits fall on every cycle of its wait states.
  localparam int STARTS = 32;
  int     first_start           = 8;

  // copies that commit at every dump, and those whose COMMIT is measured
  int     burst            [$];
  int     measured         [$];
  int     dumps            [$];

  // cycles of shadow applies, watched in the scheduler
  longint apply_cycles     [$];
  bit     watching;

  int     rounds;
  int     met;
  int     max_wait;
  int     max_start;
  int     wait_count[int];

  // wait states of a COMMIT that met one apply, by the apply's cycle in it
  int     single_wait[int];

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int channels[$];
    if (!env.load_case()) return;
    case_channels(channels);
    if (channels.size() < MEASURED) begin
      tb_error("the test needs the case run on two copies at least");
      return;
    end
    foreach (channels[i]) begin
      if (i < MEASURED) measured.push_back(channels[i]);
      else burst.push_back(channels[i]);
    end
    for (int n = 0; first_dump(channels[0], n) >= 0; n++)
      dumps.push_back(first_dump(channels[0], n));
    foreach (channels[i])
      if (first_dump(channels[i], 0) != dumps[0]) begin
        tb_error("the copies must share their dump blocks");
        return;
      end

    void'($value$plusargs("first_start=%d", first_start));

`ifdef WB_GATE_LEVEL
    tb_error("the test watches the scheduler's applies, absent in a netlist");
    return;
`endif
    fork
      env.run_script();
      watch();
    join_none
    #(CLK_PS);
    while (!env.script.played || !env.master.ctrl_value[0]) #(CLK_PS);

    // One-block visits, so that the copies' dump visits and their applies
    // follow each other as closely as the scheduler allows.
    env.script.pause++;
    env.master.wr(32'(REG_THRESHOLD), 32'd1);
    for (int k = 1; k + 2 < dumps.size(); k++) round(k, first_start + (k - 1) % STARTS);
    env.script.pause--;
    while (env.script.running) #(64 * CLK_PS);
    watching = 1'b0;

    foreach (single_wait[position])
      tb_note($sformatf(
              "COMMIT with one apply %0d cycles after its address phase: %0d wait states",
              position,
              single_wait[position]
              ));
    foreach (wait_count[waits])
      tb_note($sformatf("COMMIT with %0d wait states: %0d rounds", waits, wait_count[waits]));
    tb_note($sformatf(
            "COMMIT: %0d rounds, %0d met an apply, largest wait %0d from %0d cycles after the step, bound %0d",
            rounds,
            met,
            max_wait,
            max_start,
            env.master.bound["commit"]
            ));
    if (env.master.bound["commit"] < 0) tb_error("no COMMIT bound in the specification");
    else if (max_wait > env.master.bound["commit"])
      tb_error($sformatf(
               "COMMIT took %0d wait states, bound %0d", max_wait, env.master.bound["commit"]));
    if (met == 0) tb_error("no measured COMMIT met a shadow apply");
  endtask

  // ---------------------------------------------------------------------------
  // One dump of the copies
  // ---------------------------------------------------------------------------
  // Every burst copy applies a commit at dump k, and the measured copy of the
  // round applies its own at dump k + 1, in the burst of the next round. The
  // commits adjust the epoch count by zero, so they change no record.
  task automatic round(int k, int start);
    int channel = measured[k%MEASURED];
    longint step_cycle;
    wb_tb_txn commit;
    int applies;
    int position;

    foreach (burst[i]) wait_commit_clear(burst[i]);
    wait_commit_clear(channel);
    foreach (burst[i]) begin
      write_target(burst[i], dumps[k]);
      expect_write(chan_addr(burst[i], PAGE_COMMIT), 32'(1 << GRP_EPOCH_ADJ), 1'b0);
    end
    write_target(channel, dumps[k+1]);

    // The collector rests meanwhile, so that none of its reads is queued
    // ahead of the COMMIT. The head steps every 4 halfclk core cycles.
    env.adc.wait_lines((dumps[k] - 2) * BLOCK_SAMPLES);
    env.collector.enabled = 1'b0;
    while (env.collector.busy) #(CLK_PS);
    wait_head(dumps[k], step_cycle);
    step_cycle += 4 * env.adc.period_half;
    while (env.master.cycle < step_cycle + start) #(CLK_PS);
    commit = new(wb_tb_txn::ACCESS, chan_addr(channel, PAGE_COMMIT), 1'b1, 32'(1 << GRP_EPOCH_ADJ));
    commit.back_to_back = 1'b1;
    env.master.idle_left = 0;
    env.master.run_txn(commit);
    env.collector.enabled = 1'b1;
    rounds++;
    if (commit.error) begin
      tb_error($sformatf("round %0d: COMMIT of channel %0d got ERROR", k, channel));
      return;
    end

    foreach (apply_cycles[i])
      if (apply_cycles[i] >= commit.addr_cycle && apply_cycles[i] <= commit.done_cycle) begin
        applies++;
        position = int'(apply_cycles[i] - commit.addr_cycle);
      end
    if (applies > 0) met++;
    if (applies == 1) single_wait[position] = commit.waits;
    if (!wait_count.exists(commit.waits)) wait_count[commit.waits] = 0;
    wait_count[commit.waits]++;
    if (commit.waits > max_wait) begin
      max_wait  = commit.waits;
      max_start = int'(commit.addr_cycle - step_cycle);
    end
  endtask

  // target words of the shadow row, with every other field left zero
  task automatic write_target(int channel, int target);
    shadow_row_t shadow = '0;
    bit [SHADOW_WORDS*32-1:0] flat;
    shadow.commit_target = '1;
    flat = (SHADOW_WORDS * 32)'(shadow);
    shadow.commit_target = 32'(target);
    for (int w = 0; w < SHADOW_WORDS; w++)
      if (flat[32*w+:32] != '0) begin
        bit [SHADOW_WORDS*32-1:0] value = (SHADOW_WORDS * 32)'(shadow);
        env.master.wr(chan_addr(channel, PAGE_SHADOW) + 32'(4 * w), value[32*w+:32]);
      end
  endtask

  task automatic wait_commit_clear(int channel);
    bit [31:0] value;
    longint limit = env.master.cycle + 100_000;
    do begin
      status(channel, value);
      if (env.master.cycle > limit) begin
        tb_error($sformatf("channel %0d: STATUS.COMMIT still set, %08h", channel, value));
        return;
      end
    end while (value[3]);
  endtask

  // back-to-back reads of HEAD_L1, so that the step is known to the cycle
  task automatic wait_head(int block, output longint step_cycle);
    longint   limit = env.master.cycle + STEP_TIMEOUT;
    wb_tb_txn read;
    do begin
      read = new(wb_tb_txn::ACCESS, 32'(REG_HEAD_L1), 1'b0);
      read.back_to_back = 1'b1;
      env.master.idle_left = 0;
      env.master.run_txn(read);
      if (env.master.cycle > limit) begin
        tb_error($sformatf("head %0d short of block %0d", read.rdata, block));
        break;
      end
    end while (read.rdata != 32'(block));
    step_cycle = read.done_cycle;
  endtask

  // one apply a rising edge, since the flag can stay up for two cycles
  task automatic watch();
`ifndef WB_GATE_LEVEL
    bit last;
    watching = 1'b1;
    while (watching) begin
      @(posedge $root.tb_top.clk);
      if ($root.tb_top.dut.u_sched.u_core.u_visit.land_applied === 1'b1 && !last)
        apply_cycles.push_back(env.master.cycle);
      last = $root.tb_top.dut.u_sched.u_core.u_visit.land_applied === 1'b1;
    end
`endif
  endtask
endclass
