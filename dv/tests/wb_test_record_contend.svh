// =============================================================================
// wb_test_record_contend.svh : host record reads against the loop's reads
// =============================================================================
class wb_test_record_contend extends wb_test_base;
  localparam string RECORD_CLASS = "record";

  // host record reads in flight when a tracking dump of their channel arrived
  int  met_dump;
  bit  watching;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  // Back-to-back reads of the later record words, which leave the first-word
  // latch of the collector alone (section 7). The loop reads of the same
  // half go second, and the loop results and records stay exact (section 10).
  virtual task run();
    int channels[$];
    int reads;
    int bound;
    int stop_block;
    int saved_idle;
    if (!env.load_case()) return;
    case_channels(channels);
    if (channels.size() == 0) begin
      tb_error("the case has no records");
      return;
    end
    bound = env.master.bound.exists(RECORD_CLASS) ? env.master.bound[RECORD_CLASS] : -1;
    if (bound < 0) begin
      tb_error("no wait-state bound for record reads");
      return;
    end

    watching = 1'b1;
    fork
      env.script.run();
      watch_dumps();
    join_none
    #(CLK_PS);
    while (!env.script.played && env.script.running) #(CLK_PS);
    stop_block = env.adc.blocks() * 15 / 16;
    saved_idle = env.master.idle_max;
    env.master.idle_max = 0;
    while (env.adc.lines_sampled < stop_block * BLOCK_SAMPLES && !env.adc.finished() &&
           env.script.running) begin
      int channel = channels[reads%channels.size()];
      bit [31:0] value;
      env.master.rd(chan_addr(channel, PAGE_TRACK) + 4 * (1 + reads % (TRACK_WORDS - 1)), value);
      reads++;
    end
    env.master.idle_max = saved_idle;
    watching = 1'b0;
    tb_note($sformatf(
            "%0d record reads during playback, %0d of them met a tracking dump of their channel",
            reads,
            met_dump
            ));
    if (reads == 0) tb_error("no record read during playback");
    if (met_dump == 0) tb_error("no record read met a dump of its channel");

    while (env.script.running) #(CLK_PS);
    if (!env.script.ended) tb_error("host script stopped before END");
    env.scoreboard.check_state(env.master);
    if (env.master.max_waits[RECORD_CLASS] > bound)
      tb_error(
          $sformatf(
          "record read took %0d wait states, bound %0d", env.master.max_waits[RECORD_CLASS], bound
          ));
    else
      tb_note($sformatf(
              "record reads at most %0d wait states, bound %0d",
              env.master.max_waits[RECORD_CLASS],
              bound
              ));
  endtask

  // A read is counted once, from its address phase to its completion.
  task automatic watch_dumps();
`ifdef WB_GATE_LEVEL
    tb_error("the test watches the engine's dump strobe, absent in a netlist");
`else
    wb_tb_txn counted;
    while (watching) begin
      wb_tb_txn read;
      @(posedge $root.tb_top.clk);
      #2;
      read = env.master.data_phase != null ? env.master.data_phase : env.master.addr_phase;
      if (read == null || read.write || read == counted) continue;
      if (wb_tb_ahb_master::access_class(read.addr, 1'b0, '0) != RECORD_CLASS) continue;
      if ($root.tb_top.dut.dump.ch_valid === 1'b1 && $root.tb_top.dut.dump.track_valid === 1'b1
          && int'($root.tb_top.dut.dump.ch) == int'((read.addr[17:0] - 18'h1_0000) >> 10)) begin
        met_dump++;
        counted = read;
      end
    end
`endif
  endtask
endclass
