// =============================================================================
// wb_test_overrun.svh : channels that cannot keep up are halted
// =============================================================================
class wb_test_overrun extends wb_test_base;
  int halted;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  task automatic scan(int channels[$]);
    foreach (channels[i]) begin
      int channel = channels[i];
      bit [31:0] value;
      bit [31:0] position;
      if (env.scoreboard.cut.exists(channel) || !env.script.enabled.exists(channel)) continue;
      status(channel, value);
      if (value[1:0] != OWN_INACTIVE) continue;
      env.script.skip[channel] = 1'b1;
      if (value[11:8] != CAUSE_OVERRUN)
        tb_error($sformatf("channel %0d inactive with status %08h", channel, value));
      if (value[2]) tb_error($sformatf("channel %0d inactive and stopping", channel));
      env.master.rd(chan_addr(channel, PAGE_DYN), position);
      env.scoreboard.cut[channel] = position;
      halted++;
      tb_note($sformatf("channel %0d halted at block %0d", channel, position));
    end
  endtask

  virtual task run();
    int channels[$];
    bit [31:0] lag;
    if (!env.load_case()) return;
    case_channels(channels);
    // the script expects no error interrupt, which this test provokes
    env.script.drop_address[18'(REG_IRQ_STATUS)] = 1'b1;
    env.script.hold_after_drain = 1'b1;
    fork
      env.script.run();
    join_none
    #(CLK_PS);
    while (env.script.running && !env.script.drained) begin
      repeat (2000) #(CLK_PS);
      scan(channels);
    end
    scan(channels);
    env.script.hold_after_drain = 1'b0;
    while (env.script.running) #(CLK_PS);
    if (!env.script.ended) tb_error("host script stopped before END");

    if (halted == 0) tb_error("no channel was halted");
    env.master.rd(32'(REG_WORST_LAG), lag);
    tb_note($sformatf("WORST_LAG %0d", lag));
    if (lag[12:0] > OVERRUN_LAG) tb_error($sformatf("WORST_LAG %0d beyond the halt limit", lag));
    expect_read(32'(REG_IRQ_STATUS), IRQ_ERROR, IRQ_ERROR, "overrun:");
    if (!env.irq_error_seen) tb_error("irq_error did not rise");
  endtask
endclass
