// =============================================================================
// wb_test_head_age.svh : enable and commit checks at the head margin
// =============================================================================
class wb_test_head_age extends wb_test_base;
  localparam int TARGET_LSB = SHADOW_ROW_W - COMMIT_MASK_W - BLK_IDX_W;
  localparam int SHADOW_WORDS = (SHADOW_ROW_W + 31) / 32;
  localparam bit [31:0] NEW_CARR_FREQ = 32'h0B70_0000;

  // start block limits of the enable checks, in blocks from the head
  localparam int AHEAD_LIMIT = 2048;
  localparam int HALT_BEHIND = 496;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  // ---------------------------------------------------------------------------
  // Head pinning
  // ---------------------------------------------------------------------------
  // Returns the head right after it steps. A write issued now is checked in
  // the same block, at least two cycles after the step.
  task automatic head_step(output bit [31:0] head);
    bit [31:0] first;
    env.master.rd(32'(REG_HEAD_L1), first);
    do env.master.rd(32'(REG_HEAD_L1), head); while (head == first);
  endtask

  // The head after the write must still be the pinned one, or the check may
  // have seen either head.
  task automatic expect_pinned(bit [31:0] head, string what);
    bit [31:0] now;
    env.master.rd(32'(REG_HEAD_L1), now);
    if (now != head) tb_error($sformatf("%s: head moved from %0d to %0d", what, head, now));
  endtask

  function automatic wb_tb_channel short_code();
    wb_tb_channel rows = new();
    rows.cfg.code_len = 14'd64;
    return rows;
  endfunction

  // ---------------------------------------------------------------------------
  // Enable at an offset from the pinned head
  // ---------------------------------------------------------------------------
  task automatic enable_at(int channel, int offset, bit accepted);
    string what = $sformatf("enable %0d blocks from the head", offset);
    bit [31:0] head;
    bit [31:0] value;
    wb_tb_channel rows = short_code();
    rows.write(env.master, channel);
    head_step(head);
    expect_write(chan_addr(channel, PAGE_DYN), head + 32'(offset), 1'b0);
    expect_write(chan_addr(channel, PAGE_CMD), CMD_ENABLE, 1'b0);
    expect_pinned(head, what);
    status(channel, value);
    if (accepted && value[1:0] == OWN_INACTIVE)
      tb_error($sformatf("%s: refused with status %08h", what, value));
    if (!accepted && (value[1:0] != OWN_INACTIVE || value[11:8] != CAUSE_START_BLK))
      tb_error($sformatf("%s: status %08h, expected inactive with START_BLK", what, value));
    if (accepted && offset > 0 && !value[4])
      tb_error($sformatf("%s: status %08h, expected waiting", what, value));
  endtask

  // ---------------------------------------------------------------------------
  // Commit at an offset from the pinned head
  // ---------------------------------------------------------------------------
  task automatic read_shadow(int channel, output bit [SHADOW_WORDS*32-1:0] row);
    for (int w = 0; w < SHADOW_WORDS; w++)
      env.master.rd(chan_addr(channel, PAGE_SHADOW) + 32'(4 * w), row[w*32+:32]);
  endtask

  task automatic commit_at(int channel, int offset, bit accepted);
    string what = $sformatf("commit %0d blocks from the head", offset);
    bit [SHADOW_WORDS*32-1:0] after;
    bit [SHADOW_WORDS*32-1:0] flat;
    bit [31:0] head;
    bit [31:0] value;
    shadow_row_t row = '0;

    row.carr_freq = NEW_CARR_FREQ;
    row.code_rate = 32'h05D1_745D;
    flat = (SHADOW_WORDS * 32)'(row);
    for (int w = 0; w < SHADOW_WORDS; w++)
      expect_write(chan_addr(channel, PAGE_SHADOW) + 32'(4 * w), flat[w*32+:32], 1'b0);

    // only the words of the target follow the pinned head
    head_step(head);
    row.commit_target = head + 32'(offset);
    flat = (SHADOW_WORDS * 32)'(row);
    for (int w = TARGET_LSB / 32; w <= (TARGET_LSB + BLK_IDX_W - 1) / 32; w++)
      expect_write(chan_addr(channel, PAGE_SHADOW) + 32'(4 * w), flat[w*32+:32], 1'b0);
    expect_write(chan_addr(channel, PAGE_COMMIT), 32'd1, !accepted);
    expect_pinned(head, what);

    status(channel, value);
    if (value[3] != accepted) tb_error($sformatf("%s: status %08h", what, value));
    if (!accepted) begin
      read_shadow(channel, after);
      if (after[SHADOW_ROW_W-1:0] != flat[SHADOW_ROW_W-1:0])
        tb_error($sformatf("%s: shadow row changed", what));
      expect_read(chan_addr(channel, PAGE_RATE), 32'h0B60_B60B, '1, $sformatf("%s:", what));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  virtual task run();
    bit [31:0] head;
    bit [31:0] value;
    longint limit;

    env.scoreboard.ignore = 1'b1;
    env.adc.load_random(1500);
    env.adc.play();
    env.master.wr(32'(REG_CTRL), CTRL_RUN);

    // a ring more than full behind the head
    limit = env.master.cycle + 200_000;
    do env.master.rd(32'(REG_HEAD_L1), head); while (head < 600 && env.master.cycle < limit);
    if (head < 600) tb_error($sformatf("head %0d", head));

    // start block margins
    enable_at(0, AHEAD_LIMIT - 1, 1'b1);
    enable_at(1, AHEAD_LIMIT + 1, 1'b0);
    enable_at(2, -(HALT_BEHIND + 1), 1'b0);
    enable_at(3, -(HALT_BEHIND - 1), 1'b1);

    // channel 3 catches up with the head
    limit = env.master.cycle + 20_000;
    while (env.master.cycle < limit) #(CLK_PS);
    status(3, value);
    if (value[1:0] == OWN_INACTIVE) tb_error($sformatf("channel 3 halted, status %08h", value));

    // target margins
    commit_at(3, -1, 1'b0);
    commit_at(3, 1, 1'b1);

    // the accepted commit applies at the next dump
    limit = env.master.cycle + 150_000;
    do status(3, value); while (value[3] && env.master.cycle < limit);
    if (value[3]) tb_error($sformatf("commit still pending, status %08h", value));
    expect_read(chan_addr(3, PAGE_RATE), NEW_CARR_FREQ, '1, "after the apply:");

    for (int channel = 0; channel < 4; channel++) begin
      expect_write(chan_addr(channel, PAGE_CMD), CMD_DISABLE, 1'b0);
      wait_inactive(channel, 20_000);
    end
  endtask
endclass
