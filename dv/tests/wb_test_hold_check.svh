// =============================================================================
// wb_test_hold_check.svh : head checks of ENABLE and ARM across a clk hold
// =============================================================================
class wb_test_hold_check extends wb_test_commit_behind;
  localparam int ENABLE_HOLD_FROM = 26;
  localparam int ENABLE_HOLD_TO   = 44;
  localparam int ARM_LEAD         = 8;
  localparam int ARM_HOLD_TO      = 4;
  localparam int BACKLOG          = 4;
  localparam int START_LIMIT      = 496;
  localparam int ARM_MARGIN       = 8;
  localparam int DONE_TIMEOUT     = 20_000;

  // the access waits for the head to step this many blocks after it is read
  localparam int LEAD_STEPS = 3;

  // outcome of one held access
  typedef struct {
    bit     error;
    int     waits;
    int     head_before;
    int     head_after;
  } held_t;

  string what = "enable";
  int    spare;
  int    accepted;
  int    refused;
  int    arms_done;
  bit [7:0] meas_gen;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int channels[$];
    void'($value$plusargs("hold_check=%s", what));
    if (!(what inside {"enable", "arm"})) begin
      tb_error($sformatf("+hold_check=%s: enable or arm expected", what));
      return;
    end
    if (!env.load_case()) return;
    case_channels(channels);
    spare = NUM_CHANNELS - 1;
    if (env.scoreboard.expects(spare) || channels.size() == 0) begin
      tb_error("the case leaves no spare channel");
      return;
    end
    hold_cycles = 18 * env.adc.period_half;

    fork
      env.run_script();
    join_none
    #(CLK_PS);
    while (!env.script.played || !env.master.ctrl_value[0]) #(CLK_PS);

    // A spare channel accepted at the limit can be halted by overrun, which
    // sets IRQ_STATUS.ERROR where the script expects none.
    if (what == "enable") env.script.drop_address[18'(REG_IRQ_STATUS)] = 1'b1;
    env.script.pause++;
    env.master.wr(32'(REG_THRESHOLD), 32'd1);
    if (what == "enable") begin
      for (int offset = ENABLE_HOLD_FROM; offset <= ENABLE_HOLD_TO; offset++) begin
        enable_round(offset, 0);
        enable_round(offset, 1);
      end
    end else begin
      for (int offset = 0; offset <= ARM_LEAD + ARM_HOLD_TO; offset++) begin
        arm_round(offset, 0);
        arm_round(offset, 1);
      end
    end
    env.script.pause--;
    while (env.script.running) #(64 * CLK_PS);

    tb_note($sformatf(
            "%s held in its wait states: %0d accepted, %0d refused", what, accepted, refused));
    if (accepted == 0 || refused == 0)
      tb_error($sformatf("the %s rounds did not reach both outcomes", what));
    if (what == "arm" && arms_done == 0) tb_error("no held ARM was accepted and completed");
  endtask

  // ---------------------------------------------------------------------------
  // Access with clk held from a cycle of its wait states
  // ---------------------------------------------------------------------------
  // The access follows a head step back to back, behind lead reads of ID
  // that take no wait state, so the head is steady until the hold and the
  // backlog of the hold then moves it one block a cycle. hold_at counts from
  // the address phase of the first lead read. HEAD_L1 is read back to back
  // after the access.
  task automatic held_access(bit [31:0] addr, bit [31:0] data, int block, int lead, int hold_at,
                             output held_t result);
    wb_tb_txn access;
    wb_tb_txn read;
    wb_tb_txn first;
    wb_tb_txn leads[$];
    quiet_collector();
    head_step(block);
    result.head_before = block;
    for (int i = 0; i < lead; i++) begin
      wb_tb_txn id_read = new(wb_tb_txn::ACCESS, 32'(REG_ID), 1'b0);
      id_read.back_to_back = 1'b1;
      leads.push_back(id_read);
    end
    access = new(wb_tb_txn::ACCESS, addr, 1'b1, data);
    read = new(wb_tb_txn::ACCESS, 32'(REG_HEAD_L1), 1'b0);
    access.back_to_back = 1'b1;
    read.back_to_back   = 1'b1;
    first = lead > 0 ? leads[0] : access;
    fork
      begin
        while (!access.done && first.addr_cycle == 0) #(CLK_PS);
        while (!access.done && env.master.cycle < first.addr_cycle + hold_at) #(CLK_PS);
        if (!access.done) env.master.hold_cycles = hold_cycles;
      end
    join_none
    env.master.idle_left = 0;
    foreach (leads[i]) env.master.queue.push_back(leads[i]);
    env.master.queue.push_back(access);
    env.master.queue.push_back(read);
    while (!read.done) #(CLK_PS);
    env.collector.enabled = 1'b1;
    result.error      = access.error;
    result.waits      = access.waits;
    result.head_after = int'(read.rdata);
  endtask

  // back-to-back reads of HEAD_L1 until it steps to a block
  task automatic head_step(int block);
    wb_tb_txn read;
    longint limit = env.master.cycle + 4000;
    do begin
      read = new(wb_tb_txn::ACCESS, 32'(REG_HEAD_L1), 1'b0);
      read.back_to_back = 1'b1;
      env.master.idle_left = 0;
      env.master.run_txn(read);
    end while (int'(read.rdata) < block && env.master.cycle < limit);
    if (int'(read.rdata) != block)
      tb_error($sformatf("head %0d where a step to block %0d was awaited", read.rdata, block));
  endtask

  // ---------------------------------------------------------------------------
  // ENABLE: start block against the head at the check (section 5.2)
  // ---------------------------------------------------------------------------
  // The start block lies at the refusal limit of the head after the backlog,
  // or one block inside it. An ENABLE may be accepted only if its start block
  // is at most 496 blocks behind a head no older than the one read before it,
  // and refused only if it is 496 or more behind a head no newer than the one
  // read after it. The spare channel's dumps lie seconds apart, and it is
  // disabled at once, so it writes no record.
  task automatic enable_round(int hold_at, int step);
    wb_tb_channel rows = new();
    held_t result;
    bit [31:0] head;
    bit [31:0] value;
    bit [DYN_WORDS*32-1:0] dyn_bits = '0;
    int lsb;
    int width;
    int start;
    rows.cfg.code_len  = 14'd16383;
    rows.cfg.track_len = 8'd255;
    rows.write(env.master, spare);
    env.master.rd(32'(REG_HEAD_L1), head);
    start = int'(head) + LEAD_STEPS + BACKLOG - START_LIMIT - 1 + step;
    rows.dyn.blk_pos = 32'(start);
    dyn_bits[DYN_ROW_W-1:0] = rows.dyn;
    void'(dyn_field("blk_pos", lsb, width));
    for (int w = lsb / 32; w <= (lsb + width - 1) / 32; w++)
      env.master.wr(chan_addr(spare, PAGE_DYN) + 32'(4 * w), dyn_bits[32*w+:32]);
    held_access(chan_addr(spare, PAGE_CMD), CMD_ENABLE, int'(head) + LEAD_STEPS, 0, hold_at,
                result);
    status(spare, value);
    if (result.error) tb_error($sformatf("held ENABLE got ERROR, STATUS %08h", value));
    else if (value[11:8] == CAUSE_START_BLK && value[1:0] == OWN_INACTIVE) begin
      refused++;
      if (start - result.head_after > -START_LIMIT)
        tb_error($sformatf(
                 "ENABLE held from %0d cycles: start %0d refused, head %0d after it",
                 hold_at,
                 start,
                 result.head_after
                 ));
    end else if (value[11:8] == 0 && value[1:0] != OWN_INACTIVE) begin
      accepted++;
      if (start - result.head_before < -START_LIMIT)
        tb_error($sformatf(
                 "ENABLE held from %0d cycles: start %0d accepted, head %0d before it",
                 hold_at,
                 start,
                 result.head_before
                 ));
    end else if (value[11:8] != CAUSE_OVERRUN) begin
      tb_error($sformatf("held ENABLE of start %0d: STATUS %08h", start, value));
    end else accepted++;
    tb_note($sformatf(
            "ENABLE held from %0d cycles, %0d wait states: start %0d, head %0d to %0d, STATUS %08h",
            hold_at,
            result.waits,
            start - result.head_before,
            result.head_before,
            result.head_after,
            value
            ));
    if (value[1:0] != OWN_INACTIVE || value[2]) begin
      env.master.wr(chan_addr(spare, PAGE_CMD), CMD_DISABLE);
      wait_inactive(spare, 20_000);
    end
  endtask

  // ---------------------------------------------------------------------------
  // ARM: margin of MEAS_BLK over the head at the check (section 13.1)
  // ---------------------------------------------------------------------------
  // MEAS_BLK lies at the margin of the head after the backlog, or one block
  // short of it. An ARM may be refused for the margin only if MEAS_BLK is
  // less than 8 blocks ahead of the head read after it. An accepted ARM must
  // end with every armed channel latched at m and DONE set, which a check
  // against a head older than the backlog could break.
  task automatic arm_round(int hold_at, int step);
    held_t result;
    bit [31:0] head;
    int meas_blk;
    env.master.rd(32'(REG_HEAD_L1), head);
    meas_blk = int'(head) + LEAD_STEPS + BACKLOG + ARM_MARGIN - step;
    env.master.wr(32'(MEAS_BASE) + 32'(MEAS_BLK), 32'(meas_blk));
    env.master.wr(32'(MEAS_BASE) + 32'(MEAS_SAMPLE), 32'(hold_at % BLOCK_SAMPLES));
    held_access(32'(MEAS_BASE) + 32'(MEAS_CMD), MEAS_ARM, int'(head) + LEAD_STEPS, ARM_LEAD,
                hold_at, result);
    tb_note($sformatf(
            "ARM held from %0d cycles, %0d wait states: MEAS_BLK %0d, head %0d to %0d, %s",
            hold_at - ARM_LEAD,
            result.waits,
            meas_blk,
            result.head_before,
            result.head_after,
            response(result.error)
            ));
    if (result.error) begin
      refused++;
      if (meas_blk - result.head_after >= ARM_MARGIN)
        tb_error($sformatf(
                 "ARM held from %0d cycles: MEAS_BLK %0d refused, head %0d after it",
                 hold_at,
                 meas_blk,
                 result.head_after
                 ));
      return;
    end
    accepted++;
    meas_gen++;
    arm_done(meas_blk, hold_at % BLOCK_SAMPLES);
  endtask

  // DONE, and a latched record of the running channel of the case
  task automatic arm_done(int meas_blk, int sample);
    bit [31:0] value;
    bit [31:0] word;
    int channel = env.scoreboard.expected[0].channel;
    longint limit = env.master.cycle + DONE_TIMEOUT;
    do begin
      env.master.rd(32'(MEAS_BASE) + 32'(MEAS_STATUS), value);
      if (env.master.cycle > limit) begin
        tb_error($sformatf("ARM of MEAS_BLK %0d: not DONE, MEAS_STATUS %08h", meas_blk, value));
        return;
      end
    end while (!value[1]);
    if (value[31:24] != meas_gen)
      tb_error($sformatf("MEAS_STATUS %08h: GEN %0d expected", value, meas_gen));
    env.master.rd(32'(MEAS_BASE) + 32'(MEAS_REC) + 32'(channel) * 32'(MEAS_REC_STRIDE), word);
    if (word[1:0] != 2'b01 || word[15:8] != meas_gen)
      tb_error($sformatf(
               "ARM of MEAS_BLK %0d: channel %0d record word 0 %08h, latched GEN %0d expected",
               meas_blk,
               channel,
               word,
               meas_gen
               ));
    expect_read(32'(MEAS_BASE) + 32'(MEAS_REC) + 32'(channel) * 32'(MEAS_REC_STRIDE) + 32'd24,
                32'(meas_blk), '1, "record word 6:");
    expect_read(32'(MEAS_BASE) + 32'(MEAS_REC) + 32'(channel) * 32'(MEAS_REC_STRIDE) + 32'd28,
                32'(sample), '1, "record word 7:");
    arms_done++;
  endtask
endclass
