// =============================================================================
// wb_test_case.svh : a model case played end to end
// =============================================================================
class wb_test_case extends wb_test_base;
  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int split_channel = -1;
    int max_lag;
    bit [31:0] lag;
    if (!env.load_case()) return;
    if ($value$plusargs("split_channel=%d", split_channel)) begin
      env.collector.split_channel = split_channel;
      env.collector.split_left    = 2;
    end
    env.run_script();
    env.scoreboard.check_state(env.master);
    if (split_channel >= 0 && env.collector.split_done == 0)
      tb_error("no record was read across a dump");

    // worst lag against the real-time target, in blocks
    if ($value$plusargs("max_lag=%d", max_lag)) begin
      env.master.rd(32'(REG_WORST_LAG), lag);
      tb_note($sformatf("WORST_LAG %0d blocks", lag[12:0]));
      if (lag[12:0] >= max_lag)
        tb_error($sformatf("WORST_LAG %0d blocks, target below %0d", lag[12:0], max_lag));
    end
  endtask
endclass
