// =============================================================================
// wb_test_meas_scan_start.svh : START records of a held ARM during a backlog
// =============================================================================
class wb_test_meas_scan_start extends wb_test_meas_scan;
  localparam int LATE_WAIT = 200;

  // channel disabled right after the ARM, or -1, and enabled again once
  // INACTIVE when restart is set
  int     stop_channel = -1;
  bit     restart;

  // channel whose record is read while the scan runs
  int     read_channel = SPARE_CHANNEL;

  // ARM and DISABLE answers, ENABLE address phase and the end of the ARM's
  // scan, in core cycles
  longint arm_cycle;
  longint stop_cycle;
  longint restart_cycle;
  longint scan_end;
  bit     scan_seen;
  bit     arm_sent;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  // As in meas_scan, with START records among the model's records. Every
  // MEAS_STATUS read until DONE must show the armed count of the model and
  // no more records than that, and counts and records must still hold a
  // while after DONE.
  virtual task run();
    held_t         result;
    bit     [31:0] value;
    bit     [31:0] done_status;
    longint        limit;
    int            armed;
    bit            ok;
    void'($value$plusargs("start_disable=%d", stop_channel));
    restart = $test$plusargs("start_reenable");
    void'($value$plusargs("scan_read=%d", read_channel));
    load_expect(ok);
    if (!ok) return;
    armed = record_words.size();
    if (stop_channel >= 0 && !(record_words.exists(stop_channel) && start_record(stop_channel)))
    begin
      tb_error($sformatf("channel %0d has no START record in the model", stop_channel));
      return;
    end
    if (restart && stop_channel < 0) begin
      tb_error("+start_reenable needs +start_disable");
      return;
    end
    if (read_channel < 0 || read_channel >= NUM_CHANNELS) begin
      tb_error($sformatf("+scan_read=%0d: no such channel", read_channel));
      return;
    end

    // script, index and held ARM
    fork
      watch_scan();
    join_none
    play_to_index(ok);
    if (!ok) return;
    held_arm_stop(int'(meas_block) - lead, result);
    tb_note($sformatf(
            "ARM of MEAS_BLK %0d at head %0d, clk held %0d adc_clk cycles from %0d: %s",
            meas_block,
            result.head_before,
            hold_adc,
            hold_from,
            response(
                result.error
            )
            ));
    if (result.error) begin
      tb_error("held ARM refused");
      return;
    end

    // counts until DONE
    done_status = 32'h3 | 32'(armed) << 8 | 32'(armed) << 16 | 32'(meas_gen) << 24;
    limit = env.master.cycle + DONE_WAIT;
    do begin
      env.master.rd(32'(MEAS_BASE) + 32'(MEAS_STATUS), value);
      if (value[14:8] != 7'(armed) || value[22:16] > 7'(armed) || value[31:24] != meas_gen) begin
        tb_error($sformatf(
                 "MEAS_STATUS %08h before DONE, %0d armed and GEN %0d expected",
                 value,
                 armed,
                 meas_gen
                 ));
        break;
      end
      if (env.master.cycle > limit) begin
        tb_error($sformatf("measurement not DONE, MEAS_STATUS %08h", value));
        break;
      end
    end while (!value[1]);
    expect_read(32'(MEAS_BASE) + 32'(MEAS_STATUS), done_status, '1, "measurement status:");
    expect_read(32'(REG_IRQ_STATUS), IRQ_MEAS | IRQ_ERROR, IRQ_MEAS | IRQ_ERROR,
                "measurement and overflow interrupts:");
    if (env.vif.irq_meas !== 1'b1) tb_error("irq_meas is not raised");
    check_records();
    expect_read(32'(REG_BAND_STATUS), 32'h1, 32'h1, "overflow of the hold:");

    // stopped channel
    if (stop_channel >= 0) begin
      status(stop_channel, value);
      if (restart && (value[1:0] != OWN_IDLE || value[11:8] != 0))
        tb_error($sformatf("channel %0d not idle after its ENABLE, STATUS %08h", stop_channel,
                           value));
      if (!restart && (value[1:0] != OWN_INACTIVE || value[2]))
        tb_error($sformatf("channel %0d not inactive after its DISABLE, STATUS %08h",
                           stop_channel, value));
      tb_note($sformatf(
              "channel %0d: DISABLE answered %0d cycles after the ARM, scan end %0d",
              stop_channel,
              stop_cycle - arm_cycle,
              scan_end - arm_cycle
              ));
      if (restart)
        tb_note($sformatf("ENABLE sent %0d cycles after the ARM", restart_cycle - arm_cycle));
      if (!scan_seen || stop_cycle >= scan_end || (restart && restart_cycle >= scan_end))
        tb_error("the DISABLE was not answered, or the ENABLE not sent, while the scan ran");
    end

    // nothing written or counted after DONE
    repeat (LATE_WAIT) #(CLK_PS);
    expect_read(32'(MEAS_BASE) + 32'(MEAS_STATUS), done_status, '1, "measurement status later:");
    check_records();
    watching = 1'b0;
    expect_write(32'(MEAS_BASE) + 32'(MEAS_BLK), meas_block + 32'd1000, 1'b0);

    tb_note($sformatf(
            "engine records: %0d, %0d of them while the scan ran", all_records, scan_records));
    env.master.wr(32'(REG_BAND_STATUS), 32'hF);
    env.master.wr(32'(REG_IRQ_STATUS), IRQ_MEAS | IRQ_ERROR);
  endtask

  function automatic bit start_record(int channel);
    return record_words[channel][0][3:0] == 4'hF;
  endfunction

  // ---------------------------------------------------------------------------
  // Held ARM, then the DISABLE and the record reads
  // ---------------------------------------------------------------------------
  // As held_arm, with the DISABLE of stop_channel back to back after the ARM,
  // ahead of the record reads that slow the scan. With restart, STATUS is read
  // back to back until the channel is INACTIVE and not stopping, and the
  // ENABLE that follows must be taken, because a START channel holds no
  // pending flag after the ARM. The reads of an armed channel take word 0
  // alone. A START record must read as such from the ARM on, and any other
  // record VALID clear until it reads as the model's.
  task automatic held_arm_stop(int block, output held_t result);
    wb_tb_txn  access;
    wb_tb_txn  stop;
    wb_tb_txn  reads    [$];
    bit        armed_row;
    bit        written;
    bit [31:0] word;
    armed_row = record_words.exists(read_channel);
    quiet_collector();
    head_step(block);
    result.head_before = block;
    access = new(wb_tb_txn::ACCESS, 32'(MEAS_BASE) + 32'(MEAS_CMD), 1'b1, MEAS_ARM);
    access.back_to_back = 1'b1;
    if (stop_channel >= 0) begin
      stop = new(wb_tb_txn::ACCESS, chan_addr(stop_channel, PAGE_CMD), 1'b1, CMD_DISABLE);
      stop.back_to_back = 1'b1;
    end
    for (int i = 0; i < SCAN_READS; i++) begin
      wb_tb_txn read = new(wb_tb_txn::ACCESS, record_addr(read_channel, armed_row ? 0 :
                                                          i % REC_WORDS), 1'b0);
      read.back_to_back = 1'b1;
      reads.push_back(read);
    end
    fork
      begin
        while (!access.done && access.addr_cycle == 0) #(CLK_PS);
        arm_sent = 1'b1;
        while (!access.done && env.master.cycle < access.addr_cycle + hold_from) #(CLK_PS);
        if (!access.done) env.master.hold_cycles = hold_cycles;
      end
    join_none
    env.master.idle_left = 0;
    env.master.queue.push_back(access);
    if (stop != null) env.master.queue.push_back(stop);
    if (restart) restart_stopped(access, stop);
    foreach (reads[i]) env.master.queue.push_back(reads[i]);
    while (!reads[SCAN_READS-1].done) #(CLK_PS);
    env.collector.enabled = 1'b1;
    result.error          = access.error;
    result.waits          = access.waits;
    arm_cycle             = access.done_cycle;
    if (stop != null) begin
      stop_cycle = stop.done_cycle;
      if (stop.error) tb_error("DISABLE after the ARM got ERROR");
    end
    foreach (reads[i]) begin
      if (reads[i].error) tb_error("record read after the ARM got ERROR");
      if (!armed_row || access.error) continue;
      word = reads[i].rdata;
      if (start_record(read_channel) || written || word[0]) begin
        if (word != record_words[read_channel][0])
          tb_error($sformatf(
                   "channel %0d record word 0 read %0d cycles after the ARM: %08h, expected %08h",
                   read_channel,
                   reads[i].done_cycle - access.done_cycle,
                   word,
                   record_words[read_channel][0]
                   ));
        written = 1'b1;
      end
    end
  endtask

  task automatic restart_stopped(wb_tb_txn access, wb_tb_txn stop);
    wb_tb_txn read;
    wb_tb_txn enable;
    longint   limit = env.master.cycle + DONE_WAIT;
    while (!stop.done) #(CLK_PS);
    do begin
      read = new(wb_tb_txn::ACCESS, chan_addr(stop_channel, PAGE_STATUS), 1'b0);
      read.back_to_back = 1'b1;
      env.master.idle_left = 0;
      env.master.run_txn(read);
    end while ((read.rdata[1:0] != OWN_INACTIVE || read.rdata[2]) && env.master.cycle < limit);
    enable = new(wb_tb_txn::ACCESS, chan_addr(stop_channel, PAGE_CMD), 1'b1, CMD_ENABLE);
    enable.back_to_back = 1'b1;
    env.master.idle_left = 0;
    env.master.run_txn(enable);
    restart_cycle = enable.addr_cycle;
    if (enable.error)
      tb_error($sformatf(
               "ENABLE of START channel %0d refused %0d cycles after the ARM, STATUS %08h",
               stop_channel,
               enable.done_cycle - access.done_cycle,
               read.rdata
               ));
  endtask

  // The first scan that starts after the ARM's address phase is the ARM's
  // own, because the script writes no ARM.
  task automatic watch_scan();
`ifndef WB_GATE_LEVEL
    bit busy;
    while (!scan_seen) begin
      @(posedge $root.tb_top.clk);
      #2;
      if (arm_sent && $root.tb_top.dut.u_meas.scan_busy === 1'b1) busy = 1'b1;
      else if (busy) begin
        scan_end  = env.master.cycle;
        scan_seen = 1'b1;
      end
    end
`endif
  endtask
endclass
