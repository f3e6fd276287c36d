// =============================================================================
// wb_test_reset_adc_mid.svh : ADC resets in mid-traffic, one access after each
// =============================================================================
class wb_test_reset_adc_mid extends wb_test_reset_adc;
  localparam int RESET_RISES = 96;
  localparam int RESUME_BLOCKS = 40;

  typedef enum {
    FIRST_CTRL_READ,
    FIRST_RUN_WRITE,
    FIRST_STATUS,
    FIRST_ROW_WRITE,
    FIRST_ADC_STATUS
  } first_e;

  int        channels       [$];
  bit [31:0] ctrl_word;
  bit [31:0] other_formats;
  bit [31:0] cfg_words[int];
  bit [31:0] first_cut;
  bit [31:0] last_cut;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int rounds = FIRST_ADC_STATUS + 1;
    if (!env.load_case()) return;
    case_channels(channels);
    if (channels.size() == 0) begin
      tb_error("the case has no records");
      return;
    end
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

    // RUN with other formats, which a refused write must not leave behind
    env.master.rd(32'(REG_CTRL), ctrl_word);
    if (!(ctrl_word & CTRL_RUN)) tb_error($sformatf("CTRL %08h, RUN expected", ctrl_word));
    other_formats = 32'(CTRL_RUN) | 32'(((ctrl_word[2:1] + 2'd1) % 3) << 1);
    if (NUM_BANDS > 1) other_formats |= 32'(((ctrl_word[4:3] + 2'd1) % 3) << 3);
    foreach (channels[i]) env.master.rd(chan_addr(channels[i], PAGE_CFG), cfg_words[channels[i]]);

    for (int round = 0; round < rounds; round++) begin
      wait_lines(env.adc.blocks() * (round + 1) / (rounds + 2) * BLOCK_SAMPLES);
      reset_round(first_e'(round));
    end

    drain(channels);
    if (NUM_BANDS > 1 && channels.size() == 2) compare_bands(channels[0], channels[1], last_cut);
    else check_sequences(last_cut);
  endtask

  // ---------------------------------------------------------------------------
  // One ADC reset while the channels run
  // ---------------------------------------------------------------------------
  task automatic reset_round(first_e step);
    bit [31:0] head_during;
    bit [31:0] head_late;
    bit [31:0] head_after;
    bit [31:0] head_l5;
    bit [31:0] value;
    bit [31:0] gap_bits = NUM_BANDS > 1 ? 32'h0000_000A : 32'h0000_0002;
    int channel = channels[0];
    string what = step.name();
    wb_tb_txn first;

    fork
      env.adc.reset_pulse(RESET_RISES);
    join_none
    while (env.adc.vif.adc_rst_n) #(CLK_PS);
    // past the opening edge of the RUN window (section 3.4)
    repeat (6 * env.adc.period_half) #(CLK_PS);
    env.master.rd(32'(REG_HEAD_L1), head_during);
    if (step == FIRST_CTRL_READ) begin
      first_cut = head_during;
      foreach (channels[i]) begin
        env.scoreboard.cut[channels[i]]      = head_during;
        env.scoreboard.soft_cut[channels[i]] = 1'b1;
      end
    end
    last_cut = head_during;

    // the slave works normally, except for RUN (sections 3.3 and 3.4). No
    // record read may be queued ahead of the first access after the reset.
    env.collector.enabled = 1'b0;
    while (env.collector.busy) #(CLK_PS);
    expect_read(32'(REG_ADC_STATUS), 32'd0, CAPTURE_READY, {what, ": in the ADC reset"});
    expect_write(32'(REG_CTRL), other_formats, 1'b1);
    expect_read(32'(REG_CTRL), ctrl_word, '1, {what, ": refused RUN in the ADC reset"});
    foreach (channels[i]) expect_active(channels[i], {what, ": in the ADC reset"});
    expect_write(chan_addr(channel, PAGE_CFG), cfg_words[channel], 1'b1);
    env.master.rd(32'(REG_HEAD_L1), head_late);
    if (head_late != head_during)
      tb_error($sformatf(
               "%s: head moved from %0d to %0d in the ADC reset", what, head_during, head_late));
    if (env.adc.vif.adc_rst_n !== 1'b0)
      tb_error($sformatf("%s: the accesses outlasted the ADC reset", what));

    // the access in the first clk cycle after the reset ends
    wait_adc_reset_end();
    case (step)
      FIRST_CTRL_READ: first = new(wb_tb_txn::ACCESS, 32'(REG_CTRL), 1'b0);
      FIRST_RUN_WRITE: first = new(wb_tb_txn::ACCESS, 32'(REG_CTRL), 1'b1, other_formats);
      FIRST_STATUS: first = new(wb_tb_txn::ACCESS, chan_addr(channel, PAGE_STATUS), 1'b0);
      FIRST_ROW_WRITE:
      first = new(wb_tb_txn::ACCESS, chan_addr(channel, PAGE_CFG), 1'b1, cfg_words[channel]);
      default: first = new(wb_tb_txn::ACCESS, 32'(REG_ADC_STATUS), 1'b0);
    endcase
    first.back_to_back   = 1'b1;
    env.master.idle_left = 0;
    env.master.run_txn(first);
    env.collector.enabled = 1'b1;
    case (step)
      FIRST_CTRL_READ: begin
        if (first.error || first.rdata != ctrl_word)
          tb_error(
              $sformatf(
              "%s: CTRL %08h %s, expected %08h", what, first.rdata, response(first.error), ctrl_word
              ));
      end
      FIRST_RUN_WRITE: begin
        if (!first.error) tb_error($sformatf("%s: RUN got OKAY before CAPTURE_READY", what));
        expect_read(32'(REG_CTRL), ctrl_word, '1, {what, ": refused RUN"});
      end
      FIRST_STATUS: begin
        if (first.error || first.rdata[1:0] == OWN_INACTIVE || first.rdata[2])
          tb_error($sformatf(
                   "%s: STATUS %08h %s, expected an active channel",
                   what,
                   first.rdata,
                   response(
                       first.error
                   )
                   ));
      end
      FIRST_ROW_WRITE: begin
        if (!first.error) tb_error($sformatf("%s: row write of an active channel got OKAY", what));
      end
      default: begin
        if (first.error || (first.rdata & CAPTURE_READY))
          tb_error($sformatf(
                   "%s: ADC_STATUS %08h %s, expected CAPTURE_READY clear",
                   what,
                   first.rdata,
                   response(
                       first.error
                   )
                   ));
      end
    endcase
    tb_note($sformatf(
            "%s: ADC reset at head %0d, first access %05h %s",
            what,
            head_during,
            first.addr[17:0],
            response(
                first.error
            )
            ));

    // capture resumes with RUN still set, the gap is flagged once more
    wait_capture_ready();
    repeat (RESUME_BLOCKS * BLOCK_SAMPLES * env.adc.period_half / 2) #(CLK_PS);
    env.master.rd(32'(REG_HEAD_L1), head_after);
    if (head_after == head_during) tb_error($sformatf("%s: capture did not resume", what));
    if (NUM_BANDS > 1) begin
      env.master.rd(32'(REG_HEAD_L5), head_l5);
      if (head_l5 != head_after)
        tb_error($sformatf("%s: HEAD_L1 %0d, HEAD_L5 %0d", what, head_after, head_l5));
    end
    expect_read(32'(REG_CTRL), ctrl_word, '1, {what, ": CTRL after the ADC reset"});
    expect_read(32'(REG_BAND_STATUS), gap_bits, 32'h0000_000F, {what, ": gap"});
    expect_read(32'(REG_IRQ_STATUS), IRQ_ERROR, IRQ_ERROR, {what, ": gap"});
    if (env.vif.irq_error !== 1'b1) tb_error($sformatf("%s: irq_error low after the gap", what));
    foreach (channels[i]) expect_active(channels[i], {what, ": after the ADC reset"});
    env.master.wr(32'(REG_BAND_STATUS), 32'h0000_000F);
    env.master.wr(32'(REG_IRQ_STATUS), IRQ_ERROR);
    expect_read(32'(REG_BAND_STATUS), 32'd0, 32'h0000_000F, {what, ": cleared"});
    expect_read(32'(REG_IRQ_STATUS), 32'd0, IRQ_ERROR, {what, ": cleared"});
  endtask

  task automatic expect_active(int channel, string what);
    bit [31:0] value;
    status(channel, value);
    if (value[1:0] == OWN_INACTIVE || value[2])
      tb_error($sformatf("%s: channel %0d STATUS %08h, expected active", what, channel, value));
  endtask

  // returns in the clk cycle after the adc_clk edge that first sees the
  // reset released
  task automatic wait_adc_reset_end();
    while (env.adc.vif.adc_rst_n !== 1'b1) #(CLK_PS);
    @(posedge env.adc.vif.adc_clk);
  endtask

  // ---------------------------------------------------------------------------
  // One band only: the records past the gaps follow on in sequence
  // ---------------------------------------------------------------------------
  function automatic void check_sequences(bit [31:0] cut);
    foreach (channels[c])
    for (int data = 0; data < 2; data++) begin
      wb_tb_record stream[$];
      foreach (env.scoreboard.received[i])
      if (env.scoreboard.received[i].channel == channels[c] &&
          env.scoreboard.received[i].data == data)
        stream.push_back(env.scoreboard.received[i]);
      for (int i = 1; i < stream.size(); i++)
      if (stream[i].seq != stream[i-1].seq + 16'd1)
        tb_error(
            $sformatf(
            "channel %0d: sequence %04h after %04h", channels[c], stream[i].seq, stream[i-1].seq));
      if (data == 0 && (stream.size() == 0 || stream[stream.size()-1].blk < cut))
        tb_error($sformatf("channel %0d: no record after the last gap", channels[c]));
    end
  endfunction
endclass
