// =============================================================================
// wb_test_acq_gap.svh : ADC gap and ABORT during acquisition
// =============================================================================
class wb_test_acq_gap extends wb_test_base;
  localparam bit [31:0] ACQ_BASE = 32'h3_4000;
  localparam bit [31:0] STATE_MASK = 32'h0000_0007;
  localparam bit [31:0] CAUSE_MASK = 32'h0000_00F0;
  localparam bit [31:0] STATE_IDLE = 32'd0;
  localparam bit [31:0] STATE_CAPTURING = 32'd1;
  localparam bit [31:0] STATE_SEARCHING = 32'd2;
  localparam bit [31:0] STATE_DONE = 32'd3;
  localparam bit [31:0] STATE_ERROR = 32'd4;
  localparam bit [31:0] CAUSE_GAP = 32'h0000_0010;
  localparam int GAP_AFTER_BLOCKS = 1000;
  localparam int EXTRA_BLOCKS = 6000;
  localparam int ERROR_TIMEOUT = 20_000;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  function automatic bit [31:0] acq(bit [13:0] offset);
    return ACQ_BASE + 32'(offset);
  endfunction

  // DONE within a capture and a search of the case's grid
  task automatic wait_done();
    bit [31:0] value;
    longint limit;
    limit = env.master.cycle + longint'(5625 + 64) * BLOCK_SAMPLES * env.adc.period_half + 400_000;
    do begin
      repeat (64) #(CLK_PS);
      env.master.rd(acq(ACQ_STATUS), value);
    end while ((value & STATE_MASK) != STATE_DONE && (value & STATE_MASK) != STATE_ERROR &&
               env.master.cycle < limit);
    if ((value & (STATE_MASK | CAUSE_MASK)) != STATE_DONE)
      tb_error($sformatf("ACQ_STATUS %08h, expected DONE", value));
  endtask

  virtual task run();
    bit [31:0] start;
    bit [31:0] head;
    bit [31:0] value;
    longint limit;
    if (!env.load_case()) return;

    // random samples after the file, for a second capture after the gap
    repeat (EXTRA_BLOCKS * BLOCK_SAMPLES) env.adc.lines.push_back(4'($urandom));

    // the script configures the search, starts it and plays the samples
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
    wait_lines((int'(start) + GAP_AFTER_BLOCKS) * BLOCK_SAMPLES);
    expect_read(acq(ACQ_STATUS), STATE_CAPTURING, STATE_MASK, "before the gap:");

    // ADC reset in the middle of the capture
    fork
      env.adc.reset_pulse(48);
    join_none
    while (env.adc.vif.adc_rst_n) #(CLK_PS);
    while (!env.adc.vif.adc_rst_n) #(CLK_PS);
    limit = env.master.cycle + ERROR_TIMEOUT;
    do begin
      repeat (16) #(CLK_PS);
      env.master.rd(acq(ACQ_STATUS), value);
    end while ((value & STATE_MASK) == STATE_CAPTURING && env.master.cycle < limit);
    if ((value & (STATE_MASK | CAUSE_MASK)) != (STATE_ERROR | CAUSE_GAP))
      tb_error($sformatf("ACQ_STATUS %08h after the gap, expected ERROR with cause gap", value));
    expect_read(32'(REG_IRQ_STATUS), IRQ_ERROR, IRQ_ERROR | IRQ_ACQ, "after the gap:");
    if (!env.irq_error_seen) tb_error("irq_error did not rise after the gap");
    if (env.vif.irq_acq !== 1'b0) tb_error("irq_acq high after a search that ended in ERROR");
    expect_read(32'(REG_BAND_STATUS), NUM_BANDS > 1 ? 32'h0000_000A : 32'h0000_0002, 32'h0000_000F,
                "after the gap:");
    env.master.wr(32'(REG_BAND_STATUS), 32'h0000_000F);
    env.master.wr(32'(REG_IRQ_STATUS), IRQ_ERROR | IRQ_ACQ);

    // the broken capture leaves no snapshot to search
    expect_write(acq(ACQ_CTRL), 32'd0, 1'b0);
    expect_write(acq(ACQ_CMD), ACQ_START, 1'b1);
    expect_read(acq(ACQ_STATUS), STATE_ERROR, STATE_MASK, "refused START:");

    // a new capture completes
    env.master.rd(32'(REG_HEAD_L1), head);
    expect_write(acq(ACQ_START_BLK), head + 32'd64, 1'b0);
    expect_write(acq(ACQ_CTRL), 32'd1, 1'b0);
    expect_write(acq(ACQ_CMD), ACQ_START, 1'b0);
    wait_done();
    expect_read(32'(REG_IRQ_STATUS), IRQ_ACQ, IRQ_ACQ | IRQ_ERROR, "second capture:");
    env.master.wr(32'(REG_IRQ_STATUS), IRQ_ACQ);

    // an aborted search keeps the snapshot, an aborted capture does not
    expect_write(acq(ACQ_CTRL), 32'd0, 1'b0);
    expect_write(acq(ACQ_CMD), ACQ_START, 1'b0);
    expect_read(acq(ACQ_STATUS), STATE_SEARCHING, STATE_MASK, "search:");
    expect_write(acq(ACQ_CMD), ACQ_START, 1'b1);
    expect_write(acq(ACQ_HYP_COUNT), 32'd1, 1'b1);
    expect_write(acq(ACQ_CMD), ACQ_ABORT, 1'b0);
    expect_read(acq(ACQ_STATUS), STATE_IDLE, STATE_MASK, "search aborted:");
    expect_write(acq(ACQ_CMD), ACQ_START, 1'b0);
    wait_done();
    env.master.wr(32'(REG_IRQ_STATUS), IRQ_ACQ);
    env.master.rd(32'(REG_HEAD_L1), head);
    expect_write(acq(ACQ_START_BLK), head + 32'd64, 1'b0);
    expect_write(acq(ACQ_CTRL), 32'd1, 1'b0);
    expect_write(acq(ACQ_CMD), ACQ_START, 1'b0);
    expect_read(acq(ACQ_STATUS), STATE_CAPTURING, STATE_MASK, "capture:");
    expect_write(acq(ACQ_CMD), ACQ_ABORT, 1'b0);
    expect_read(acq(ACQ_STATUS), STATE_IDLE, STATE_MASK, "capture aborted:");
    expect_write(acq(ACQ_CTRL), 32'd0, 1'b0);
    expect_write(acq(ACQ_CMD), ACQ_START, 1'b1);
    repeat (64) #(CLK_PS);
    expect_read(32'(REG_IRQ_STATUS), 32'd0, IRQ_ACQ | IRQ_ERROR, "after the aborts:");
    env.script.abort = 1'b1;
    env.adc.stop();
  endtask
endclass
