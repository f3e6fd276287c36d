// =============================================================================
// wb_test_reset_mid.svh : core resets in mid-traffic, one access after each
// =============================================================================
class wb_test_reset_mid extends wb_test_base;
  localparam int RESET_CYCLES = 6;
  localparam int IRQ_TIMEOUT = 40_000;
  localparam bit [31:0] CTRL_MASK = (NUM_BANDS > 1) ? 32'h0000_001F : 32'h0000_0007;
  localparam bit [31:0] FORMAT_WORD = 32'h0000_000A;
  localparam bit [31:0] CODE_VALUE = 32'hC3A5_5A3C;

  typedef enum {
    FIRST_STATUS,
    FIRST_ROW_WRITE,
    FIRST_ROW_READ,
    FIRST_CODE_READ,
    FIRST_CTRL_WRITE,
    FIRST_ENABLE,
    FIRST_RECORD,
    CUT_ENABLE,
    CUT_ROW_WRITE,
    CUT_COMMIT,
    CUT_ARM
  } step_e;

  int        channels  [$];
  int        channel;
  int        spare;
  bit [31:0] code_addr;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int at;
    if (!env.load_case()) return;
    case_channels(channels);
    if (channels.size() == 0) begin
      tb_error("the case has no records");
      return;
    end
    channel   = channels[0];
    spare     = NUM_CHANNELS - 1;
    code_addr = 32'h2_0000 + 32'(CODE_SLOTS * 128 - 1) * 4;
    foreach (channels[i])
      if (channels[i] == spare) begin
        tb_error("the case uses the last channel, which the test needs");
        return;
      end

    for (int step = FIRST_STATUS; step <= CUT_ARM; step++) begin
      at = 120 + 90 * step;
      if (at >= env.adc.blocks() / 2) at = env.adc.blocks() / 2;
      round(step_e'(step), at);
    end

    // the whole case once more, every record against the model
    env.scoreboard.restart();
    env.script.skip.delete();
    env.script.enabled.delete();
    env.run_script();
    env.scoreboard.check_state(env.master);
  endtask

  // ---------------------------------------------------------------------------
  // One reset in the running case
  // ---------------------------------------------------------------------------
  task automatic round(step_e step, int at);
    bit [31:0] cfg_word;
    bit [31:0] sec_word;
    bit [31:0] value;
    bit irq_seen;
    longint limit;
    wb_tb_channel rows = new();
    wb_tb_txn first;
    string what = step.name();

    env.scoreboard.restart();
    env.script.skip.delete();
    env.script.enabled.delete();
    fork
      env.script.run();
    join_none
    #(CLK_PS);
    wait_lines(at * BLOCK_SAMPLES);
    if (!env.script.running || !env.script.played) begin
      tb_error($sformatf("%s: script not running at block %0d", what, at));
      return;
    end
    env.script.pause++;
    env.wait_idle();

    // state that the reset leaves alone, and rows of an inactive channel
    status(channel, value);
    if (value[1:0] == OWN_INACTIVE)
      tb_error($sformatf("%s: channel %0d inactive before the reset", what, channel));
    env.master.rd(chan_addr(channel, PAGE_CFG), cfg_word);
    env.master.rd(chan_addr(channel, PAGE_SEC), sec_word);
    env.master.wr(code_addr, CODE_VALUE ^ 32'(step));
    rows.write(env.master, spare);

    // a result interrupt pending into the reset
    env.collector.enabled = 1'b0;
    while (env.collector.busy) #(CLK_PS);
    limit = env.master.cycle + IRQ_TIMEOUT;
    while (env.vif.irq_result !== 1'b1 && env.master.cycle < limit) #(CLK_PS);
    if (env.vif.irq_result !== 1'b1) tb_error($sformatf("%s: irq_result not raised", what));
    fork
      watch_irq_in_reset(what);
    join_none

    if (step >= CUT_ENABLE) cut_round(step, rows);
    else begin
      first = first_access(step, cfg_word);
      first.back_to_back = 1'b1;
      env.core_reset(RESET_CYCLES, first);
      tb_note($sformatf(
              "%s: core reset at block %0d, first access %05h %s",
              what,
              at,
              first.addr[17:0],
              response(
                  first.error
              )
              ));
      check_first(step, first, cfg_word, sec_word);
    end

    // every register at its reset value, the interrupts low
    expect_read(32'(REG_CTRL), 32'd0, '1, {what, ": CTRL"});
    expect_read(32'(REG_HEAD_L1), 32'd0, '1, {what, ": HEAD_L1"});
    expect_read(32'(REG_ACTIVE_LO), 32'd0, '1, {what, ": ACTIVE_LO"});
    expect_read(32'(REG_ACTIVE_HI), 32'd0, '1, {what, ": ACTIVE_HI"});
    expect_read(32'(REG_TRACK_READY_LO), 32'd0, '1, {what, ": TRACK_READY_LO"});
    expect_read(32'(REG_IRQ_STATUS), 32'd0, '1, {what, ": IRQ_STATUS"});
    expect_read(32'(REG_THRESHOLD), 32'(THRESH_RESET), '1, {what, ": THRESHOLD"});
    if (env.vif.irq_result !== 1'b0 || env.vif.irq_error !== 1'b0)
      tb_error($sformatf("%s: interrupt high after the reset", what));

    // the script starts again from its first line
    env.script.abort = 1'b1;
    env.script.pause--;
    while (env.script.running) #(CLK_PS);
    env.adc.stop();
  endtask

  // ---------------------------------------------------------------------------
  // The access in the first cycle after rst_n rises
  // ---------------------------------------------------------------------------
  function automatic wb_tb_txn first_access(step_e step, bit [31:0] cfg_word);
    wb_tb_txn t;
    case (step)
      FIRST_STATUS:     t = new(wb_tb_txn::ACCESS, chan_addr(channel, PAGE_STATUS), 1'b0);
      FIRST_ROW_WRITE:  t = new(wb_tb_txn::ACCESS, chan_addr(channel, PAGE_CFG), 1'b1, ~cfg_word);
      FIRST_ROW_READ:   t = new(wb_tb_txn::ACCESS, chan_addr(channel, PAGE_CFG), 1'b0);
      FIRST_CODE_READ:  t = new(wb_tb_txn::ACCESS, code_addr, 1'b0);
      FIRST_CTRL_WRITE: t = new(wb_tb_txn::ACCESS, 32'(REG_CTRL), 1'b1, FORMAT_WORD);
      FIRST_ENABLE:     t = new(wb_tb_txn::ACCESS, chan_addr(channel, PAGE_CMD), 1'b1, CMD_ENABLE);
      default:          t = new(wb_tb_txn::ACCESS, chan_addr(channel, PAGE_TRACK), 1'b0);
    endcase
    return t;
  endfunction

  task automatic check_first(step_e step, wb_tb_txn first, bit [31:0] cfg_word,
                             bit [31:0] sec_word);
    bit [31:0] value;
    bit [31:0] position;
    string what = step.name();
    if (first.error) begin
      tb_error($sformatf("%s: first access got ERROR", what));
      return;
    end
    case (step)
      FIRST_STATUS: begin
        if ((first.rdata & 32'h0000_0F1F) != 0)
          tb_error($sformatf("%s: STATUS %08h, expected INACTIVE", what, first.rdata));
      end
      FIRST_ROW_WRITE: begin
        expect_read(chan_addr(channel, PAGE_CFG), ~cfg_word, '1, {what, ": written row word"});
        expect_read(chan_addr(channel, PAGE_SEC), sec_word, '1, {what, ": secondary row"});
      end
      FIRST_ROW_READ: begin
        if (first.rdata != cfg_word)
          tb_error($sformatf(
                   "%s: config word %08h, %08h before the reset", what, first.rdata, cfg_word));
        expect_read(chan_addr(channel, PAGE_SEC), sec_word, '1, {what, ": secondary row"});
      end
      FIRST_CODE_READ: begin
        if (first.rdata != (CODE_VALUE ^ 32'(step)))
          tb_error($sformatf(
                   "%s: code RAM word %08h, %08h before the reset",
                   what,
                   first.rdata,
                   CODE_VALUE ^ 32'(step)
                   ));
      end
      FIRST_CTRL_WRITE: begin
        expect_read(32'(REG_CTRL), FORMAT_WORD & CTRL_MASK, '1, {what, ": CTRL formats"});
        env.master.wr(32'(REG_CTRL), 32'd0);
      end
      FIRST_ENABLE: begin
        // The rows survive the reset and the head is zero, so the start block
        // alone decides the outcome (sections 5.2 and 3.2).
        status(channel, value);
        env.master.rd(chan_addr(channel, PAGE_DYN), position);
        if (position > 32'd2048) begin
          if (value[1:0] != OWN_INACTIVE || value[11:8] != 4'd6)
            tb_error($sformatf(
                     "%s: start block %0d, STATUS %08h, expected START_BLK", what, position, value
                     ));
        end else if (value[11:0] != {4'd0, 3'd0, position != 0, 2'd0, OWN_IDLE}) begin
          tb_error($sformatf(
                   "%s: start block %0d, STATUS %08h, expected IDLE%s",
                   what,
                   position,
                   value,
                   position != 0 ? " and WAITING" : ""
                   ));
        end
        tb_note($sformatf("%s: start block %0d, STATUS %08h", what, position, value));
        env.master.wr(chan_addr(channel, PAGE_CMD), CMD_DISABLE);
        wait_inactive(channel, 20_000);
      end
      default: begin
        expect_read(32'(REG_TRACK_READY_LO), 32'd0, '1, {what, ": TRACK_READY_LO"});
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // A reset in the wait states of an access
  // ---------------------------------------------------------------------------
  // Every channel is INACTIVE with no commit after a core reset, and
  // MEAS_STATUS is cleared (sections 3.2 and 13.1), whatever the ENABLE, COMMIT
  // or ARM that the reset cut. The outcome of a cut row write is not given,
  // so either word is taken and reported.
  task automatic cut_round(step_e step, wb_tb_channel rows);
    bit [31:0] old_word = rows.cfg[63:32];
    bit [31:0] new_word = ~old_word;
    bit [31:0] value;
    bit [31:0] head;
    wb_tb_txn cut;
    wb_tb_txn first;
    string what = step.name();
    env.master.rd(32'(REG_HEAD_L1), head);
    case (step)
      CUT_ENABLE: begin
        cut = new(wb_tb_txn::ACCESS, chan_addr(spare, PAGE_CMD), 1'b1, CMD_ENABLE);
        first = new(wb_tb_txn::ACCESS, chan_addr(spare, PAGE_STATUS), 1'b0);
        env.master.cut_waits = 3;
      end
      CUT_ROW_WRITE: begin
        cut = new(wb_tb_txn::ACCESS, chan_addr(spare, PAGE_CFG) + 4, 1'b1, new_word);
        first = new(wb_tb_txn::ACCESS, chan_addr(spare, PAGE_STATUS), 1'b0);
        env.master.cut_waits = 1;
      end
      CUT_COMMIT: begin
        rows.shadow.commit_target = head + 32'd1000;
        write_row(env.master, channel, PAGE_SHADOW, 1024'(rows.shadow), SHADOW_ROW_W);
        cut = new(wb_tb_txn::ACCESS, chan_addr(channel, PAGE_COMMIT), 1'b1, 32'd1);
        first = new(wb_tb_txn::ACCESS, chan_addr(channel, PAGE_STATUS), 1'b0);
        env.master.cut_waits = 2;
      end
      default: begin
        env.master.wr(32'(MEAS_BASE) + 32'(MEAS_BLK), head + 32'd200);
        env.master.wr(32'(MEAS_BASE) + 32'(MEAS_SAMPLE), 32'd3);
        cut = new(wb_tb_txn::ACCESS, 32'(MEAS_BASE) + 32'(MEAS_CMD), 1'b1, MEAS_ARM);
        first = new(wb_tb_txn::ACCESS, 32'(MEAS_BASE) + 32'(MEAS_STATUS), 1'b0);
        env.master.cut_waits = 1;
      end
    endcase
    first.back_to_back = 1'b1;
    env.master.cut_cycles = RESET_CYCLES;
    env.master.cut_txn    = cut;
    env.master.queue.push_back(cut);
    env.master.queue.push_back(first);
    while (!first.done) #(CLK_PS);
    env.master.wr(32'(REG_IRQ_MASK), IRQ_RESULT | IRQ_ERROR);
    env.collector.enabled = 1'b1;
    if (!cut.reset_cut) begin
      env.master.cut_txn = null;
      tb_error($sformatf(
               "%s: the access ended after %0d wait states, before the reset", what, cut.waits));
      return;
    end
    tb_note($sformatf("%s: core reset after %0d wait states", what, cut.waits));
    if (first.error || first.rdata != 0)
      tb_error($sformatf(
               "%s: first access %05h = %08h %s, expected zero",
               what,
               first.addr[17:0],
               first.rdata,
               response(
                   first.error
               )
               ));
    if (step == CUT_ARM) begin
      expect_read(32'(MEAS_BASE) + 32'(MEAS_BLK), 32'd0, '1, {what, ": MEAS_BLK"});
      expect_read(32'(MEAS_BASE) + 32'(MEAS_SAMPLE), 32'd0, '1, {what, ": MEAS_SAMPLE"});
    end
    if (step == CUT_ROW_WRITE) begin
      env.master.rd(chan_addr(spare, PAGE_CFG) + 4, value);
      if (value != old_word && value != new_word)
        tb_error($sformatf(
                 "%s: row word %08h, neither the old %08h nor the new %08h",
                 what,
                 value,
                 old_word,
                 new_word
                 ));
      tb_note($sformatf(
              "%s: row word after the reset %s", what, value == new_word ? "written" : "unchanged"
              ));
    end
  endtask

  // the interrupt outputs are low from the second edge of the reset on
  task automatic watch_irq_in_reset(string what);
    while (env.vif.rst_n !== 1'b0) #(CLK_PS);
    #(CLK_PS);
    while (env.vif.rst_n === 1'b0) begin
      if ({env.vif.irq_result, env.vif.irq_meas, env.vif.irq_acq, env.vif.irq_error} !== 4'b0000)
        tb_error($sformatf("%s: interrupt output high during the core reset", what));
      #(CLK_PS);
    end
  endtask
endclass
