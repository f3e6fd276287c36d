// =============================================================================
// wb_test_powerup.svh : power-up with adc_clk stopped
// =============================================================================
class wb_test_powerup extends wb_test_base;
  // core cycles of reads while adc_clk is stopped after the core reset
  localparam int STOPPED_CYCLES = 600;

  // rises with adc_rst_n low once adc_clk starts
  localparam int START_RESET_RISES = 4;

  longint adc_rises;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    if (!env.load_case()) return;
    if (!env.adc.held_at_start) begin
      tb_error("adc_clk ran from power-on, the test needs +adc_held_start");
      return;
    end
    fork
      count_adc_rises();
    join_none
    note_powerup_state();

    stopped_reads();
    if (adc_rises != 0) tb_error($sformatf("adc_clk rose %0d times while held", adc_rises));

    // The clock starts inside its reset, and the case sets up its channel
    // and writes RUN only once CAPTURE_READY is set. Every record must match
    // the model, which takes block 0 as the first block captured.
    env.adc.start_clock(START_RESET_RISES);
    wait_capture_ready();
    expect_read(32'(REG_HEAD_L1), 32'd0, '1, "CAPTURE_READY set");
    env.run_script();
    env.scoreboard.check_state(env.master);
  endtask

  task automatic count_adc_rises();
    forever begin
      @(posedge env.adc.vif.adc_clk);
      adc_rises++;
    end
  endtask

  // the heads stay at zero and CAPTURE_READY clear
  task automatic stopped_reads();
    bit [31:0] head_l1;
    bit [31:0] head_l5;
    bit [31:0] adc_status;
    longint limit = env.master.cycle + STOPPED_CYCLES;
    int reads;
    do begin
      env.master.rd(32'(REG_HEAD_L1), head_l1);
      if (NUM_BANDS > 1) env.master.rd(32'(REG_HEAD_L5), head_l5);
      else head_l5 = 32'd0;
      env.master.rd(32'(REG_ADC_STATUS), adc_status);
      reads++;
      if (head_l1 != 0 || head_l5 != 0 || (adc_status & CAPTURE_READY)) begin
        tb_error($sformatf(
                 "adc_clk stopped, cycle %0d: HEAD_L1 %0d, HEAD_L5 %0d, ADC_STATUS %08h",
                 env.master.cycle,
                 head_l1,
                 head_l5,
                 adc_status
                 ));
        return;
      end
    end while (env.master.cycle < limit);
    tb_note($sformatf("adc_clk stopped: %0d rounds of head and status reads", reads));
  endtask

  // the write-side handshake state drawn at power-on, for the log only
  task automatic note_powerup_state();
`ifndef WB_GATE_LEVEL
    tb_note($sformatf(
            "power-up state: clear_ack %b, wr_down %b",
            $root.tb_top.dut.u_ingest.u_rst_sync.clear_ack,
            $root.tb_top.dut.u_ingest.u_rst_sync.wr_down
            ));
`endif
  endtask
endclass
