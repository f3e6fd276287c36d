// =============================================================================
// wb_test_disable.svh : disable of a channel during a visit
// =============================================================================
class wb_test_disable extends wb_test_base;
  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int channels[$];
    int channel;
    int at;
    int dump0;
    int dump1;
    bit [31:0] value;
    bit [31:0] position;
    longint limit;
    if (!env.load_case()) return;
    case_channels(channels);
    if (channels.size() == 0) begin
      tb_error("the case has no records");
      return;
    end
    channel = channels[0];

    // stop between the first and the second dump, so records exist on both
    // sides of the stop
    dump0 = first_dump(channel, 0);
    dump1 = first_dump(channel, 1);
    at = dump1 > dump0 ? (dump0 + dump1) / 2 : env.adc.blocks() / 2;
    void'($value$plusargs("disable_at_block=%d", at));

    fork
      env.script.run();
    join_none
    #(CLK_PS);
    wait_lines(at * BLOCK_SAMPLES);
    env.script.skip[channel] = 1'b1;

    // catch the channel in flight
    env.master.idle_max = 0;
    limit = env.master.cycle + 400_000;
    do begin
      status(channel, value);
      if (env.master.cycle > limit) begin
        tb_error($sformatf("channel %0d never seen in flight", channel));
        return;
      end
    end while (value[1:0] != OWN_INFLIGHT);
    env.master.wr(chan_addr(channel, PAGE_CMD), CMD_DISABLE);
    status(channel, value);
    if (value[1:0] != OWN_INACTIVE && !value[2])
      tb_error($sformatf("status %08h after DISABLE, STOPPING not set", value));
    if (value[1:0] == OWN_INACTIVE) tb_note("channel inactive at the first status read");
    env.master.idle_max = 3;
    wait_inactive(channel, 20_000);
    expect_read(chan_addr(channel, PAGE_STATUS), 32'd0, 32'h0000_0F1F, "stopped:");

    // every record before the stop position, none after it
    env.master.rd(chan_addr(channel, PAGE_DYN), position);
    env.scoreboard.cut[channel] = position;
    tb_note($sformatf("channel %0d stopped at block %0d", channel, position));
    if (dump0 < 0 || position <= dump0) tb_error("no dump before the stop");
    if (dump1 >= 0 && position > dump1) tb_error("the stop came after the second dump");

    while (env.script.running) #(CLK_PS);
    if (!env.script.ended) tb_error("host script stopped before END");
  endtask
endclass
