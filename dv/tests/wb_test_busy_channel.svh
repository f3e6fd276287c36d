// =============================================================================
// wb_test_busy_channel.svh : host requests that meet a running channel
// =============================================================================
class wb_test_busy_channel extends wb_test_base;
  localparam int INFLIGHT_TIMEOUT = 4_000;
  localparam int CODE_WORDS = 256;

  typedef enum {
    HIT_CFG,
    HIT_RATE,
    HIT_DYN,
    HIT_DYN_LAST,
    HIT_LOOP,
    HIT_SEC,
    HIT_ENABLE,
    HIT_SHADOW,
    HIT_CODE
  } hit_e;

  int channels[$];
  int hits[HIT_CODE+1];
  int inflight_hits;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit [31:0] cfg_words[int];
    bit [31:0] sec_words[int];
    bit [31:0] value;
    int stop_block;
    int iteration;
    int inactive;
    if (!env.load_case()) return;
    case_channels(channels);
    if (channels.size() == 0) begin
      tb_error("the case has no records");
      return;
    end
    inactive = NUM_CHANNELS - 1;
    foreach (channels[i])
      if (channels[i] == inactive) begin
        tb_error("the case uses the last channel, which the test keeps inactive");
        return;
      end

    // requests from the start of playback until the script's end phase is near
    fork
      env.script.run();
    join_none
    #(CLK_PS);
    while (!env.script.played && env.script.running) #(CLK_PS);
    wait_lines(32 * BLOCK_SAMPLES);
    stop_block = env.adc.blocks() * 7 / 8;
    foreach (channels[i]) begin
      env.master.rd(chan_addr(channels[i], PAGE_CFG), cfg_words[channels[i]]);
      env.master.rd(chan_addr(channels[i], PAGE_SEC), sec_words[channels[i]]);
    end

    while (env.adc.lines_sampled < stop_block * BLOCK_SAMPLES && !env.adc.finished() &&
           env.script.running) begin
      hit(channels[iteration%channels.size()], hit_e'(iteration % (HIT_CODE + 1)), iteration);
      iteration++;
      // the host-owned rows never change while the channel is active
      if (iteration % 16 == 0)
        foreach (channels[i]) begin
          expect_read(chan_addr(channels[i], PAGE_CFG), cfg_words[channels[i]], '1, "config row:");
          expect_read(chan_addr(channels[i], PAGE_SEC), sec_words[channels[i]], '1,
                      "secondary row:");
        end
      repeat ($urandom_range(400, 20)) #(CLK_PS);
    end

    // a DISABLE of an inactive channel changes nothing (section 8.3)
    expect_write(chan_addr(inactive, PAGE_CMD), CMD_DISABLE, 1'b0);
    expect_read(chan_addr(inactive, PAGE_STATUS), 32'd0, 32'h0000_0F1F, "inactive channel:");

    foreach (hits[k]) begin
      hit_e kind = hit_e'(k);
      tb_note($sformatf("%-12s %0d requests", kind.name(), hits[k]));
    end
    tb_note($sformatf(
            "%0d requests, %0d issued after STATUS read INFLIGHT", iteration, inflight_hits));
    if (inflight_hits == 0) tb_error("no request issued after STATUS read INFLIGHT");
    if (iteration < 2 * (HIT_CODE + 1)) tb_error($sformatf("only %0d requests", iteration));

    while (env.script.running) #(CLK_PS);
    if (!env.script.ended) tb_error("host script stopped before END");
    env.scoreboard.check_state(env.master);
  endtask

  // ---------------------------------------------------------------------------
  // One request, issued as soon as STATUS shows the channel in flight
  // ---------------------------------------------------------------------------
  // Row writes and ENABLE of an active channel are refused and change nothing
  // (sections 5.1 and 5.2). A shadow write without a pending commit and a
  // code RAM write are accepted. The code word written is the word read, so
  // the engine fetches the same chips whichever it gets (section 10).
  task automatic hit(int channel, hit_e kind, int iteration);
    bit [31:0] value;
    bit [31:0] original;
    bit [31:0] code_addr = 32'h2_0000 + 32'(iteration % CODE_WORDS) * 4;
    bit [9:0] offset;
    longint limit = env.master.cycle + INFLIGHT_TIMEOUT;
    int saved_idle = env.master.idle_max;
    string what = $sformatf("%s on channel %0d", kind.name(), channel);

    case (kind)
      HIT_CFG:      offset = PAGE_CFG;
      HIT_RATE:     offset = PAGE_RATE;
      HIT_DYN:      offset = PAGE_DYN;
      HIT_DYN_LAST: offset = 10'(PAGE_DYN + 4 * (DYN_WORDS - 1));
      HIT_LOOP:     offset = PAGE_LOOP;
      HIT_SEC:      offset = PAGE_SEC;
      HIT_SHADOW:   offset = PAGE_SHADOW;
      default:      offset = PAGE_CMD;
    endcase
    if (kind == HIT_CODE) env.master.rd(code_addr, original);
    else if (kind != HIT_ENABLE) env.master.rd(chan_addr(channel, offset), original);

    env.master.idle_max = 0;
    do status(channel, value); while (value[1:0] != OWN_INFLIGHT && env.master.cycle < limit);
    if (value[1:0] == OWN_INACTIVE || value[2]) begin
      tb_error($sformatf("%s: channel not active, STATUS %08h", what, value));
      env.master.idle_max = saved_idle;
      return;
    end
    if (value[1:0] == OWN_INFLIGHT) inflight_hits++;
    hits[kind]++;

    case (kind)
      HIT_ENABLE: expect_write(chan_addr(channel, PAGE_CMD), CMD_ENABLE, 1'b1);
      HIT_SHADOW: expect_write(chan_addr(channel, offset), original, value[3]);
      HIT_CODE:   expect_write(code_addr, original, 1'b0);
      default:    expect_write(chan_addr(channel, offset), ~original, 1'b1);
    endcase
    env.master.idle_max = saved_idle;

    status(channel, value);
    if (value[1:0] == OWN_INACTIVE || value[2])
      tb_error($sformatf("%s: STATUS %08h after the request", what, value));
    if (kind == HIT_CODE) expect_read(code_addr, original, '1, {what, ":"});
    else if (kind inside {HIT_CFG, HIT_SEC, HIT_SHADOW})
      expect_read(chan_addr(channel, offset), original, '1, {what, ":"});
  endtask
endclass
