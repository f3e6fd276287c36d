// =============================================================================
// wb_test_reset_loop.svh : core reset while the loop assist has work queued
// =============================================================================
class wb_test_reset_loop extends wb_test_base;
  localparam int RESET_CYCLES = 6;
  localparam int APPLY_TIMEOUT = 200_000;
  localparam int SETTLE_CYCLES = 20_000;
  localparam int RATE_WORDS = (RATE_ROW_W + 31) / 32;
  localparam int LOOP_WORDS = (LOOP_ROW_W + 31) / 32;

  int channels[$];

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int dump;
    int apply_channel = -1;
    int saved_idle;
    longint seen_cycle;
    longint limit;
    bit [31:0] value;
    bit [31:0] early[$];
    bit [31:0] late[$];
    wb_tb_txn first;
    if (!env.load_case()) return;
    case_channels(channels);
    if (channels.size() == 0) begin
      tb_error("the case has no records");
      return;
    end
    dump = first_dump(channels[0], 0);

    // a channel in APPLY after the first tracking dump
    fork
      env.script.run();
    join_none
    #(CLK_PS);
    wait_lines(dump * BLOCK_SAMPLES);
    saved_idle = env.master.idle_max;
    env.master.idle_max = 0;
    limit = env.master.cycle + APPLY_TIMEOUT;
    while (apply_channel < 0 && env.master.cycle < limit && env.script.running)
      foreach (channels[i]) begin
        status(channels[i], value);
        if (value[1:0] == OWN_APPLY) begin
          apply_channel = channels[i];
          seen_cycle    = env.master.cycle;
          break;
        end
      end
    env.master.idle_max = saved_idle;
    if (apply_channel < 0) begin
      tb_error("no channel seen in APPLY");
      return;
    end

    // reset, with the STATUS of that channel read in the first cycle after it.
    // The collector ends its service first, so no record read straddles the
    // reset.
    env.script.pause++;
    env.collector.enabled = 1'b0;
    while (env.collector.busy) #(CLK_PS);
    first = new(wb_tb_txn::ACCESS, chan_addr(apply_channel, PAGE_STATUS), 1'b0);
    first.back_to_back = 1'b1;
    env.core_reset(RESET_CYCLES, first);
    tb_note($sformatf(
            "channel %0d in APPLY at cycle %0d, first access after the reset at %0d",
            apply_channel,
            seen_cycle,
            first.done_cycle
            ));
    if (first.error || first.rdata != 0)
      tb_error($sformatf(
               "first access STATUS %08h %s, expected INACTIVE", first.rdata, response(first.error)
               ));
    expect_read(32'(REG_ACTIVE_LO), 32'd0, '1, "after the reset:");
    expect_read(32'(REG_ACTIVE_HI), 32'd0, '1, "after the reset:");

    // No loop request outlives the reset: the host owns the rows of every
    // channel, and nothing writes the rate and loop rows (sections 3.2, 5.1).
    snapshot(early);
    repeat (SETTLE_CYCLES) #(CLK_PS);
    snapshot(late);
    foreach (early[i])
      if (late[i] != early[i])
        tb_error($sformatf(
                 "row word %0d of the snapshot changed from %08h to %08h after the reset",
                 i,
                 early[i],
                 late[i]
                 ));

    // the whole case again, every record and final row against the model
    env.script.abort = 1'b1;
    env.script.pause--;
    while (env.script.running) #(CLK_PS);
    env.adc.stop();
    env.scoreboard.restart();
    env.script.skip.delete();
    env.script.enabled.delete();
    fork
      report_stalled();
    join_none
    env.run_script();
    env.scoreboard.check_state(env.master);
  endtask

  // Channels short of the head well after the playback, for the log
  task automatic report_stalled();
    bit [31:0] head;
    bit [31:0] value;
    bit [31:0] position;
    int stalled;
    while (!env.adc.finished()) #(CLK_PS);
    repeat (SETTLE_CYCLES) #(CLK_PS);
    env.master.rd(32'(REG_HEAD_L1), head);
    foreach (channels[i]) begin
      env.master.rd(chan_addr(channels[i], PAGE_DYN), position);
      if (position == head) continue;
      status(channels[i], value);
      if (stalled++ < 8)
        tb_note(
            $sformatf(
            "channel %0d at block %0d, head %0d, STATUS %08h", channels[i], position, head, value));
    end
    if (stalled > 0) tb_note($sformatf("%0d channels short of the head", stalled));
  endtask

  task automatic snapshot(ref bit [31:0] words[$]);
    bit [31:0] value;
    words.delete();
    foreach (channels[i]) begin
      for (int w = 0; w < RATE_WORDS; w++) begin
        env.master.rd(chan_addr(channels[i], PAGE_RATE) + 4 * w, value);
        words.push_back(value);
      end
      for (int w = 0; w < LOOP_WORDS; w++) begin
        env.master.rd(chan_addr(channels[i], PAGE_LOOP) + 4 * w, value);
        words.push_back(value);
      end
    end
  endtask
endclass
