// =============================================================================
// wb_test_enable_checks.svh : enable refused with each cause
// =============================================================================
class wb_test_enable_checks extends wb_test_base;
  bit [31:0] head;
  int        channel;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  function automatic wb_tb_channel valid();
    wb_tb_channel rows = new();
    rows.dyn.blk_pos = head;
    return rows;
  endfunction

  // enable one channel and check the outcome, cause 0 meaning accepted
  task automatic attempt(string what, wb_tb_channel rows, chan_cause_e cause);
    bit [31:0] value;
    rows.write(env.master, channel);
    expect_write(chan_addr(channel, PAGE_CMD), CMD_ENABLE, 1'b0);
    status(channel, value);
    if (cause == CAUSE_NONE) begin
      if (value[1:0] == OWN_INACTIVE)
        tb_error($sformatf("%s: refused with status %08h", what, value));
      expect_write(chan_addr(channel, PAGE_CMD), CMD_DISABLE, 1'b0);
      wait_inactive(channel, 20_000);
    end else if (value[1:0] != OWN_INACTIVE || value[11:8] != cause) begin
      tb_error($sformatf("%s: status %08h, expected inactive with cause %0d", what, value, cause));
      if (value[1:0] != OWN_INACTIVE) begin
        expect_write(chan_addr(channel, PAGE_CMD), CMD_DISABLE, 1'b0);
        wait_inactive(channel, 20_000);
      end
    end
    channel = (channel + 1) % NUM_CHANNELS;
  endtask

  virtual task run();
    wb_tb_channel rows;
    bit full_build = NUM_ARMS == MAX_ARMS;
    bit [31:0] value;
    longint limit;

    // a frozen head well past the ring size
    env.scoreboard.ignore = 1'b1;
    env.adc.load_random(700);
    env.adc.play();
    wait_capture_ready();
    env.master.wr(32'(REG_CTRL), CTRL_RUN);
    while (!env.adc.finished()) #(CLK_PS);
    limit = env.master.cycle + 10_000;
    do env.master.rd(32'(REG_HEAD_L1), head); while (head != 700 && env.master.cycle < limit);
    if (head != 700) tb_error($sformatf("head %0d after 700 blocks", head));

    attempt("valid", valid(), CAUSE_NONE);

    // code length
    rows = valid();
    rows.cfg.code_len = 14'd63;
    attempt("code_len 63", rows, CAUSE_CODE_LEN);
    rows.cfg.code_len = 14'd0;
    attempt("code_len 0", rows, CAUSE_CODE_LEN);
    rows.cfg.code_len = 14'd64;
    attempt("code_len 64", rows, CAUSE_NONE);

    // spacings
    rows = valid();
    rows.cfg.el_spacing = 5'd0;
    attempt("E/L spacing 0", rows, CAUSE_SPACING);
    rows.cfg.el_spacing = 5'd17;
    rows.cfg.vv_spacing = 5'd17;
    attempt("E/L spacing 17", rows, CAUSE_SPACING);
    rows.cfg.el_spacing = 5'd16;
    rows.cfg.vv_spacing = 5'd16;
    attempt("spacings 16", rows, CAUSE_NONE);
    if (full_build) begin
      rows = valid();
      rows.cfg.vv_spacing = 5'd17;
      attempt("VE/VL spacing 17", rows, CAUSE_SPACING);
      rows.cfg.vv_spacing = 5'd0;
      attempt("VE/VL spacing 0", rows, CAUSE_SPACING);
      rows.cfg.vv_spacing = rows.cfg.el_spacing - 1;
      attempt("VE/VL below E/L", rows, CAUSE_SPACING);
      rows.cfg.vv_spacing = rows.cfg.el_spacing;
      attempt("VE/VL equal to E/L", rows, CAUSE_NONE);
    end

    // integration lengths
    rows = valid();
    rows.cfg.track_len = 8'd0;
    attempt("track_len 0", rows, CAUSE_INTEG_LEN);
    if (full_build) begin
      rows = valid();
      rows.cfg.data_en = 1'b1;
      rows.cfg.data_len = 8'd0;
      attempt("data_len 0", rows, CAUSE_INTEG_LEN);
      rows.cfg.data_en = 1'b0;
      attempt("data_len 0, data off", rows, CAUSE_NONE);
    end

    // code slots
    rows = valid();
    rows.cfg.code_src = CODE_SRC_MEMORY;
    rows.cfg.track_slot = 6'(CODE_SLOTS - 1);
    rows.cfg.data_slot = 6'(CODE_SLOTS - 1);
    rows.cfg.code_len = 14'd4097;
    attempt("code in last slot, 4097 chips", rows, CAUSE_CODE_SLOT);
    rows.cfg.code_len = 14'd4096;
    attempt("code in last slot, 4096 chips", rows, CAUSE_NONE);
    rows.cfg.track_slot = 6'(CODE_SLOTS);
    rows.cfg.code_len   = 14'd64;
    attempt("slot beyond the code RAM", rows, CAUSE_CODE_SLOT);
    if (full_build) begin
      rows.cfg.track_slot = 6'd0;
      rows.cfg.data_slot  = 6'(CODE_SLOTS - 1);
      rows.cfg.data_en    = 1'b1;
      rows.cfg.code_len   = 14'd4097;
      attempt("data code in last slot, 4097 chips", rows, CAUSE_CODE_SLOT);
    end

    // start block
    rows = valid();
    rows.dyn.blk_pos = head - 32'd496;
    attempt("start 496 behind", rows, CAUSE_START_BLK);
    rows.dyn.blk_pos = head - 32'd495;
    attempt("start 495 behind", rows, CAUSE_NONE);
    rows.dyn.blk_pos = head + 32'd2049;
    attempt("start 2049 ahead", rows, CAUSE_START_BLK);
    rows.dyn.blk_pos = head + 32'h8000_0000;
    attempt("start 2^31 away", rows, CAUSE_START_BLK);
    rows.dyn.blk_pos = head + 32'd2048;
    rows.write(env.master, channel);
    expect_write(chan_addr(channel, PAGE_CMD), CMD_ENABLE, 1'b0);
    expect_read(chan_addr(channel, PAGE_STATUS), 32'h0000_0011, 32'h0000_0F13, "2048 ahead:");
    expect_write(chan_addr(channel, PAGE_CMD), CMD_DISABLE, 1'b0);
    wait_inactive(channel, 20_000);
    channel = (channel + 1) % NUM_CHANNELS;

    // band and secondary code
    rows = valid();
    if (full_build) begin
      rows.rate.band = BAND_L5;
      attempt("band L5", rows, CAUSE_NONE);
    end else begin
      // a one-band build refuses the band at the row write already
      rows.write(env.master, channel);
      expect_write(chan_addr(channel, PAGE_RATE) + 8, 32'd1, 1'b1);
      expect_read(chan_addr(channel, PAGE_RATE) + 8, 32'd0, 32'd1, "band L5:");
    end

    // several failures report the first cause of the table
    rows = valid();
    rows.cfg.code_len  = 14'd63;
    rows.cfg.track_len = 8'd0;
    rows.sec.sec_len   = 8'd0;
    rows.cfg.sec_en    = 1'b1;
    attempt("code_len, track_len and sec_len", rows, CAUSE_CODE_LEN);
    rows.cfg.code_len = 14'd64;
    attempt("track_len and sec_len", rows, CAUSE_INTEG_LEN);
    rows = valid();
    rows.cfg.sec_en = 1'b1;
    rows.sec.sec_len = 8'd0;
    rows.dyn.blk_pos = head + 32'd4096;
    attempt("start 4096 ahead and sec_len", rows, CAUSE_START_BLK);
    rows.cfg.code_src = CODE_SRC_MEMORY;
    rows.cfg.track_slot = 6'(CODE_SLOTS);
    attempt("code slot, start 4096 ahead and sec_len", rows, CAUSE_CODE_SLOT);
    rows = valid();
    rows.cfg.sec_en = 1'b1;
    rows.sec.sec_len = 8'd0;
    attempt("sec_len 0", rows, CAUSE_SEC_LEN);
    rows.sec.sec_len = 8'd129;
    attempt("sec_len 129", rows, CAUSE_SEC_LEN);
    rows.sec.sec_len = 8'd128;
    attempt("sec_len 128", rows, CAUSE_NONE);

    expect_read(32'(REG_ACTIVE_LO), 32'd0, '1, "at the end:");
    expect_read(32'(REG_ACTIVE_HI), 32'd0, '1, "at the end:");
  endtask
endclass
