// =============================================================================
// wb_test_accept.svh : real-time acceptance run with lag and load report
// =============================================================================
class wb_test_accept extends wb_test_case;
  longint blocks_issued;
  longint play_cycles;
  longint play_issued;
  int     worst_lag;
  int     worst_channel = -1;
  bit     watching;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int max_lag = -1;
    void'($value$plusargs("max_lag=%d", max_lag));
    watching = 1'b1;
    fork
      watch();
    join_none
    super.run();
    watching = 1'b0;

    tb_note($sformatf("testbench worst lag %0d blocks, channel %0d", worst_lag, worst_channel));
    if (max_lag >= 0 && worst_lag >= max_lag)
      tb_error($sformatf("testbench worst lag %0d blocks, target below %0d", worst_lag, max_lag));
    tb_note($sformatf("engine busy %0d blocks in %0d core cycles of playback, fraction %.4f",
                      play_issued, play_cycles, real'(play_issued) / real'(play_cycles)));
    tb_note($sformatf("engine issued %0d blocks in the whole run", blocks_issued));
  endtask

  // The block-issue strobe is read from the engine for this report only. The
  // lag is taken against the lines the testbench has driven, so it includes
  // the capture latency and is never below the design's own figure.
  task automatic watch();
`ifdef WB_GATE_LEVEL
    // A netlist has no engine hierarchy, so a lag target fails rather than pass unchecked.
    int max_lag;
    if ($value$plusargs("max_lag=%d", max_lag))
      tb_error("the testbench lag needs the engine hierarchy, absent in a netlist");
`else
    while (watching) begin
      @(posedge $root.tb_top.clk);
      if (env.adc.state == wb_tb_adc::PLAYING) play_cycles++;
      if ($root.tb_top.dut.visit.blk_valid !== 1'b1) continue;
      blocks_issued++;
      if (env.adc.state == wb_tb_adc::PLAYING) play_issued++;
      begin
        longint lag = longint'(env.adc.lines_sampled / BLOCK_SAMPLES)
                      - longint'($root.tb_top.dut.visit.blk_idx);
        if (lag > worst_lag) begin
          worst_lag     = int'(lag);
          worst_channel = int'($root.tb_top.dut.visit.blk_ch);
        end
      end
    end
`endif
  endtask
endclass
