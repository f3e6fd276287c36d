// =============================================================================
// wb_test_run_window.svh : RUN written as each reset ends
// =============================================================================
class wb_test_run_window extends wb_test_base;
  // adc_clk cycles from the end of the later reset to CAPTURE_READY, in RTL
  localparam int READY_ADC_CYCLES = 12;

  // RUN with formats that a refused write must not leave behind
  localparam bit [31:0] RUN_WORD = 32'h0000_0015;

  // clk edge after the first adc_clk edge of an ADC reset at which the window
  // opens, from the interface specification
  localparam int WINDOW_OPEN_EDGE = 3;

  // adc_clk rises of the ADC reset in the sweep
  localparam int SWEEP_RESET_RISES = 6;

  longint adc_rises;
  longint last_rise_time;
  longint rises_at_core_end;

  // the sweep's view of the pins
  longint reset_edge_time;
  longint wait_end_time;
  longint ready_edge_time;
  bit     ready_found;
  bit     run_pending;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    if (!env.load_case()) return;
    fork
      count_adc_rises();
    join_none
    wait_capture_ready();
    if ($test$plusargs("run_sweep")) begin
      sweep();
      return;
    end

    // ADC reset alone, RUN still clear since power-on
    adc_reset(24, 1'b1);
    early_run("ADC reset alone");
    run_case("ADC reset alone");

    // core reset alone
    core_reset_with_run("core reset alone", 12);
    run_case("core reset alone");

    // both, the ADC reset ending last
    fork
      env.adc.reset_pulse(48);
    join_none
    while (env.adc.vif.adc_rst_n) #(CLK_PS);
    repeat (8) #(CLK_PS);
    core_reset_plain(12);
    wait_adc_reset_end();
    early_run("both resets, ADC reset last");
    run_case("both resets, ADC reset last");

    // both, the core reset ending last
    fork
      env.adc.reset_pulse(4);
    join_none
    while (env.adc.vif.adc_rst_n) #(CLK_PS);
    core_reset_with_run("both resets, core reset last", 6 * env.adc.period_half / 2 + 8);
    if (env.adc.vif.adc_rst_n !== 1'b1 || env.adc.reset_rises != 0)
      tb_error("the ADC reset outlasted the core reset");
    run_case("both resets, core reset last");
  endtask

  task automatic count_adc_rises();
    forever begin
      @(posedge env.adc.vif.adc_clk);
      adc_rises++;
      last_rise_time = $time;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  // A RUN during the ADC reset is refused as well.
  task automatic adc_reset(int rises, bit run_inside);
    fork
      env.adc.reset_pulse(rises);
    join_none
    while (env.adc.vif.adc_rst_n) #(CLK_PS);
    if (run_inside) begin
      repeat (6 * env.adc.period_half) #(CLK_PS);
      expect_refused("during the ADC reset");
    end
    wait_adc_reset_end();
  endtask

  // returns in the clk cycle after the adc_clk edge that first sees the
  // reset released
  task automatic wait_adc_reset_end();
    while (env.adc.vif.adc_rst_n !== 1'b1) #(CLK_PS);
    @(posedge env.adc.vif.adc_clk);
  endtask

  task automatic core_reset_plain(int cycles);
    env.wait_idle();
    env.core_reset(cycles);
  endtask

  // the RUN write goes out in the first cycle that sees rst_n high
  task automatic core_reset_with_run(string what, int cycles);
    wb_tb_txn first = new(wb_tb_txn::ACCESS, 32'(REG_CTRL), 1'b1, RUN_WORD);
    env.wait_idle();
    fork
      begin
        while (env.vif.rst_n) #(CLK_PS);
        @(posedge env.vif.rst_n);
        rises_at_core_end = adc_rises;
      end
    join_none
    env.core_reset(cycles, first);
    if (!first.error) tb_error($sformatf("%s: RUN in the first cycle got OKAY", what));
    after_refusal(what, rises_at_core_end);
  endtask

  // ---------------------------------------------------------------------------
  // Refused RUN and the end of the window
  // ---------------------------------------------------------------------------
  task automatic early_run(string what);
    wb_tb_txn first = new(wb_tb_txn::ACCESS, 32'(REG_CTRL), 1'b1, RUN_WORD);
    longint rises_at_end = adc_rises;
    env.master.idle_left = 0;
    env.master.run_txn(first);
    if (!first.error) tb_error($sformatf("%s: RUN in the first cycle got OKAY", what));
    after_refusal(what, rises_at_end);
  endtask

  task automatic expect_refused(string what);
    bit error;
    env.master.write(32'(REG_CTRL), RUN_WORD, error);
    if (!error) tb_error($sformatf("%s: RUN got OKAY", what));
  endtask

  // CTRL and the head unchanged, then CAPTURE_READY within its bound
  task automatic after_refusal(string what, longint rises_at_end);
    bit [31:0] value;
    longint rises;
    expect_read(32'(REG_CTRL), 32'd0, '1, {what, ": refused RUN"});
    expect_read(32'(REG_HEAD_L1), 32'd0, '1, {what, ": refused RUN"});
    do begin
      env.master.rd(32'(REG_ADC_STATUS), value);
      rises = adc_rises - rises_at_end;
      if (rises > 4 * READY_ADC_CYCLES) break;
    end while (!(value & CAPTURE_READY));
    if (rises > READY_ADC_CYCLES)
      tb_error($sformatf(
               "%s: CAPTURE_READY after %0d adc_clk cycles, bound %0d",
               what,
               rises,
               READY_ADC_CYCLES
               ));
    else tb_note($sformatf("%s: CAPTURE_READY after %0d adc_clk cycles", what, rises));
    expect_read(32'(REG_CTRL), 32'd0, '1, {what, ": before the case"});
    expect_read(32'(REG_HEAD_L1), 32'd0, '1, {what, ": before the case"});
  endtask

  // ---------------------------------------------------------------------------
  // The case, started by its own RUN once the window is closed
  // ---------------------------------------------------------------------------
  // Every record must match the model, which starts block 0 at the latency of
  // the interface specification.
  task automatic run_case(string what);
    int errors_before = error_count;
    env.scoreboard.restart();
    env.script.skip.delete();
    env.script.enabled.delete();
    env.run_script();
    env.scoreboard.evaluate(1);
    env.scoreboard.check_state(env.master);
    env.adc.stop();
    if (error_count == errors_before) tb_note($sformatf("%s: case records match", what));
    else tb_error($sformatf("%s: case failed", what));
  endtask

  // ---------------------------------------------------------------------------
  // RUN swept across the opening edge of the window after an ADC reset
  // ---------------------------------------------------------------------------
  // Each point starts from a core reset with the case set up and playback
  // armed. The last wait state of the RUN write ends at the chosen clk edge
  // after the first adc_clk edge of an ADC reset. A RUN taken there waits for
  // the handshake and starts block 0 at the latency of section 4.2, counted
  // from the first clk edge that finds CAPTURE_READY set. A refused RUN
  // leaves CTRL and the head at zero, and the case then starts with a RUN of
  // its own. Either way every record must match the model.
  task automatic sweep();
    int first_edge = 1;
    int last_edge = 6;
    int poll_line = -1;
    bit played = 1'b0;
    bit [31:0] run_word;
    string all_lines[$];
    void'($value$plusargs("sweep_first=%d", first_edge));
    void'($value$plusargs("sweep_last=%d", last_edge));

    // the case's own RUN, and the first POLL after PLAY, where its run resumes
    all_lines = env.script.lines;
    foreach (all_lines[i]) begin
      bit [31:0] addr;
      bit [31:0] data;
      string name;
      if ($sscanf(
              all_lines[i], "%s %h %h", name, addr, data
          ) == 3 && name == "W" && addr[17:0] == 18'(REG_CTRL) && data[0])
        run_word = data;
      if ($sscanf(all_lines[i], "%s", name) == 1 && name == "PLAY") played = 1'b1;
      if (played && poll_line < 0 && $sscanf(all_lines[i], "%s", name) == 1 && name == "POLL")
        poll_line = i;
    end
    if (!run_word[0] || poll_line < 0) begin
      tb_error("the case has no RUN write or no POLL after PLAY");
      return;
    end
    env.script.drop_address[18'(REG_CTRL)] = 1'b1;

    for (int target = first_edge; target <= last_edge; target++) begin
      int errors_before = error_count;
      string what = $sformatf("RUN at edge %0d", target);
      bit taken;

      // case set up and playback armed, then RUN against the ADC reset
      core_reset_plain(12);
      wait_capture_ready();
      env.scoreboard.restart();
      env.script.skip.delete();
      env.script.enabled.delete();
      env.script.stop_at_poll = 1'b1;
      env.script.run();
      env.script.stop_at_poll = 1'b0;
      if (!env.script.played) begin
        tb_error({what, ": the script did not arm playback"});
        return;
      end
      timed_run(target, run_word, what, taken);

      // the rest of the case
      env.script.lines = all_lines[poll_line:$];
      env.run_script();
      env.script.lines = all_lines;
      env.scoreboard.evaluate(1);
      env.scoreboard.check_state(env.master);
      env.adc.stop();
      if (error_count == errors_before)
        tb_note($sformatf("%s: %s, case records match", what, outcome(taken)));
      else tb_error({what, ": case failed"});
    end
  endtask

  task automatic timed_run(int target, bit [31:0] run_word, string what, output bit taken);
    wb_tb_txn write = new(wb_tb_txn::ACCESS, 32'(REG_CTRL), 1'b1, run_word);
    longint period = longint'(env.adc.period_half) * 833;
    longint low = longint'(env.adc.period_half - env.adc.period_half / 2) * 833;
    longint planned_reset;
    longint push_at;
    longint first_clk;
    longint ready_rises;
    int seen;
    bit expect_taken;

    // The ADC reset is driven low at the falling edge two periods on, and
    // clk rises at 833 ps modulo one period, so the write is pushed its
    // wait-state bound plus one edge before its last wait state is to end.
    // A CTRL write takes exactly its bound, because it is checked in the
    // host's own registers.
    write.back_to_back  = 1'b1;
    env.adc.ignore_hold = 1'b1;
    reset_edge_time     = 0;
    wait_end_time       = 0;
    @(negedge env.adc.vif.adc_clk);
    planned_reset = $time + 2 * period + low;
    fork
      begin
        @(negedge env.adc.vif.adc_clk);
        env.adc.reset_pulse(SWEEP_RESET_RISES);
      end
      watch_reset_edge();
      watch_ctrl_write();
    join_none
    if (!env.master.bound.exists("global_write")) begin
      tb_error($sformatf("%s: no wait-state bound for a global register write", what));
      return;
    end
    first_clk = ((planned_reset - 833) / CLK_PS + 1) * CLK_PS + 833;
    push_at   = first_clk + longint'(target - env.master.bound["global_write"] - 2) * CLK_PS;
    if (push_at <= $time) begin
      tb_error($sformatf("%s: too early to plan", what));
      return;
    end
    #(push_at - $time);
    env.master.queue.push_back(write);
    while (!write.done) #1;

    // A RUN taken here waits for CAPTURE_READY, so the ADC model must not
    // start from the write.
    if (!write.error) begin
      env.adc.state    = wb_tb_adc::ARMED;
      env.adc.run_seen = 1'b0;
    end
    taken = !write.error;

    // edge of the last wait state, counted on the pins
    while (wait_end_time == 0 || reset_edge_time == 0) #1;
    first_clk = ((reset_edge_time - 833) / CLK_PS + 1) * CLK_PS + 833;
    seen = int'((wait_end_time - first_clk) / CLK_PS) + 1;
    expect_taken = (seen <= WINDOW_OPEN_EDGE);
    tb_note($sformatf(
            "%s: last wait state ends at clk edge %0d after the reset, RUN %s", what, seen,
            outcome(taken)));
    if (seen != target) tb_error($sformatf("%s: the write landed on edge %0d", what, seen));
    if (taken != expect_taken)
      tb_error($sformatf("%s: RUN %s, expected %s", what, outcome(taken), outcome(expect_taken)));

    // the first edge that finds CAPTURE_READY set, from reads back to back
    ready_found = 1'b0;
    run_pending = taken;
    fork
      watch_ready_edge();
    join_none
    while (env.adc.vif.adc_rst_n !== 1'b1) begin
      keep_polling();
      #(CLK_PS / 2);
    end
    ready_rises = adc_rises;
    while (!ready_found) begin
      keep_polling();
      #(CLK_PS / 2);
      if (adc_rises - ready_rises > 4 * READY_ADC_CYCLES) begin
        tb_error({what, ": CAPTURE_READY did not rise"});
        return;
      end
    end
    env.wait_idle();
    // one rise of slack for the step of the loop that saw the reset end
    if (adc_rises - ready_rises > READY_ADC_CYCLES + 1)
      tb_error($sformatf("%s: CAPTURE_READY after %0d adc_clk rises", what, adc_rises - ready_rises
               ));
    env.adc.ignore_hold = 1'b0;

    if (taken) begin
      expect_read(32'(REG_CTRL), run_word, '1, {what, ": taken RUN"});
    end else begin
      // nothing captured, then the case's own RUN
      expect_read(32'(REG_CTRL), 32'd0, '1, {what, ": refused RUN"});
      repeat (20 * env.adc.period_half) #(CLK_PS);
      expect_read(32'(REG_HEAD_L1), 32'd0, '1, {what, ": refused RUN"});
      env.master.wr(32'(REG_CTRL), run_word);
    end
  endtask

  function automatic string outcome(bit taken);
    if (taken) return "taken";
    return "refused";
  endfunction

  task automatic keep_polling();
    while (!ready_found && env.master.queue.size() < 3) begin
      wb_tb_txn read = new(wb_tb_txn::ACCESS, 32'(REG_ADC_STATUS), 1'b0);
      read.back_to_back = 1'b1;
      env.master.queue.push_back(read);
    end
  endtask

  task automatic watch_reset_edge();
    do @(posedge env.adc.vif.adc_clk); while (env.adc.vif.adc_rst_n !== 1'b0);
    reset_edge_time = $time;
  endtask

  // Values are read at the clk edge, before the design updates them. The last
  // wait state is the last data-phase cycle with HREADYOUT low and OKAY.
  task automatic watch_ctrl_write();
    bit in_data = 1'b0;
    forever begin
      @(posedge env.vif.clk);
      if (in_data) begin
        if (!env.vif.HREADYOUT && !env.vif.HRESP) wait_end_time = $time;
        else if (env.vif.HREADYOUT) return;
      end
      if (env.vif.HSEL && env.vif.HTRANS[1] && env.vif.HWRITE && env.vif.HREADYOUT
          && env.vif.HADDR[17:0] == 18'(REG_CTRL))
        in_data = 1'b1;
    end
  endtask

  // A read takes its data at the edge that ends its address phase, so the
  // first read that returns 1 after one that returned 0 at the edge before
  // marks the first edge that finds CAPTURE_READY set. The ADC model counts
  // the latency of a taken RUN from that edge, with the adc_clk rise since.
  task automatic watch_ready_edge();
    bit     pending = 1'b0;
    longint pending_edge;
    bit     last_value = 1'b1;
    longint last_edge = 0;
    forever begin
      @(posedge env.vif.clk);
      if (pending) begin
        if (env.vif.HRDATA[0] && !last_value) begin
          if (last_edge != pending_edge - CLK_PS)
            tb_error("CAPTURE_READY rose between two reads that were not back to back");
          ready_edge_time = pending_edge;
          if (run_pending) begin
            env.adc.note_run();
            env.adc.rises_since_run = (last_rise_time > pending_edge) ? 1 : 0;
          end
          ready_found = 1'b1;
          return;
        end
        last_value = env.vif.HRDATA[0];
        last_edge  = pending_edge;
      end
      pending = env.vif.HSEL && env.vif.HTRANS[1] && !env.vif.HWRITE && env.vif.HREADYOUT
                && env.vif.HADDR[17:0] == 18'(REG_ADC_STATUS);
      pending_edge = $time;
    end
  endtask
endclass
