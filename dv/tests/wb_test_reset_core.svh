// =============================================================================
// wb_test_reset_core.svh : core reset in mid-traffic, then a full rerun
// =============================================================================
class wb_test_reset_core extends wb_test_base;
  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int at;
    int channels[$];
    wb_tb_txn first;
    bit [31:0] head;
    if (!env.load_case()) return;
    case_channels(channels);
    at = env.adc.blocks() / 2;
    void'($value$plusargs("reset_at_block=%d", at));

    // traffic up to the reset
    fork
      env.script.run();
    join_none
    #(CLK_PS);
    wait_lines(at * BLOCK_SAMPLES);
    if (!env.script.running) begin
      tb_error("script ended before the reset point");
      return;
    end
    env.script.pause++;
    env.wait_idle();

    // reset, with a write in the first cycle after it
    first = new(wb_tb_txn::ACCESS, 32'(REG_THRESHOLD), 1'b1, 32'd17);
    env.core_reset(12, first);
    if (first.error) tb_error("first write after the core reset got ERROR");
    tb_note($sformatf("core reset at block %0d", at));

    // reset values, and nothing of the transfers offered during the reset
    expect_read(32'(REG_ID), ID_VALUE, '1, "after reset:");
    expect_read(32'(REG_THRESHOLD), 32'd17, '1, "first write:");
    expect_read(32'(REG_CTRL), 32'd0, '1, "after reset:");
    expect_read(32'(REG_HEAD_L1), 32'd0, '1, "after reset:");
    expect_read(32'(REG_HEAD_L5), 32'd0, '1, "after reset:");
    expect_read(32'(REG_ACTIVE_LO), 32'd0, '1, "after reset:");
    expect_read(32'(REG_ACTIVE_HI), 32'd0, '1, "after reset:");
    expect_read(32'(REG_BAND_STATUS), 32'd0, '1, "after reset:");
    expect_read(32'(REG_IRQ_STATUS), 32'd0, '1, "after reset:");
    expect_read(32'(REG_TRACK_READY_LO), 32'd0, '1, "after reset:");
    foreach (channels[i])
      expect_read(chan_addr(channels[i], PAGE_STATUS), 32'd0, 32'h0000_0F1F, "after reset:");
    env.master.wr(32'(REG_THRESHOLD), 32'(THRESH_RESET));

    // a second reset with a read of a routed register in the first cycle
    first = new(wb_tb_txn::ACCESS, chan_addr(channels[0], PAGE_STATUS), 1'b0);
    env.core_reset(12, first);
    if (first.error) tb_error("first read after the core reset got ERROR");
    else if ((first.rdata & 32'h0000_0F1F) != 0)
      tb_error($sformatf("first read after the core reset: STATUS %08h", first.rdata));
    expect_read(32'(REG_THRESHOLD), 32'(THRESH_RESET), '1, "after the second reset:");

    // samples keep arriving, but nothing is captured until RUN is set again
    repeat (64 * BLOCK_SAMPLES * env.adc.period_half / 2) #(CLK_PS);
    env.master.rd(32'(REG_HEAD_L1), head);
    if (head != 0) tb_error($sformatf("head moved to %0d without RUN", head));

    // the whole case again
    env.script.abort = 1'b1;
    env.script.pause--;
    while (env.script.running) #(CLK_PS);
    env.scoreboard.restart();
    env.script.skip.delete();
    env.script.enabled.delete();
    env.adc.stop();
    env.run_script();
    env.scoreboard.check_state(env.master);
  endtask
endclass
