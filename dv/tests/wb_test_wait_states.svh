// =============================================================================
// wb_test_wait_states.svh : wait states per access class under load
// =============================================================================
class wb_test_wait_states extends wb_test_base;
  localparam int SHADOW_WORDS = (SHADOW_ROW_W + 31) / 32;
  localparam int RATE_WORDS = (RATE_ROW_W + 31) / 32;
  localparam int CFG_WORDS = (CFG_ROW_W + 31) / 32;
  localparam int COMMIT_LEAD = 32;
  localparam int CAPTURE_LEAD = 64;

  // search of the test: 16 passes over a capture of the L1 band
  localparam int SEARCH_HYPS = 64;
  localparam int SEARCH_BINS = 4;
  localparam int SEARCH_COH_LEN = 1125;
  localparam int SEARCH_NONCOH = 5;
  localparam int SEARCH_PERIOD = 8000;

  // channels whose shadow row the script writes after PLAY
  bit script_shadow[int];
  bit script_acq;

  int commits;
  int commits_refused;
  int acq_busy_accesses;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int channels[$];
    int spare = NUM_CHANNELS - 1;
    int next_commit;
    bit [31:0] code_word = 32'h2_0000 + 4 * (CODE_SLOTS * SLOT_WORDS - 1);
    wb_tb_channel refused = new();
    if (!env.load_case()) return;
    case_channels(channels);
    if (env.scoreboard.expects(spare) || channels.size() == 0) begin
      tb_error("the case leaves no spare channel");
      return;
    end
    scan_script();

    // a spare channel whose enable is always refused
    refused.cfg.code_len = '0;
    refused.write(env.master, spare);

    fork
      env.script.run();
    join_none
    #(CLK_PS);
    wait_lines(64 * BLOCK_SAMPLES);
    if (!script_acq) start_search(channels[0]);
    while (env.script.running && !env.adc.finished()) begin
      bit [31:0] value;
      env.master.rd(32'(REG_ID), value);
      env.master.wr(32'(REG_IRQ_STATUS), 32'd0);
      env.master.rd(chan_addr(channels[0], PAGE_CFG), value);
      env.master.rd(chan_addr(channels[0], PAGE_DYN), value);
      env.master.wr(chan_addr(spare, PAGE_RATE), 32'h0123_4567);
      env.master.rd(chan_addr(spare, PAGE_TRACK), value);
      env.master.rd(chan_addr(channels[0], PAGE_TRACK), value);
      env.master.rd(chan_addr(channels[0], PAGE_TRACK) + 32'(4 * $urandom_range(1, TRACK_WORDS - 1)),
                    value);
      env.master.rd(code_word, value);
      env.master.wr(code_word, value);
      env.master.wr(chan_addr(spare, PAGE_CMD), CMD_ENABLE);
      env.master.wr(chan_addr(spare, PAGE_CMD), CMD_DISABLE);
      status(channels[$urandom_range(channels.size()-1)], value);
      acq_accesses();
      meas_accesses();
      try_commit(channels[next_commit]);
      next_commit = (next_commit + 1) % channels.size();
      repeat ($urandom_range(40)) #(CLK_PS);
    end
    while (env.script.running) #(CLK_PS);
    if (!env.script.ended) tb_error("host script stopped before END");
    expect_read(chan_addr(spare, PAGE_STATUS), {20'd0, 4'(CAUSE_CODE_LEN), 8'd0}, 32'h0000_0F03,
                "spare:");
    env.scoreboard.check_state(env.master);

    tb_note($sformatf(
            "%0d commits accepted, %0d refused after a stop, %0d acquisition accesses while busy",
            commits,
            commits_refused,
            acq_busy_accesses
            ));
    if (acq_busy_accesses == 0) tb_error("no acquisition access while a capture or search ran");

    foreach (env.master.over_bound[i]) if (i < 20) tb_error(env.master.over_bound[i]);
    for (int i = 0; i < NUM_WAIT_CLASSES; i++) begin
      string cls = wait_class(i);
      if (!env.master.accesses.exists(cls)) tb_error($sformatf("no %s access measured", cls));
      else if (env.master.bound[cls] < 0)
        tb_error($sformatf(
                 "%s: %0d wait states measured, no bound in the specification",
                 cls,
                 env.master.max_waits[cls]
                 ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Script lines after PLAY
  // ---------------------------------------------------------------------------
  // A commit of the test must not meet a shadow write or a commit of the
  // script, which would then get ERROR.
  function automatic void scan_script();
    bit playing;
    foreach (env.script.lines[n]) begin
      string tokens[$];
      bit [31:0] addr;
      int channel;
      split(env.script.lines[n], tokens);
      if (tokens.size() > 3 && tokens[0] == "ON") repeat (3) void'(tokens.pop_front());
      if (tokens.size() == 0) continue;
      if (tokens[0] == "PLAY") playing = 1'b1;
      if (!(tokens[0] inside {"W", "WE"}) || tokens.size() < 3) continue;
      addr = tokens[1].atohex();
      if (addr[17:0] == ACQ_BASE + 18'(ACQ_CMD)) script_acq = 1'b1;
      channel = wb_tb_script::page_channel(addr);
      if (!playing || channel < 0) continue;
      if ((addr[9:0] >= PAGE_SHADOW && addr[9:0] < PAGE_LOOP) || addr[9:0] == PAGE_COMMIT)
        script_shadow[channel] = 1'b1;
    end
  endfunction

  function automatic bit script_commits(int channel);
    if (env.script.replicate > 1) channel = channel % env.script.stride;
    return script_shadow.exists(channel);
  endfunction

  // ---------------------------------------------------------------------------
  // Acquisition registers
  // ---------------------------------------------------------------------------
  // Where the script runs no search, the test captures and searches with the
  // code and code rate of a channel of the case, so that the unit is busy
  // while the accesses below are measured.
  task automatic start_search(int channel);
    bit [31:0] word;
    bit [RATE_WORDS*32-1:0] rate_flat;
    rate_row_t rate;
    bit [31:0] head;
    bit error;
    for (int w = 0; w < CFG_WORDS; w++) begin
      env.master.rd(chan_addr(channel, PAGE_CFG) + 32'(4 * w), word);
      env.master.wr(32'(ACQ_BASE + ACQ_CODE) + 32'(4 * w), word);
    end
    for (int w = 0; w < RATE_WORDS; w++)
      env.master.rd(chan_addr(channel, PAGE_RATE) + 32'(4 * w), rate_flat[32*w+:32]);
    rate = rate_row_t'(rate_flat[RATE_ROW_W-1:0]);

    env.master.wr(32'(ACQ_BASE + ACQ_CODE_RATE), rate.code_rate);
    env.master.wr(32'(ACQ_BASE + ACQ_HYP_START), 32'd0);
    env.master.wr(32'(ACQ_BASE + ACQ_HYP_STEP), 32'd1);
    env.master.wr(32'(ACQ_BASE + ACQ_HYP_COUNT), 32'(SEARCH_HYPS));
    env.master.wr(32'(ACQ_BASE + ACQ_DOPP_START), 32'd0);
    env.master.wr(32'(ACQ_BASE + ACQ_DOPP_STEP), 32'h0001_0000);
    env.master.wr(32'(ACQ_BASE + ACQ_DOPP_COUNT), 32'(SEARCH_BINS));
    env.master.wr(32'(ACQ_BASE + ACQ_COH_LEN), 32'(SEARCH_COH_LEN));
    env.master.wr(32'(ACQ_BASE + ACQ_NONCOH), 32'(SEARCH_NONCOH));
    env.master.wr(32'(ACQ_BASE + ACQ_WINDOW), 32'd0);
    env.master.wr(32'(ACQ_BASE + ACQ_PERIOD), 32'(SEARCH_PERIOD));
    env.master.wr(32'(ACQ_BASE + ACQ_CTRL), 32'd1);
    env.master.rd(32'(REG_HEAD_L1), head);
    env.master.wr(32'(ACQ_BASE + ACQ_START_BLK), head + CAPTURE_LEAD);
    env.master.write(32'(ACQ_BASE + ACQ_CMD), ACQ_START, error);
    if (error) begin
      env.master.rd(32'(ACQ_BASE + ACQ_STATUS), word);
      tb_error($sformatf("START of the test's search got ERROR, ACQ_STATUS %08h", word));
    end
  endtask

  // The write goes to a read-only register, which answers OKAY and keeps its
  // value, so that a search of the script is left alone.
  task automatic acq_accesses();
    bit [31:0] value;
    env.master.rd(32'(ACQ_BASE + ACQ_STATUS), value);
    if (value[2:0] inside {ACQ_CAPTURING, ACQ_SEARCHING}) acq_busy_accesses++;
    env.master.rd(32'(ACQ_BASE + ACQ_PEAK_POWER_LO + 14'(4 * $urandom_range(10))), value);
    env.master.wr(32'(ACQ_BASE + ACQ_CYCLES), 32'hFFFF_FFFF);
  endtask

  // ---------------------------------------------------------------------------
  // Measurement registers
  // ---------------------------------------------------------------------------
  // MEAS_BLK is written with its own value, and only while no measurement is
  // armed and not done, when the write is accepted.
  task automatic meas_accesses();
    bit [31:0] value;
    bit [31:0] meas_status;
    env.master.rd(32'(MEAS_BASE) + 32'(MEAS_STATUS), meas_status);
    env.master.rd(32'(MEAS_BASE) + 32'(MEAS_BLK), value);
    if (!meas_status[0] || meas_status[1])
      env.master.wr(32'(MEAS_BASE) + 32'(MEAS_BLK), value);
  endtask

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  // A commit of the epoch group with a zero adjustment is accepted and applied
  // like any other, and leaves the records of the case unchanged.
  task automatic try_commit(int channel);
    bit [31:0] value;
    bit [RATE_WORDS*32-1:0] rate_flat;
    bit [SHADOW_WORDS*32-1:0] shadow_flat;
    rate_row_t rate;
    shadow_row_t shadow;
    bit [31:0] head;
    bit error;
    if (script_commits(channel)) return;
    status(channel, value);
    if (value[1:0] == OWN_INACTIVE || value[2] || value[3]) return;

    for (int w = 0; w < RATE_WORDS; w++)
      env.master.rd(chan_addr(channel, PAGE_RATE) + 32'(4 * w), rate_flat[32*w+:32]);
    rate = rate_row_t'(rate_flat[RATE_ROW_W-1:0]);
    env.master.rd(32'((rate.band == BAND_L5) ? REG_HEAD_L5 : REG_HEAD_L1), head);

    shadow               = '0;
    shadow.commit_target = head + COMMIT_LEAD;
    shadow_flat          = (SHADOW_WORDS * 32)'(shadow);
    for (int w = 0; w < SHADOW_WORDS; w++)
      env.master.wr(chan_addr(channel, PAGE_SHADOW) + 32'(4 * w), shadow_flat[32*w+:32]);

    env.master.write(chan_addr(channel, PAGE_COMMIT), 32'(1 << GRP_EPOCH_ADJ), error);
    if (!error) begin
      commits++;
      return;
    end

    // a DISABLE of the script may have come in between
    status(channel, value);
    if (value[1:0] == OWN_INACTIVE || value[2]) commits_refused++;
    else tb_error($sformatf("commit of channel %0d got ERROR, STATUS %08h", channel, value));
  endtask
endclass
