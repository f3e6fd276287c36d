// =============================================================================
// wb_tb_env.svh : testbench components and their start
// =============================================================================
class wb_tb_env;
  virtual wb_tb_ahb_if vif;
  wb_tb_adc            adc;
  wb_tb_ahb_master     master;
  wb_tb_scoreboard     scoreboard;
  wb_tb_collector      collector;
  wb_tb_script         script;

  string               case_dir;
  string               run_dir         = ".";
  bit                  irq_error_seen;

  function new(virtual wb_tb_ahb_if vif, virtual wb_tb_adc_if adc_vif);
    this.vif   = vif;
    adc        = new(adc_vif);
    master     = new(vif, adc);
    scoreboard = new();
    collector  = new(vif, master, scoreboard);
    script     = new(master, adc, scoreboard, collector);
    void'($value$plusargs("case=%s", case_dir));
    void'($value$plusargs("run_dir=%s", run_dir));
    master.log_file = $fopen({run_dir, "/bus.txt"}, "w");
    void'($value$plusargs("idle_max=%d", master.idle_max));
    void'($value$plusargs("poll_gap=%d", script.poll_gap));
    if ($value$plusargs("only_channel=%d", script.only_channel))
      scoreboard.only_channel = script.only_channel;
    for (int i = 0; i < NUM_WAIT_CLASSES + NUM_MEAS_WAIT_CLASSES; i++) begin
      int bound;
      string cls = i < NUM_WAIT_CLASSES ? wait_class(i) : meas_wait_class(i - NUM_WAIT_CLASSES);
      if ($value$plusargs({"ws_", cls, "=%d"}, bound)) master.bound[cls] = bound;
      else master.bound[cls] = -1;
    end
  endfunction

  task automatic start();
    fork
      adc.main();
      master.main();
      collector.main();
      watch_irq();
    join_none
    core_reset(16);
  endtask

  task automatic watch_irq();
    forever begin
      #(4 * CLK_PS);
      if (vif.rst_n && vif.irq_error === 1'b1) irq_error_seen = 1'b1;
    end
  endtask

  // A core reset, then the setup every test relies on. The first access
  // after the reset is issued in the first cycle that sees rst_n high.
  task automatic core_reset(int cycles, wb_tb_txn first = null);
    wb_tb_txn reset = new(wb_tb_txn::CORE_RESET);
    bit enabled = collector.enabled;
    collector.enabled  = 1'b0;
    reset.reset_cycles = cycles;
    master.queue.push_back(reset);
    if (first != null) master.queue.push_back(first);
    while (!reset.done) #(CLK_PS);
    if (first != null) while (!first.done) #(CLK_PS);
    master.wr(32'(REG_IRQ_MASK), IRQ_RESULT | IRQ_ERROR);
    collector.enabled = 1'b1;
  endtask

  function automatic bit load_case();
    bit ok = 1'b1;
    if (case_dir == "") begin
      tb_error("no +case given");
      return 0;
    end
    ok &= adc.load({case_dir, "/samples.hex"});
    ok &= script.load({case_dir, "/host.txt"});
    ok &= scoreboard.load({case_dir, "/expect.txt"});
    void'($value$plusargs("replicate=%d", script.replicate));
    void'($value$plusargs("replicate_stride=%d", script.stride));
    if (script.replicate > 1) begin
      foreach (scoreboard.expected[i])
      if (scoreboard.expected[i].channel >= script.stride) begin
        tb_error("case channels reach past the replication stride");
        return 0;
      end
      if (script.replicate * script.stride > NUM_CHANNELS) begin
        tb_error("too many channel copies for the build");
        return 0;
      end
      scoreboard.replicate(script.replicate, script.stride);
    end
    return ok;
  endfunction

  // wait for the script, with the cycle watchdog of the test
  task automatic run_script();
    fork
      script.run();
    join_none
    #(CLK_PS);
    while (script.running) #(64 * CLK_PS);
    if (!script.ended && !script.abort) tb_error("host script stopped before END");
  endtask

  task automatic wait_idle();
    while (!master.idle() || collector.busy) #(CLK_PS);
  endtask

  // Accesses over the bound fail the wait-state test only, so that one
  // slow register does not hide every other result. Measurement accesses
  // are the exception, because only the measurement tests make them.
  function automatic void report_waits();
    if (master.over_bound.size() > 0)
      tb_note($sformatf(
              "%0d accesses over the wait-state bound, first: %s",
              master.over_bound.size(),
              master.over_bound[0]
              ));
    foreach (master.over_bound[i])
    if (master.over_bound[i].substr(0, 4) == "meas_") tb_error(master.over_bound[i]);
    for (int i = 0; i < NUM_MEAS_WAIT_CLASSES; i++) begin
      string cls = meas_wait_class(i);
      if (master.accesses.exists(cls) && master.bound[cls] < 0)
        tb_error($sformatf("%s: accesses measured, no bound in the specification", cls));
    end
    foreach (master.max_waits[cls])
    tb_note($sformatf(
            "wait states %-10s max %0d over %0d accesses",
            cls,
            master.max_waits[cls],
            master.accesses[cls]
            ));
  endfunction

  function automatic void finish();
    scoreboard.evaluate(1);
    scoreboard.write_records({run_dir, "/records.txt"});
    report_waits();
  endfunction
endclass
