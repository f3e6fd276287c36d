// =============================================================================
// wb_test_reset_acq.svh : core resets during an acquisition capture and search
// =============================================================================
class wb_test_reset_acq extends wb_test_base;
  localparam bit [31:0] ACQ_REGS = 32'h3_4000;
  localparam bit [31:0] STATE_MASK = 32'h0000_0007;
  localparam bit [31:0] STATE_IDLE = 32'd0;
  localparam bit [31:0] STATE_CAPTURING = 32'd1;
  localparam bit [31:0] STATE_SEARCHING = 32'd2;
  localparam bit [31:0] STATE_DONE = 32'd3;
  localparam int RESET_CYCLES = 6;
  localparam int CAPTURE_AFTER_BLOCKS = 1000;
  localparam int EXTRA_BLOCKS = 8000;
  localparam int CAPTURE_AHEAD = 64;

  // configuration registers in the order they are written back
  bit [13:0] config_offsets[$];
  bit [31:0] config_words  [$];
  bit [31:0] capture_ctrl;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  function automatic bit [31:0] acq(bit [13:0] offset);
    return ACQ_REGS + 32'(offset);
  endfunction

  virtual task run();
    bit [31:0] start;
    bit [31:0] ctrl_word;
    bit [31:0] head;
    if (!env.load_case()) return;
    repeat (EXTRA_BLOCKS * BLOCK_SAMPLES) env.adc.lines.push_back(4'($urandom));
    for (bit [13:0] offset = ACQ_CTRL; offset <= ACQ_PERIOD; offset += 4)
      config_offsets.push_back(offset);
    for (int word = 0; word < 6; word++) config_offsets.push_back(ACQ_CODE + 14'(4 * word));

    // the script configures a capture and search, starts it and plays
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
    env.master.rd(acq(ACQ_START_BLK), start);
    env.master.rd(32'(REG_CTRL), ctrl_word);
    foreach (config_offsets[i]) begin
      bit [31:0] value;
      env.master.rd(acq(config_offsets[i]), value);
      config_words.push_back(value);
    end
    capture_ctrl = config_words[0];
    if (capture_ctrl[1:0] == 2'b00) begin
      tb_error($sformatf("ACQ_CTRL %08h selects no capture", capture_ctrl));
      return;
    end
    wait_lines((int'(start) + CAPTURE_AFTER_BLOCKS) * BLOCK_SAMPLES);
    expect_read(acq(ACQ_STATUS), STATE_CAPTURING, STATE_MASK, "before the reset:");

    // reset in the capture: IDLE, and no snapshot to search (section 14.4)
    reset_with_status("in the capture");
    write_config(capture_ctrl & ~32'h3);
    expect_write(acq(ACQ_CMD), ACQ_START, 1'b1);
    expect_read(acq(ACQ_STATUS), STATE_IDLE, STATE_MASK, "START after the reset:");

    // a complete capture and search after RUN is set again
    wait_capture_ready();
    env.master.wr(32'(REG_CTRL), ctrl_word);
    env.master.rd(32'(REG_HEAD_L1), head);
    write_config(capture_ctrl);
    env.master.wr(acq(ACQ_START_BLK), head + CAPTURE_AHEAD);
    expect_write(acq(ACQ_CMD), ACQ_START, 1'b0);
    wait_done();
    expect_read(32'(REG_IRQ_STATUS), IRQ_ACQ, IRQ_ACQ, "search done:");
    env.master.wr(32'(REG_IRQ_STATUS), IRQ_ACQ);

    // reset in a search of the held snapshot, which the reset discards
    env.master.wr(acq(ACQ_CTRL), capture_ctrl & ~32'h3);
    expect_write(acq(ACQ_CMD), ACQ_START, 1'b0);
    expect_read(acq(ACQ_STATUS), STATE_SEARCHING, STATE_MASK, "search of the held snapshot:");
    repeat (200) #(CLK_PS);
    reset_with_status("in the search");
    write_config(capture_ctrl & ~32'h3);
    expect_write(acq(ACQ_CMD), ACQ_START, 1'b1);
    expect_read(acq(ACQ_STATUS), STATE_IDLE, STATE_MASK, "START after the second reset:");
    repeat (64) #(CLK_PS);
    expect_read(32'(REG_IRQ_STATUS), 32'd0, IRQ_ACQ | IRQ_ERROR, "after the refused START:");

    env.script.abort = 1'b1;
    env.adc.stop();
  endtask

  // ---------------------------------------------------------------------------
  // Core reset with ACQ_STATUS read in the first cycle after it
  // ---------------------------------------------------------------------------
  // Every acquisition register has no stated reset value, so each reads zero
  // after the reset (section 8.1), and the unit is IDLE (section 14.4).
  task automatic reset_with_status(string what);
    wb_tb_txn first = new(wb_tb_txn::ACCESS, acq(ACQ_STATUS), 1'b0);
    env.wait_idle();
    first.back_to_back = 1'b1;
    env.core_reset(RESET_CYCLES, first);
    if (first.error || first.rdata != 32'd0)
      tb_error($sformatf(
               "%s: first access ACQ_STATUS %08h %s, expected IDLE",
               what,
               first.rdata,
               response(
                   first.error
               )
               ));
    foreach (config_offsets[i])
      expect_read(acq(config_offsets[i]), 32'd0, '1, {what, ": configuration register"});
    for (bit [13:0] offset = ACQ_PEAK_POWER_LO; offset <= ACQ_CYCLES; offset += 4)
      expect_read(acq(offset), 32'd0, '1, {what, ": result register"});
    expect_read(32'(REG_IRQ_STATUS), 32'd0, '1, {what, ": IRQ_STATUS"});
    expect_read(32'(REG_CTRL), 32'd0, '1, {what, ": CTRL"});
    if (env.vif.irq_acq !== 1'b0) tb_error($sformatf("%s: irq_acq high after the reset", what));
    tb_note($sformatf("%s: core reset, ACQ_STATUS %08h in the first cycle", what, first.rdata));
  endtask

  task automatic write_config(bit [31:0] ctrl);
    foreach (config_offsets[i])
      env.master.wr(acq(config_offsets[i]), i == 0 ? ctrl : config_words[i]);
  endtask

  // DONE within a capture and a search of the case's grid
  task automatic wait_done();
    bit [31:0] value;
    longint limit;
    limit = env.master.cycle + longint'(5625 + 2 * CAPTURE_AHEAD) * BLOCK_SAMPLES *
        env.adc.period_half + 400_000;
    do begin
      repeat (64) #(CLK_PS);
      env.master.rd(acq(ACQ_STATUS), value);
    end while ((value & STATE_MASK) != STATE_DONE && (value & STATE_MASK) != 32'd4 &&
               env.master.cycle < limit);
    if ((value & STATE_MASK) != STATE_DONE)
      tb_error($sformatf("ACQ_STATUS %08h, expected DONE", value));
  endtask
endclass
