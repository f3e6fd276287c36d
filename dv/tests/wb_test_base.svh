// =============================================================================
// wb_test_base.svh : common part of the top-level tests
// =============================================================================
class wb_test_base;
  wb_tb_env env;

  function new(wb_tb_env env);
    this.env = env;
  endfunction

  virtual task run();
    tb_error("test has no body");
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic expect_read(bit [31:0] addr, bit [31:0] want, bit [31:0] mask = '1,
                             string what = "");
    bit [31:0] value;
    env.master.rd(addr, value);
    if ((value & mask) != (want & mask))
      tb_error($sformatf(
               "%s read %05h = %08h, expected %08h under mask %08h", what, addr, value, want, mask
               ));
  endtask

  task automatic expect_write(bit [31:0] addr, bit [31:0] data, bit error_wanted,
                              bit [2:0] size = 3'd2);
    bit error;
    env.master.write(addr, data, error, size);
    if (error != error_wanted)
      tb_error($sformatf("write %05h = %08h size %0d got %s", addr, data, size, response(error)));
  endtask

  task automatic expect_read_error(bit [31:0] addr, bit [2:0] size = 3'd2);
    bit [31:0] value;
    bit error;
    env.master.read(addr, value, error, size);
    if (!error) tb_error($sformatf("read %05h size %0d got OKAY", addr, size));
  endtask

  task automatic wait_capture_ready(int timeout = 10_000);
    bit ready;
    env.master.wait_capture_ready(timeout, ready);
    if (!ready) tb_error($sformatf("CAPTURE_READY not set within %0d cycles", timeout));
  endtask

  task automatic status(int channel, output bit [31:0] value);
    env.master.rd(chan_addr(channel, PAGE_STATUS), value);
  endtask

  task automatic wait_inactive(int channel, int timeout);
    bit [31:0] value;
    longint limit = env.master.cycle + timeout;
    do begin
      status(channel, value);
      if (env.master.cycle > limit) begin
        tb_error($sformatf("channel %0d not inactive, status %08h", channel, value));
        return;
      end
    end while (value[1:0] != OWN_INACTIVE || value[2]);
  endtask

  task automatic wait_lines(int count);
    while (env.adc.lines_sampled < count && !env.adc.finished()) #(CLK_PS);
  endtask

  // channels of the case in the order of their first record
  function automatic void case_channels(ref int channels[$]);
    bit seen[int];
    channels.delete();
    foreach (env.scoreboard.expected[i]) begin
      int channel = env.scoreboard.expected[i].channel;
      if (!seen.exists(channel)) channels.push_back(channel);
      seen[channel] = 1;
    end
  endfunction

  function automatic int first_dump(int channel, int index);
    int n;
    foreach (env.scoreboard.expected[i])
    if (env.scoreboard.expected[i].channel == channel && !env.scoreboard.expected[i].data) begin
      if (n == index) return int'(env.scoreboard.expected[i].blk);
      n++;
    end
    return -1;
  endfunction
endclass
