// =============================================================================
// wb_test_overflow.svh : ADC FIFO overflow while the core clock is held
// =============================================================================
class wb_test_overflow extends wb_test_reset_adc;
  // longest wait from a drop to the overflow bits, from the end of a hold
  localparam int REPORT_ADC_CYCLES = 14;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int at;
    int holds[$] = '{4000, 4010, 4020, 4030};
    int hold_blocks;
    int dropped;
    int channels[$];
    bit [31:0] head_before;
    bit [31:0] head_end;
    if (!env.load_case()) return;
    case_channels(channels);
    if (channels.size() != 2) begin
      tb_error("the case must hold one channel per band");
      return;
    end
    at = env.adc.blocks() / 4;
    void'($value$plusargs("hold_at_block=%d", at));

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
    expect_read(32'(REG_BAND_STATUS), 32'd0, 32'h0000_000F, "before the hold:");

    // Blocks before the head read here are in the ring and match the model.
    // Later ones may follow a dropped word and are compared across the bands.
    foreach (channels[i]) begin
      env.scoreboard.cut[channels[i]]      = head_before;
      env.scoreboard.soft_cut[channels[i]] = 1'b1;
    end

    // Holds half a block apart in length, so that both odd and even numbers
    // of words are dropped. Each one must be flagged.
    foreach (holds[i]) begin
      hold_blocks += (2 * holds[i]) / (env.adc.period_half * BLOCK_SAMPLES) + 1;
      hold_once(holds[i]);
      wait_lines((at + 1000 * (i + 1)) * BLOCK_SAMPLES);
    end

    // The head counts popped blocks only, so the dropped words are missing
    // from it at the end of the file. A word held in the FIFO is not dropped.
    drain(channels);
    env.master.rd(32'(REG_HEAD_L1), head_end);
    dropped = env.adc.blocks() - int'(head_end);
    tb_note($sformatf(
            "%0d blocks played, head %0d, %0d dropped", env.adc.blocks(), head_end, dropped));
    if (dropped < 1 || dropped > hold_blocks)
      tb_error($sformatf("%0d blocks dropped by holds of %0d blocks", dropped, hold_blocks));
    expect_read(32'(REG_BAND_STATUS), 32'd0, 32'h0000_000F, "after the drain:");
    compare_bands(channels[0], channels[1], head_before);
  endtask

  // core clock held while the ADC keeps writing
  task automatic hold_once(int cycles);
    bit [31:0] head_before;
    bit [31:0] head_after;
    bit [31:0] head_l5;
    bit [31:0] head_late;
    bit [31:0] flags;
    env.master.rd(32'(REG_HEAD_L1), head_before);
    env.irq_error_seen     = 1'b0;
    env.master.hold_cycles = cycles;
    while (env.master.hold_cycles > 0) #(CLK_PS);
    tb_note($sformatf("core clock held %0d cycles from block %0d", cycles, head_before));
    flags = NUM_BANDS > 1 ? 32'h0000_0005 : 32'h0000_0001;

    // the read samples the register a few cycles after the bound
    repeat ((REPORT_ADC_CYCLES * env.adc.period_half + 1) / 2 + 1) #(CLK_PS);
    expect_read(32'(REG_BAND_STATUS), flags, 32'h0000_000F, "report time:");

    // both bands flag the overflow and no gap, and stay aligned
    repeat (40 * BLOCK_SAMPLES * env.adc.period_half / 2) #(CLK_PS);
    // the head can step between two reads, so L5 is read between two of L1
    env.master.rd(32'(REG_HEAD_L1), head_after);
    env.master.rd(32'(REG_HEAD_L5), head_l5);
    env.master.rd(32'(REG_HEAD_L1), head_late);
    if (head_after == head_before) tb_error("capture did not go on after the hold");
    if (NUM_BANDS > 1 && (head_l5 < head_after || head_l5 > head_late || head_late > head_after + 1))
      tb_error($sformatf("HEAD_L1 %0d, HEAD_L5 %0d, HEAD_L1 %0d", head_after, head_l5, head_late));
    expect_read(32'(REG_BAND_STATUS), flags, 32'h0000_000F, "overflow:");
    expect_read(32'(REG_IRQ_STATUS), IRQ_ERROR, IRQ_ERROR, "overflow:");
    repeat (4) #(CLK_PS);
    if (!env.irq_error_seen) tb_error("irq_error did not rise after the overflow");

    // the bits are sticky and clear on a write of one
    env.master.wr(32'(REG_BAND_STATUS), 32'h0000_000F);
    env.master.wr(32'(REG_IRQ_STATUS), IRQ_ERROR);
    expect_read(32'(REG_BAND_STATUS), 32'd0, 32'h0000_000F, "cleared:");
    expect_read(32'(REG_IRQ_STATUS), 32'd0, IRQ_ERROR, "cleared:");
  endtask
endclass
