// =============================================================================
// wb_test_wait_states.svh : wait states per access class under load
// =============================================================================
class wb_test_wait_states extends wb_test_base;
  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int channels[$];
    int spare = NUM_CHANNELS - 1;
    bit [31:0] code_word = 32'h2_0000 + 4 * (CODE_SLOTS * SLOT_WORDS - 1);
    wb_tb_channel refused = new();
    if (!env.load_case()) return;
    case_channels(channels);
    if (env.scoreboard.expects(spare) || channels.size() == 0) begin
      tb_error("the case leaves no spare channel");
      return;
    end

    // a spare channel whose enable is always refused
    refused.cfg.code_len = '0;
    refused.write(env.master, spare);

    fork
      env.script.run();
    join_none
    #(CLK_PS);
    wait_lines(64 * BLOCK_SAMPLES);
    while (env.script.running && !env.adc.finished()) begin
      bit [31:0] value;
      env.master.rd(32'(REG_ID), value);
      env.master.wr(32'(REG_IRQ_MASK), IRQ_RESULT | IRQ_ERROR);
      env.master.rd(chan_addr(channels[0], PAGE_CFG), value);
      env.master.rd(chan_addr(channels[0], PAGE_DYN), value);
      env.master.wr(chan_addr(spare, PAGE_RATE), 32'h0123_4567);
      env.master.rd(chan_addr(spare, PAGE_TRACK), value);
      env.master.rd(chan_addr(channels[0], PAGE_TRACK), value);
      env.master.rd(chan_addr(channels[0], PAGE_TRACK) + 32'(4 * $urandom_range(1, TRACK_WORDS - 1)),
                    value);
      env.master.rd(code_word, value);
      env.master.wr(code_word, value);
      env.master.wr(chan_addr(spare, PAGE_CMD), CMD_ENABLE);
      repeat ($urandom_range(40)) #(CLK_PS);
    end
    while (env.script.running) #(CLK_PS);
    if (!env.script.ended) tb_error("host script stopped before END");
    expect_read(chan_addr(spare, PAGE_STATUS), {20'd0, 4'(CAUSE_CODE_LEN), 8'd0}, 32'h0000_0F03,
                "spare:");

    foreach (env.master.over_bound[i]) if (i < 20) tb_error(env.master.over_bound[i]);
    for (int i = 0; i < NUM_WAIT_CLASSES; i++) begin
      string cls = wait_class(i);
      if (!env.master.accesses.exists(cls)) tb_error($sformatf("no %s access measured", cls));
      else if (env.master.bound[cls] < 0)
        tb_error($sformatf(
                 "%s: %0d wait states measured, no bound in the specification",
                 cls,
                 env.master.max_waits[cls]
                 ));
    end
  endtask
endclass
