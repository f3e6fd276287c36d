// =============================================================================
// wb_test_reset_short.svh : core resets of one to five cycles in mid-traffic
// =============================================================================
class wb_test_reset_short extends wb_test_base;
  localparam int IRQ_TIMEOUT = 40_000;
  localparam int EVENT_TIMEOUT = 200_000;

  typedef enum {
    FIRST_STATUS,
    FIRST_RECORD,
    FIRST_READY,
    FIRST_ACTIVE,
    FIRST_HEAD,
    FIRST_ADC_STATUS,
    FIRST_IRQ_STATUS,
    CUT_RECORD
  } access_e;

  typedef struct {
    int              cycles;
    access_e access;
    int              cut_waits;
    bit              at_event;
  } round_t;

  int     channels         [$];
  int     channel;
  round_t rounds           [$];

  // edges with rst_n low, and what the units showed at the first and last
  int     low_edges;
  bit     visible_before;
  bit     event_at_release;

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
    channel = channels[0];

    // zero-wait registers and a result event at the first edge after a
    // one-cycle reset
    if ($test$plusargs("first_cycle_globals")) begin
      rounds.push_back('{1, FIRST_ACTIVE, 0, 1'b0});
      rounds.push_back('{1, FIRST_HEAD, 0, 1'b0});
      rounds.push_back('{1, FIRST_ADC_STATUS, 0, 1'b0});
      rounds.push_back('{1, FIRST_IRQ_STATUS, 0, 1'b1});
    end else begin
      rounds.push_back('{1, FIRST_STATUS, 0, 1'b0});
      rounds.push_back('{1, FIRST_RECORD, 0, 1'b0});
      rounds.push_back('{1, FIRST_READY, 0, 1'b0});
      rounds.push_back('{1, CUT_RECORD, 1, 1'b0});
      rounds.push_back('{1, CUT_RECORD, 2, 1'b0});
      rounds.push_back('{2, FIRST_STATUS, 0, 1'b0});
      rounds.push_back('{3, FIRST_RECORD, 0, 1'b0});
      rounds.push_back('{4, FIRST_STATUS, 0, 1'b0});
      rounds.push_back('{5, FIRST_READY, 0, 1'b0});
    end

    foreach (rounds[i]) begin
      at = 120 + 60 * i;
      if (at >= env.adc.blocks() / 2) at = env.adc.blocks() / 2;
      round(i, at);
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
  task automatic round(int index, int at);
    round_t r = rounds[index];
    string what = $sformatf("round %0d (%0d cycles, %s)", index, r.cycles, r.access.name());
    bit [31:0] value;
    longint limit;
    wb_tb_txn reset;
    wb_tb_txn cut;
    wb_tb_txn first;

    env.scoreboard.restart();
    env.script.skip.delete();
    env.script.enabled.delete();
    fork
      env.script.run();
    join_none
    #(CLK_PS);
    while (env.script.running && !env.script.played) #(CLK_PS);
    wait_lines(at * BLOCK_SAMPLES);
    if (!env.script.running || !env.script.played) begin
      tb_error($sformatf("%s: script not running at block %0d", what, at));
      return;
    end
    env.script.pause++;
    env.wait_idle();

    status(channel, value);
    if (value[1:0] == OWN_INACTIVE)
      tb_error($sformatf("%s: channel %0d inactive before the reset", what, channel));

    // a result pending into the reset, the channels still dumping
    env.collector.enabled = 1'b0;
    while (env.collector.busy) #(CLK_PS);
    limit = env.master.cycle + IRQ_TIMEOUT;
    while (env.vif.irq_result !== 1'b1 && env.master.cycle < limit) #(CLK_PS);
    if (env.vif.irq_result !== 1'b1) tb_error($sformatf("%s: irq_result not raised", what));

    first = first_access(r.access);
    first.back_to_back = 1'b1;
    fork
      watch_reset();
    join_none
    if (r.access == CUT_RECORD) begin
      wait_visible(what);
      cut = new(wb_tb_txn::ACCESS, chan_addr(channel, PAGE_TRACK), 1'b0);
      env.master.cut_waits  = r.cut_waits;
      env.master.cut_cycles = r.cycles;
      env.master.cut_txn    = cut;
      env.master.queue.push_back(cut);
    end else begin
      if (r.at_event) wait_record_entry(what);
      else wait_visible(what);
      reset = new(wb_tb_txn::CORE_RESET);
      reset.reset_cycles = r.cycles;
      reset.back_to_back = 1'b1;
      env.master.queue.push_back(reset);
    end
    env.master.queue.push_back(first);
    while (!first.done) #(CLK_PS);

    if (r.access == CUT_RECORD && !cut.reset_cut) begin
      env.master.cut_txn = null;
      tb_error($sformatf(
               "%s: the read ended after %0d wait states, before the reset", what, cut.waits));
    end
    if (low_edges != r.cycles) tb_error($sformatf("%s: rst_n low at %0d edges", what, low_edges));
    if (!r.at_event && !visible_before)
      tb_error($sformatf("%s: no visible tracking half was 1 before the reset", what));
    if (r.at_event && !event_at_release)
      tb_error($sformatf("%s: the result event missed the first edge after the reset", what));
    tb_note($sformatf(
            "%s: core reset at block %0d, first access %05h = %08h %s",
            what,
            at,
            first.addr[17:0],
            first.rdata,
            response(
                first.error
            )
            ));
    check_first(what, r.access, first);

    // every register at its reset value, before an interrupt is unmasked
    expect_read(32'(REG_CTRL), 32'd0, '1, {what, ": CTRL"});
    expect_read(32'(REG_HEAD_L1), 32'd0, '1, {what, ": HEAD_L1"});
    expect_read(32'(REG_ACTIVE_LO), 32'd0, '1, {what, ": ACTIVE_LO"});
    expect_read(32'(REG_ACTIVE_HI), 32'd0, '1, {what, ": ACTIVE_HI"});
    expect_read(32'(REG_TRACK_READY_LO), 32'd0, '1, {what, ": TRACK_READY_LO"});
    expect_read(32'(REG_BAND_STATUS), 32'd0, '1, {what, ": BAND_STATUS"});
    expect_read(32'(REG_IRQ_STATUS), 32'd0, '1, {what, ": IRQ_STATUS"});
    expect_read(32'(REG_THRESHOLD), 32'(THRESH_RESET), '1, {what, ": THRESHOLD"});
    foreach (channels[i])
      expect_read(chan_addr(channels[i], PAGE_STATUS), 32'd0, 32'h0000_0F1F, {what, ": STATUS"});

    // the interrupts stay low once unmasked
    env.master.wr(32'(REG_IRQ_MASK), IRQ_RESULT | IRQ_ERROR);
    repeat (4) #(CLK_PS);
    if (env.vif.irq_result !== 1'b0 || env.vif.irq_error !== 1'b0)
      tb_error($sformatf("%s: interrupt high after the reset", what));
    env.collector.enabled = 1'b1;

    // the script starts again from its first line
    env.script.abort = 1'b1;
    env.script.pause--;
    while (env.script.running) #(CLK_PS);
    env.adc.stop();
  endtask

  // ---------------------------------------------------------------------------
  // The access in the first cycle after rst_n rises
  // ---------------------------------------------------------------------------
  function automatic wb_tb_txn first_access(access_e access);
    wb_tb_txn t;
    case (access)
      FIRST_RECORD:     t = new(wb_tb_txn::ACCESS, chan_addr(channel, PAGE_TRACK), 1'b0);
      FIRST_READY:      t = new(wb_tb_txn::ACCESS, 32'(REG_TRACK_READY_LO), 1'b0);
      FIRST_ACTIVE:     t = new(wb_tb_txn::ACCESS, 32'(REG_ACTIVE_LO), 1'b0);
      FIRST_HEAD:       t = new(wb_tb_txn::ACCESS, 32'(REG_HEAD_L1), 1'b0);
      FIRST_ADC_STATUS: t = new(wb_tb_txn::ACCESS, 32'(REG_ADC_STATUS), 1'b0);
      FIRST_IRQ_STATUS: t = new(wb_tb_txn::ACCESS, 32'(REG_IRQ_STATUS), 1'b0);
      default:          t = new(wb_tb_txn::ACCESS, chan_addr(channel, PAGE_STATUS), 1'b0);
    endcase
    return t;
  endfunction

  // The record RAMs keep their words through a reset, so a record read after
  // it is checked for its response only.
  function automatic void check_first(string what, access_e access, wb_tb_txn first);
    if (first.error) begin
      tb_error($sformatf("%s: first access got ERROR", what));
      return;
    end
    case (access)
      FIRST_STATUS, CUT_RECORD: begin
        if ((first.rdata & 32'h0000_0F1F) != 0)
          tb_error($sformatf("%s: STATUS %08h, expected INACTIVE", what, first.rdata));
      end
      FIRST_RECORD: ;
      default: begin
        if (first.rdata != 0)
          tb_error($sformatf("%s: read %08h, expected zero", what, first.rdata));
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Reset timing
  // ---------------------------------------------------------------------------
  // Values are read 2 ps after a rising edge, where they hold what the next
  // edge samples, and the master drives rst_n in the middle of a cycle. The
  // units take rst_n one edge after the pin, so the values read at the first
  // edge with the pin low are the ones that their first reset edge clears.
  task automatic watch_reset();
    low_edges        = 0;
    visible_before   = 1'b0;
    event_at_release = 1'b0;
    forever begin
      @(posedge env.vif.clk);
      #2;
      if (env.vif.rst_n === 1'b0) begin
        if (low_edges == 0) visible_before = $root.tb_top.dut.u_dump.u_track.visible_q != '0;
        event_at_release = $root.tb_top.dut.csr.ev_result === 1'b1;
        low_edges++;
      end else if (low_edges > 0) begin
        break;
      end
    end
  endtask

  // a channel whose tracking record is in half 1, which the reset makes hidden
  task automatic wait_visible(string what);
    longint limit = env.master.cycle + EVENT_TIMEOUT;
    forever begin
      @(posedge env.vif.clk);
      #2;
      if ($root.tb_top.dut.u_dump.u_track.visible_q != '0) break;
      if (env.master.cycle > limit) begin
        tb_error($sformatf("%s: no visible tracking half 1 within %0d cycles", what, EVENT_TIMEOUT
                 ));
        return;
      end
    end
  endtask

  // The reset is queued so that rst_n is low at the edge that raises the
  // result event of a tracking record, and high at the edge after it.
  task automatic wait_record_entry(string what);
    longint limit = env.master.cycle + EVENT_TIMEOUT;
    forever begin
      @(posedge env.vif.clk);
      #2;
      if ($root.tb_top.dut.dump.ch_valid === 1'b1 && $root.tb_top.dut.dump.track_valid === 1'b1)
        break;
      if (env.master.cycle > limit) begin
        tb_error($sformatf("%s: no tracking record within %0d cycles", what, EVENT_TIMEOUT));
        return;
      end
    end
    @(posedge env.vif.clk);
    #2;
  endtask
endclass
