// =============================================================================
// wb_test_write_read.svh : register read in the data phase of its write
// =============================================================================
class wb_test_write_read extends wb_test_base;
  localparam bit [31:0] CTRL_MASK = (NUM_BANDS > 1) ? 32'h0000_001F : 32'h0000_0007;

  int pairs;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit [31:0] value;
    bit [31:0] gap_bits = (NUM_BANDS > 1) ? 32'h0000_000A : 32'h0000_0002;
    bit [31:0] ready_words[4];
    bit [31:0] ready_regs[4] = '{
        32'(REG_TRACK_READY_LO),
        32'(REG_TRACK_READY_HI),
        32'(REG_DATA_READY_LO),
        32'(REG_DATA_READY_HI)
    };
    int channel = NUM_CHANNELS - 1;
    if (!env.load_case()) return;

    // The case leaves a worst lag, ready bits and IRQ_STATUS.RESULT set,
    // because nothing reads its records. They are checked by other tests.
    env.scoreboard.ignore = 1'b1;
    env.collector.enabled = 1'b0;
    env.run_script();
    env.master.wr(32'(REG_IRQ_MASK), 32'd0);
    env.adc.stop();

    // an ADC reset while RUN is set leaves a gap in both bands
    fork
      env.adc.reset_pulse(8);
    join_none
    while (env.adc.vif.adc_rst_n) #(CLK_PS);
    while (!env.adc.vif.adc_rst_n) #(CLK_PS);
    repeat (40 * env.adc.period_half) #(CLK_PS);
    expect_read(32'(REG_BAND_STATUS), gap_bits, 32'h0000_000F, "gap:");
    expect_read(32'(REG_ACTIVE_LO), 32'd0, '1, "after the case:");
    expect_read(32'(REG_ACTIVE_HI), 32'd0, '1, "after the case:");

    // ---------------------------------------------------------------------------
    // Read-write registers: the written value
    // ---------------------------------------------------------------------------
    pair(32'(REG_CTRL), 32'h0000_0015, 32'h0000_0015 & CTRL_MASK, '1, "CTRL");
    pair(32'(REG_CTRL), 32'h0000_000A, 32'h0000_000A & CTRL_MASK, '1, "CTRL");
    pair(32'(REG_THRESHOLD), 32'd7, 32'd7, '1, "THRESHOLD");
    pair(32'(REG_THRESHOLD), 32'd64, 32'd64, '1, "THRESHOLD");
    pair(32'(REG_IRQ_MASK), 32'h0000_0005, 32'h0000_0005, '1, "IRQ_MASK");
    pair(32'(REG_IRQ_MASK), 32'h0000_000A, 32'h0000_000A, '1, "IRQ_MASK");
    pair(32'(REG_IF_L1), 32'h1234_5678, 32'h1234_5678, '1, "IF_L1");
    pair(32'(REG_IF_L1), 32'hFEDC_BA98, 32'hFEDC_BA98, '1, "IF_L1");
    pair(32'(REG_IF_L5), 32'h0BAD_F00D, (NUM_BANDS > 1) ? 32'h0BAD_F00D : 32'd0, '1, "IF_L5");
    pair(32'(REG_IF_L5), 32'hC0DE_0001, (NUM_BANDS > 1) ? 32'hC0DE_0001 : 32'd0, '1, "IF_L5");

    // ---------------------------------------------------------------------------
    // Write-one-to-clear registers: the bits written as one are clear
    // ---------------------------------------------------------------------------
    env.master.rd(32'(REG_BAND_STATUS), value);
    if ((value & 32'h0000_0002) == 0) tb_error("no L1 gap bit to clear");
    pair(32'(REG_BAND_STATUS), 32'h0000_0002, value & ~32'h0000_0002, '1, "BAND_STATUS");
    pair(32'(REG_BAND_STATUS), 32'h0000_000F, 32'd0, '1, "BAND_STATUS");

    env.master.rd(32'(REG_IRQ_STATUS), value);
    if ((value & (IRQ_RESULT | IRQ_ERROR)) != (IRQ_RESULT | IRQ_ERROR))
      tb_error($sformatf("IRQ_STATUS %08h, RESULT and ERROR expected before the clear", value));
    pair(32'(REG_IRQ_STATUS), IRQ_ERROR, value & ~IRQ_ERROR, '1, "IRQ_STATUS");
    pair(32'(REG_IRQ_STATUS), 32'h0000_000F, 32'd0, '1, "IRQ_STATUS");

    foreach (ready_regs[i]) env.master.rd(ready_regs[i], ready_words[i]);
    if (ready_words[0] == 0) tb_error("no tracking ready bit to clear");
    foreach (ready_regs[i]) begin
      bit [31:0] first = ready_words[i] & -ready_words[i];
      if (first != 0)
        pair(ready_regs[i], first, ready_words[i] & ~first, '1, "ready register, one bit");
      pair(ready_regs[i], 32'hFFFF_FFFF, 32'd0, '1, "ready register, all bits");
    end

    // ---------------------------------------------------------------------------
    // WORST_LAG: the largest lag since the write, zero with no channel active
    // ---------------------------------------------------------------------------
    env.master.rd(32'(REG_WORST_LAG), value);
    if (value == 0) tb_error("WORST_LAG is zero before the clear");
    pair(32'(REG_WORST_LAG), 32'd0, 32'd0, '1, "WORST_LAG");

    // ---------------------------------------------------------------------------
    // A row word of an inactive channel
    // ---------------------------------------------------------------------------
    pair(chan_addr(channel, PAGE_CFG) + 4, 32'h5A5A_0F0F, 32'h5A5A_0F0F, '1, "CFG word 1");
    pair(chan_addr(channel, PAGE_CFG) + 4, 32'hA5A5_F0F0, 32'hA5A5_F0F0, '1, "CFG word 1");

    // ---------------------------------------------------------------------------
    // ACTIVE read in the data phase of an ENABLE and of a DISABLE
    // ---------------------------------------------------------------------------
    active_after(channel);

    tb_note($sformatf("%0d write and read pairs", pairs));
  endtask

  // The channel starts far ahead of the head, so it waits IDLE with no visit
  // and no write-back. An ENABLE has made the channel IDLE, or left it
  // INACTIVE when refused, by the end of its wait states, and a read of
  // ACTIVE just after it shows that state (section 5.1). A DISABLE sets
  // STOPPING at once and the channel becomes INACTIVE after it (section 5.4),
  // so ACTIVE and STATUS are read one after the other in both orders, and a
  // channel once shown INACTIVE must not be shown active by the later read.
  task automatic active_after(int channel);
    wb_tb_channel rows = new();
    bit [31:0] head;
    bit [31:0] active_addr = 32'(channel < 32 ? REG_ACTIVE_LO : REG_ACTIVE_HI);
    bit [31:0] bit_mask = 32'(1) << (channel % 32);
    env.master.rd(32'(REG_HEAD_L1), head);
    rows.dyn.blk_pos = head + 32'd1024;
    rows.write(env.master, channel);
    pair_command(channel, CMD_ENABLE, active_addr, bit_mask, bit_mask, "ACTIVE after ENABLE");
    expect_read(chan_addr(channel, PAGE_STATUS), 32'(OWN_IDLE), 32'h0000_0F07, "after ENABLE:");
    disable_reads(channel, active_addr, bit_mask, 1'b1);
    expect_write(chan_addr(channel, PAGE_CMD), CMD_ENABLE, 1'b0);
    disable_reads(channel, active_addr, bit_mask, 1'b0);
    expect_read(chan_addr(channel, PAGE_STATUS), 32'(OWN_INACTIVE), 32'h0000_0F07,
                "after DISABLE:");

    rows.cfg.code_len = '0;
    rows.write(env.master, channel);
    pair_command(channel, CMD_ENABLE, active_addr, 32'd0, bit_mask, "ACTIVE after a refused ENABLE");
    expect_read(chan_addr(channel, PAGE_STATUS), {20'd0, 4'(CAUSE_CODE_LEN), 8'd0}, 32'h0000_0F07,
                "after a refused ENABLE:");
  endtask

  // DISABLE, then ACTIVE and STATUS back to back in the given order
  task automatic disable_reads(int channel, bit [31:0] active_addr, bit [31:0] bit_mask,
                               bit active_first);
    wb_tb_txn stop = new(wb_tb_txn::ACCESS, chan_addr(channel, PAGE_CMD), 1'b1, CMD_DISABLE);
    wb_tb_txn state = new(wb_tb_txn::ACCESS, chan_addr(channel, PAGE_STATUS), 1'b0);
    wb_tb_txn active = new(wb_tb_txn::ACCESS, active_addr, 1'b0);
    bit shown_active;
    bit shown_inactive;
    state.back_to_back  = 1'b1;
    active.back_to_back = 1'b1;
    env.wait_idle();
    env.master.queue.push_back(stop);
    env.master.queue.push_back(active_first ? active : state);
    env.master.queue.push_back(active_first ? state : active);
    while (!state.done || !active.done) #(CLK_PS);
    pairs++;
    shown_active   = (active.rdata & bit_mask) != 0;
    shown_inactive = state.rdata[1:0] == OWN_INACTIVE && !state.rdata[2];
    tb_note($sformatf(
            "DISABLE, then %s: ACTIVE %08h, STATUS %08h",
            active_first ? "ACTIVE and STATUS" : "STATUS and ACTIVE",
            active.rdata,
            state.rdata
            ));
    if (stop.error || state.error || active.error)
      tb_error("DISABLE, ACTIVE and STATUS: an ERROR response");
    else if (active_first && !shown_active && !shown_inactive)
      tb_error($sformatf("ACTIVE clear after a DISABLE, and STATUS %08h read after it", state.rdata));
    else if (!active_first && shown_inactive && shown_active)
      tb_error($sformatf("STATUS %08h after a DISABLE, and ACTIVE %08h read after it", state.rdata,
                         active.rdata));
  endtask

  // a channel command with a read of another register queued behind it
  task automatic pair_command(int channel, bit [31:0] command, bit [31:0] addr, bit [31:0] want,
                              bit [31:0] mask, string what);
    wb_tb_txn write = new(wb_tb_txn::ACCESS, chan_addr(channel, PAGE_CMD), 1'b1, command);
    wb_tb_txn read = new(wb_tb_txn::ACCESS, addr, 1'b0);
    read.back_to_back = 1'b1;
    env.wait_idle();
    env.master.queue.push_back(write);
    env.master.queue.push_back(read);
    while (!read.done) #(CLK_PS);
    pairs++;
    if (read.addr_cycle != write.addr_cycle + 1)
      tb_error($sformatf(
               "%s: read address phase in cycle %0d, command in %0d",
               what,
               read.addr_cycle,
               write.addr_cycle
               ));
    if (write.error || read.error)
      tb_error($sformatf(
               "%s: command %s, read %s", what, response(write.error), response(read.error)));
    else if ((read.rdata & mask) != (want & mask))
      tb_error($sformatf(
               "%s: read %05h = %08h at once, expected %08h under mask %08h",
               what,
               addr[17:0],
               read.rdata,
               want,
               mask
               ));
  endtask

  // The read is queued with the write and follows it with no idle cycle, so
  // its address phase is the write's data phase.
  task automatic pair(bit [31:0] addr, bit [31:0] data, bit [31:0] want, bit [31:0] mask,
                      string what);
    wb_tb_txn write = new(wb_tb_txn::ACCESS, addr, 1'b1, data);
    wb_tb_txn read = new(wb_tb_txn::ACCESS, addr, 1'b0);
    read.back_to_back = 1'b1;
    env.wait_idle();
    env.master.queue.push_back(write);
    env.master.queue.push_back(read);
    while (!read.done) #(CLK_PS);
    pairs++;
    if (read.addr_cycle != write.addr_cycle + 1)
      tb_error($sformatf(
               "%s: read address phase in cycle %0d, write in %0d",
               what,
               read.addr_cycle,
               write.addr_cycle
               ));
    if (write.error || read.error)
      tb_error($sformatf(
               "%s: write %s, read %s", what, response(write.error), response(read.error)));
    else if ((read.rdata & mask) != (want & mask))
      tb_error($sformatf(
               "%s: write %05h = %08h, read at once %08h, expected %08h",
               what,
               addr[17:0],
               data,
               read.rdata,
               want
               ));
  endtask
endclass
