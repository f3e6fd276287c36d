// =============================================================================
// wb_test_adc_stopped.svh : ADC reset with RUN clear, then a new RUN
// =============================================================================
class wb_test_adc_stopped extends wb_test_base;
  localparam int RESET_RISES = 24;
  localparam int SETTLE_BLOCKS = 6;

  typedef enum {
    RESET_AFTER_STOP,
    RESET_AT_CLEAR
  } round_e;

  int        channels  [$];
  bit [31:0] ctrl_word;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int rounds = RESET_AT_CLEAR + 1;
    if (!env.load_case()) return;
    case_channels(channels);
    if (channels.size() == 0) begin
      tb_error("the case has no records");
      return;
    end

    // The whole script runs, and the test holds it between two of its reads
    // for each round. Every record is then checked against the model.
    fork
      env.run_script();
    join_none
    #(CLK_PS);
    while (!env.script.played || !env.master.ctrl_value[0]) #(CLK_PS);
    env.master.rd(32'(REG_CTRL), ctrl_word);
    if (!(ctrl_word & CTRL_RUN)) tb_error($sformatf("CTRL %08h, RUN expected", ctrl_word));

    for (int round = 0; round < rounds; round++) begin
      // mid-block, so that the stop ends a block and the reset cuts one
      wait_lines(env.adc.blocks() * (round + 1) / (rounds + 1) * BLOCK_SAMPLES + 5 - 2 * round);
      env.script.pause++;
      stop_round(round_e'(round));
      env.script.pause--;
    end
    while (env.script.running) #(64 * CLK_PS);
    if (env.irq_error_seen) tb_error("irq_error rose, though no gap may be flagged");
  endtask

  // ---------------------------------------------------------------------------
  // RUN clear, an ADC reset, a new RUN
  // ---------------------------------------------------------------------------
  task automatic stop_round(round_e step);
    string what = step.name();
    bit [31:0] stop_head;
    bit [31:0] head;
    bit [31:0] value;
    int lines_at_clear;
    int low;
    int high;

    // Capture ends at a block boundary. Section 4.2 gives no latency for the
    // stop, so the last block may hold any sample up to the third adc_clk
    // rise after RUN clears, the one at which the cleared enable has passed
    // its synchronizer with the extra edge of silicon. An ADC reset at the
    // second rise drops the block in progress.
    env.master.wr(32'(REG_CTRL), ctrl_word & ~32'(CTRL_RUN));
    lines_at_clear = env.adc.lines_sampled;
    if (step == RESET_AT_CLEAR) begin
      low  = lines_at_clear / BLOCK_SAMPLES;
      high = (lines_at_clear + 1) / BLOCK_SAMPLES;
    end else begin
      low  = (lines_at_clear + BLOCK_SAMPLES - 1) / BLOCK_SAMPLES;
      high = (lines_at_clear + 3 + BLOCK_SAMPLES - 1) / BLOCK_SAMPLES;
      settle(what);
      env.master.rd(32'(REG_HEAD_L1), stop_head);
    end
    fork
      env.adc.reset_pulse(RESET_RISES);
    join_none
    while (env.adc.vif.adc_rst_n) #(CLK_PS);

    // in the reset: no capture, RUN refused, the head and CTRL kept
    repeat (6 * env.adc.period_half) #(CLK_PS);
    expect_read(32'(REG_ADC_STATUS), 32'd0, CAPTURE_READY, {what, ": in the ADC reset"});
    expect_write(32'(REG_CTRL), ctrl_word, 1'b1);
    expect_read(32'(REG_CTRL), ctrl_word & ~32'(CTRL_RUN), '1, {what, ": refused RUN"});
    while (env.adc.vif.adc_rst_n !== 1'b1) #(CLK_PS);
    wait_capture_ready();
    if (step == RESET_AT_CLEAR) env.master.rd(32'(REG_HEAD_L1), stop_head);
    settle(what);
    expect_read(32'(REG_HEAD_L1), stop_head, '1, {what, ": head after the ADC reset"});
    if (NUM_BANDS > 1) expect_read(32'(REG_HEAD_L5), stop_head, '1, {what, ": HEAD_L5"});
    if (stop_head < low || stop_head > high)
      tb_error($sformatf(
               "%s: capture stopped at block %0d, RUN cleared after %0d samples (blocks %0d to %0d)",
               what,
               stop_head,
               lines_at_clear,
               low,
               high
               ));

    // capture was not enabled, so no gap (sections 3.3 and 4.4)
    expect_read(32'(REG_BAND_STATUS), 32'd0, 32'h0000_000F, {what, ": no gap"});
    expect_read(32'(REG_IRQ_STATUS), 32'd0, IRQ_ERROR, {what, ": no gap"});
    foreach (channels[i]) begin
      status(channels[i], value);
      if (value[1:0] == OWN_INACTIVE || value[2])
        tb_error($sformatf("%s: channel %0d STATUS %08h, expected active", what, channels[i], value
                 ));
    end

    // The counter starts at zero only after a core reset, so the first block
    // after the new RUN is the stopped head, and it must hold the file's
    // samples of that block for the model's records to match.
    env.adc.resume(int'(stop_head) * BLOCK_SAMPLES);
    env.master.wr(32'(REG_CTRL), ctrl_word);
    env.adc.wait_lines((int'(stop_head) + 2) * BLOCK_SAMPLES);
    repeat (4 * env.adc.period_half) #(CLK_PS);
    env.master.rd(32'(REG_HEAD_L1), head);
    if (head < stop_head + 1 || head > stop_head + 3)
      tb_error($sformatf(
               "%s: head %0d two blocks after the new RUN from block %0d", what, head, stop_head));
    tb_note($sformatf(
            "%s: RUN cleared after %0d samples, capture stopped at block %0d, resumed there",
            what,
            lines_at_clear,
            stop_head
            ));
  endtask

  // the head no longer moves
  task automatic settle(string what);
    bit [31:0] head_then;
    bit [31:0] head_now;
    for (int attempt = 0; attempt < 8; attempt++) begin
      env.master.rd(32'(REG_HEAD_L1), head_then);
      repeat (SETTLE_BLOCKS * 4 * env.adc.period_half) #(CLK_PS);
      env.master.rd(32'(REG_HEAD_L1), head_now);
      if (head_now == head_then) return;
    end
    tb_error($sformatf("%s: the head still moves with RUN clear, at block %0d", what, head_now));
  endtask
endclass
