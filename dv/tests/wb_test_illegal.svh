// =============================================================================
// wb_test_illegal.svh : ERROR responses and refused writes
// =============================================================================
class wb_test_illegal extends wb_test_base;
  bit [31:0] code_last = 32'h2_0000 + 4 * (CODE_SLOTS * SLOT_WORDS - 1);

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  // ---------------------------------------------------------------------------
  // Everything an ERROR write could have touched
  // ---------------------------------------------------------------------------
  task automatic snapshot(int channel, ref bit [31:0] words[$]);
    bit [31:0] globals[6] = '{
        32'(REG_CTRL),
        32'(REG_THRESHOLD),
        32'(REG_IRQ_MASK),
        32'(REG_IRQ_STATUS),
        32'(REG_BAND_STATUS),
        32'(REG_ACTIVE_LO)
    };
    bit [9:0] pages[6] = '{PAGE_CFG, PAGE_RATE, PAGE_DYN, PAGE_SHADOW, PAGE_LOOP, PAGE_SEC};
    int widths[6] = '{CFG_ROW_W, RATE_ROW_W, DYN_BITS, SHADOW_ROW_W, LOOP_ROW_W, SEC_ROW_W};
    bit [31:0] value;
    words.delete();
    foreach (globals[i]) begin
      env.master.rd(globals[i], value);
      words.push_back(value);
    end
    foreach (pages[p])
      for (int w = 0; w < (widths[p] + 31) / 32; w++) begin
        env.master.rd(chan_addr(channel, pages[p]) + 4 * w, value);
        words.push_back(value);
      end
    env.master.rd(32'h2_0000, value);
    words.push_back(value);
    env.master.rd(code_last, value);
    words.push_back(value);
  endtask

  function automatic void illegal_addresses(ref bit [31:0] list[$]);
    int last = NUM_CHANNELS - 1;
    bit [9:0] holes[$] = '{
        10'(4 * ((CFG_ROW_W + 31) / 32)),
        10'h03C,
        10'(PAGE_RATE + 4 * ((RATE_ROW_W + 31) / 32)),
        10'h07C,
        10'(PAGE_DYN + 4 * DYN_WORDS),
        10'h0FC,
        10'(PAGE_SHADOW + 4 * ((SHADOW_ROW_W + 31) / 32)),
        10'h13C,
        10'(PAGE_SEC + 4 * ((SEC_ROW_W + 31) / 32)),
        10'h1BC,
        10'h1CC,
        10'h1FC,
        10'(PAGE_TRACK + 4 * TRACK_WORDS),
        10'h27C,
        NUM_ARMS == MAX_ARMS ? 10'(PAGE_DATA + 4 * DATA_WORDS) : PAGE_DATA,
        10'h2FC,
        10'h300,
        10'h3FC
    };
    list = '{
        32'h0_002C,
        32'h0_0038,
        32'h0_003C,
        32'h0_0058,
        32'h0_00FC,
        32'h0_0100,
        32'h0_8000,
        32'h0_FFFC,
        32'h2_0000 + 4 * CODE_SLOTS * SLOT_WORDS,
        32'h2_7FFC,
        32'h3_0010,
        32'h3_3FFC,
        32'h3_40AC,
        32'h3_7FFC,
        32'h3_8000,
        32'h3_FFFC
    };
    // the loop row fills its page
    if ((LOOP_ROW_W + 31) / 32 < 16) begin
      holes.push_back(10'(PAGE_LOOP + 4 * ((LOOP_ROW_W + 31) / 32)));
      holes.push_back(10'h17C);
    end
    foreach (holes[i]) begin
      list.push_back(chan_addr(0, holes[i]));
      list.push_back(chan_addr(last, holes[i]));
    end
    if (NUM_CHANNELS < MAX_CHANNELS) begin
      list.push_back(chan_addr(NUM_CHANNELS, PAGE_CFG));
      list.push_back(chan_addr(NUM_CHANNELS, PAGE_STATUS));
      list.push_back(chan_addr(NUM_CHANNELS, PAGE_TRACK));
      list.push_back(chan_addr(MAX_CHANNELS - 1, PAGE_CFG));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  virtual task run();
    bit [31:0] prior[$];
    bit [31:0] later[$];
    bit [31:0] list[$];
    bit [31:0] value;
    bit [2:0] sizes[3] = '{3'd0, 3'd1, 3'd3};
    wb_tb_channel valid = new();

    // identity
    expect_read(32'(REG_ID), ID_VALUE, '1, "ID:");
    expect_read(32'(REG_BUILD), {
                10'd0, 6'(CODE_SLOTS), 2'd0, 2'(NUM_BANDS), 4'(NUM_ARMS), 8'(NUM_CHANNELS)}, '1,
                "BUILD:");

    // known contents where an ERROR write could land
    valid.write(env.master, 0);
    valid.write(env.master, NUM_CHANNELS - 1);
    env.master.wr(32'h2_0000, 32'h1357_9BDF);
    env.master.wr(code_last, 32'h2468_ACE0);
    snapshot(0, prior);

    // unmapped, reserved and absent addresses
    illegal_addresses(list);
    foreach (list[i]) begin
      expect_read_error(list[i]);
      expect_write(list[i], 32'hFFFF_FFFF, 1'b1);
    end

    // sizes and alignment
    foreach (sizes[i]) begin
      expect_write(32'(REG_THRESHOLD), 32'd5, 1'b1, sizes[i]);
      expect_read_error(32'(REG_THRESHOLD), sizes[i]);
      expect_write(chan_addr(0, PAGE_CFG), 32'hFFFF_FFFF, 1'b1, sizes[i]);
      expect_read_error(chan_addr(0, PAGE_CFG), sizes[i]);
      expect_write(32'h2_0000, 32'hFFFF_FFFF, 1'b1, sizes[i]);
    end
    for (int offset = 1; offset < 4; offset++) begin
      expect_write(32'(REG_THRESHOLD) + offset, 32'd5, 1'b1);
      expect_read_error(32'(REG_THRESHOLD) + offset);
      expect_write(chan_addr(0, PAGE_RATE) + offset, 32'hFFFF_FFFF, 1'b1);
      expect_read_error(chan_addr(0, PAGE_RATE) + offset);
      expect_write(32'h2_0000 + offset, 32'hFFFF_FFFF, 1'b1);
    end

    // field values
    expect_write(32'(REG_CTRL), 32'h0000_0006, 1'b1);
    expect_write(32'(REG_CTRL), 32'h0000_0018, 1'b1);
    expect_write(32'(REG_THRESHOLD), 32'd0, 1'b1);
    expect_write(32'(REG_THRESHOLD), 32'd65, 1'b1);
    expect_write(32'(REG_THRESHOLD), 32'd127, 1'b1);
    expect_write(chan_addr(0, PAGE_CMD), 32'd0, 1'b1);
    expect_write(chan_addr(0, PAGE_CMD), 32'd3, 1'b1);
    expect_write(chan_addr(0, PAGE_CMD), 32'hFFFF_FFFF, 1'b1);
    expect_write(chan_addr(0, PAGE_COMMIT), 32'd1, 1'b1);
    expect_write(chan_addr(0, PAGE_RATE) + 4, 32'h4000_0001, 1'b1);
    expect_write(chan_addr(0, PAGE_SHADOW) + 4, 32'h4000_0001, 1'b1);
    if (NUM_BANDS == 1) begin
      expect_write(chan_addr(0, PAGE_RATE) + 8, 32'd1, 1'b1);
      expect_write(chan_addr(0, PAGE_SHADOW) + 8, 32'd1, 1'b1);
    end

    snapshot(0, later);
    foreach (prior[i])
      if (later[i] != prior[i])
        tb_error($sformatf(
                 "word %0d of the snapshot changed from %08h to %08h", i, prior[i], later[i]));

    // read-only registers and record words ignore writes
    read_only(32'(REG_ID));
    read_only(32'(REG_BUILD));
    read_only(32'(REG_HEAD_L1));
    read_only(32'(REG_HEAD_L5));
    read_only(32'(REG_ACTIVE_LO));
    read_only(32'(REG_ACTIVE_HI));
    read_only(chan_addr(0, PAGE_STATUS));
    read_only(chan_addr(0, PAGE_TRACK));
    read_only(chan_addr(0, PAGE_TRACK) + 8);
    if (NUM_ARMS == MAX_ARMS) read_only(chan_addr(0, PAGE_DATA) + 4);

    // legal limits of the same fields
    expect_write(32'(REG_THRESHOLD), 32'd64, 1'b0);
    expect_read(32'(REG_THRESHOLD), 32'd64, 32'h7F, "THRESHOLD:");
    expect_write(32'(REG_THRESHOLD), 32'd1, 1'b0);
    expect_read(32'(REG_THRESHOLD), 32'd1, 32'h7F, "THRESHOLD:");
    expect_write(32'(REG_THRESHOLD), 32'(THRESH_RESET), 1'b0);
    expect_write(chan_addr(0, PAGE_RATE) + 4, 32'h4000_0000, 1'b0);
    expect_read(chan_addr(0, PAGE_RATE) + 4, 32'h4000_0000, '1, "RATE:");

    refused_on_active();
  endtask

  task automatic read_only(bit [31:0] addr);
    bit [31:0] value;
    env.master.rd(addr, value);
    expect_write(addr, ~value, 1'b0);
    expect_read(addr, value, '1, "read-only:");
  endtask

  // ---------------------------------------------------------------------------
  // Writes that the ownership rules refuse
  // ---------------------------------------------------------------------------
  task automatic refused_on_active();
    wb_tb_channel waiting = new();
    bit [9:0] rows[5] = '{
        PAGE_CFG,
        PAGE_RATE,
        PAGE_DYN,
        PAGE_SEC,
        10'(PAGE_DYN + 4 * (DYN_WORDS - 1))
    };
    bit [31:0] value;
    bit [31:0] shadow_word;

    // enabled with a future start block, so the engine leaves it alone
    waiting.dyn.blk_pos = 32'd1000;
    waiting.write(env.master, 0);
    waiting.write(env.master, 1);
    expect_write(chan_addr(0, PAGE_CMD), CMD_ENABLE, 1'b0);
    expect_read(chan_addr(0, PAGE_STATUS), 32'h0000_0011, 32'h0000_0F13, "waiting:");

    foreach (rows[i]) begin
      env.master.rd(chan_addr(0, rows[i]), value);
      expect_write(chan_addr(0, rows[i]), ~value, 1'b1);
      expect_read(chan_addr(0, rows[i]), value, '1, "refused row write:");
    end
    expect_write(chan_addr(0, PAGE_CMD), CMD_ENABLE, 1'b1);

    // commits
    expect_write(chan_addr(0, PAGE_COMMIT), 32'd0, 1'b1);
    waiting.shadow.commit_target = 32'd0;
    write_row(env.master, 0, PAGE_SHADOW, 1024'(waiting.shadow), SHADOW_ROW_W);
    expect_write(chan_addr(0, PAGE_COMMIT), 32'd1, 1'b1);
    expect_read(chan_addr(0, PAGE_STATUS), 32'h0000_0000, 32'h0000_0008, "refused commit:");
    waiting.shadow.commit_target = 32'd50;
    write_row(env.master, 0, PAGE_SHADOW, 1024'(waiting.shadow), SHADOW_ROW_W);
    expect_write(chan_addr(0, PAGE_COMMIT), 32'd1, 1'b0);
    expect_read(chan_addr(0, PAGE_STATUS), 32'h0000_0008, 32'h0000_0008, "commit:");
    expect_write(chan_addr(0, PAGE_COMMIT), 32'd1, 1'b1);
    env.master.rd(chan_addr(0, PAGE_SHADOW), shadow_word);
    expect_write(chan_addr(0, PAGE_SHADOW), ~shadow_word, 1'b1);
    expect_read(chan_addr(0, PAGE_SHADOW), shadow_word, '1, "shadow while pending:");
    expect_write(chan_addr(1, PAGE_COMMIT), 32'd1, 1'b1);

    // a disable cancels the commit
    expect_write(chan_addr(0, PAGE_CMD), CMD_DISABLE, 1'b0);
    wait_inactive(0, 10_000);
    expect_read(chan_addr(0, PAGE_STATUS), 32'h0000_0000, 32'h0000_0F1F, "disabled:");
  endtask
endclass
