// =============================================================================
// wb_test_reset_adc.svh : ADC-domain reset in mid-traffic
// =============================================================================
class wb_test_reset_adc extends wb_test_base;
  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int at;
    int channels[$];
    bit [31:0] head_before;
    bit [31:0] head_during;
    bit [31:0] head_late;
    bit [31:0] head_after;
    bit [31:0] head_l5;
    bit [31:0] value;
    bit [31:0] gap_bits;
    wb_tb_txn first;
    if (!env.load_case()) return;
    case_channels(channels);
    if (channels.size() != 2) begin
      tb_error("the case must hold one channel per band");
      return;
    end
    at = env.adc.blocks() / 3;
    void'($value$plusargs("reset_at_block=%d", at));
    // the script sets up and starts playback, the rest is checked here
    env.script.stop_at_poll = 1'b1;
    fork
      env.script.run();
    join_none
    #(CLK_PS);
    while (env.script.running) #(CLK_PS);
    if (!env.script.played) begin
      tb_error("the script did not start playback");
      return;
    end
    wait_lines(at * BLOCK_SAMPLES);
    env.master.rd(32'(REG_HEAD_L1), head_before);

    // reset of the ADC domain alone
    fork
      env.adc.reset_pulse(48);
    join_none
    while (env.adc.vif.adc_rst_n) #(CLK_PS);
    repeat (40) #(CLK_PS);
    env.master.rd(32'(REG_HEAD_L1), head_during);
    expect_read(32'(REG_ID), ID_VALUE, '1, "during ADC reset:");
    foreach (channels[i]) begin
      env.scoreboard.cut[channels[i]]      = head_during;
      env.scoreboard.soft_cut[channels[i]] = 1'b1;
    end
    while (env.adc.reset_rises > 4) #(CLK_PS);
    env.master.rd(32'(REG_HEAD_L1), head_late);
    if (head_late != head_during)
      tb_error($sformatf("head moved from %0d to %0d during the ADC reset", head_during, head_late
               ));

    // an access in the first cycle after the release
    while (!env.adc.vif.adc_rst_n) #(CLK_PS);
    first = new(wb_tb_txn::ACCESS, 32'(REG_HEAD_L1), 1'b0);
    env.master.idle_left = 0;
    env.master.run_txn(first);
    if (first.error || first.rdata != head_during)
      tb_error($sformatf(
               "first read after the ADC reset: %08h %s", first.rdata, response(first.error)));
    tb_note($sformatf("ADC reset at block %0d, head %0d", head_before, head_during));

    // capture resumes, both bands flag the gap and stay aligned
    repeat (40 * BLOCK_SAMPLES * env.adc.period_half / 2) #(CLK_PS);
    env.master.rd(32'(REG_HEAD_L1), head_after);
    env.master.rd(32'(REG_HEAD_L5), head_l5);
    if (head_after == head_during) tb_error("capture did not resume after the ADC reset");
    if (NUM_BANDS > 1 && head_l5 != head_after)
      tb_error($sformatf("HEAD_L1 %0d, HEAD_L5 %0d", head_after, head_l5));
    gap_bits = NUM_BANDS > 1 ? 32'h0000_000A : 32'h0000_0002;
    expect_read(32'(REG_BAND_STATUS), gap_bits, 32'h0000_000F, "gap:");
    expect_read(32'(REG_IRQ_STATUS), IRQ_ERROR, IRQ_ERROR, "gap:");
    if (!env.irq_error_seen) tb_error("irq_error did not rise after the gap");
    // the interrupt output follows the mask
    env.master.wr(32'(REG_IRQ_MASK), IRQ_RESULT);
    if (env.vif.irq_error !== 1'b0) begin
      repeat (4) #(CLK_PS);
      if (env.vif.irq_error !== 1'b0) tb_error("irq_error high with its mask bit clear");
    end
    env.master.wr(32'(REG_IRQ_MASK), IRQ_RESULT | IRQ_ERROR);
    env.master.wr(32'(REG_BAND_STATUS), 32'h0000_000F);
    env.master.wr(32'(REG_IRQ_STATUS), IRQ_ERROR);
    expect_read(32'(REG_BAND_STATUS), 32'd0, 32'h0000_000F, "cleared:");

    drain(channels);
    compare_bands(channels[0], channels[1], head_during);
  endtask

  // playback over, both channels at the head
  task automatic drain(int channels[$]);
    bit [31:0] head;
    bit [31:0] head_l5;
    bit [31:0] position;
    bit done;
    longint limit;
    while (!env.adc.finished()) #(CLK_PS);
    env.master.wr(32'(REG_THRESHOLD), 32'd1);
    limit = env.master.cycle + 400_000;
    do begin
      repeat (500) #(CLK_PS);
      done = 1'b1;
      env.master.rd(32'(REG_HEAD_L1), head);
      env.master.rd(32'(REG_HEAD_L5), head_l5);
      if (NUM_BANDS > 1 && head_l5 != head)
        tb_error($sformatf("HEAD_L1 %0d, HEAD_L5 %0d", head, head_l5));
      foreach (channels[i]) begin
        env.master.rd(chan_addr(channels[i], PAGE_DYN), position);
        if (position != head) done = 1'b0;
      end
      if (env.collector.busy || env.vif.irq_result === 1'b1) done = 1'b0;
      if (env.master.cycle > limit) begin
        tb_error($sformatf("channels not at the head %0d after the playback", head));
        return;
      end
    end while (!done);
  endtask

  // records past the gap cannot be predicted, but the two bands saw the
  // same samples, so their channels must agree record for record
  function automatic void compare_bands(int first, int second, bit [31:0] cut);
    wb_tb_record a[$];
    wb_tb_record b[$];
    foreach (env.scoreboard.received[i]) begin
      wb_tb_record record = env.scoreboard.received[i];
      if (record.channel == first) a.push_back(record);
      if (record.channel == second) b.push_back(record);
    end
    if (a.size() != b.size())
      tb_error($sformatf(
               "channels %0d and %0d read %0d and %0d records", first, second, a.size(), b.size()));
    for (int i = 0; i < a.size() && i < b.size(); i++) begin
      if (!a[i].same_dump(b[i]))
        tb_error($sformatf("bands disagree\n  %s\n  %s", a[i].image(), b[i].image()));
      for (int j = i - 1; j >= 0; j--)
      if (a[j].data == a[i].data) begin
        if (a[i].seq != a[j].seq + 16'd1)
          tb_error($sformatf("sequence %04h after %04h", a[i].seq, a[j].seq));
        break;
      end
    end
    if (a.size() == 0 || a[a.size()-1].blk < cut) tb_error("no record after the gap to compare");
  endfunction
endclass
