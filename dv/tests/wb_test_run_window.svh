// =============================================================================
// wb_test_run_window.svh : RUN written as each reset ends
// =============================================================================
class wb_test_run_window extends wb_test_base;
  // adc_clk cycles from the end of the later reset to CAPTURE_READY, in RTL
  localparam int READY_ADC_CYCLES = 12;

  // RUN with formats that a refused write must not leave behind
  localparam bit [31:0] RUN_WORD = 32'h0000_0015;

  longint adc_rises;
  longint rises_at_core_end;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    if (!env.load_case()) return;
    fork
      count_adc_rises();
    join_none
    wait_capture_ready();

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
endclass
