// =============================================================================
// wb_tb_script.svh : host script of a model case
// =============================================================================
class wb_tb_script;
  wb_tb_ahb_master master;
  wb_tb_adc        adc;
  wb_tb_scoreboard scoreboard;
  wb_tb_collector  collector;

  string           lines            [$];
  string           path;
  int              only_channel                   = -1;

  // channels whose remaining script lines are dropped
  bit              skip[int];
  // channels the script enabled
  bit              enabled[int];

  // head after DRAIN, or -1 when a test lets the head end anywhere
  longint          drain_head                     = -2;

  // a test may hold the script after DRAIN to look at the channels
  bit              hold_after_drain;
  bit              drained;

  // a test may take over once playback runs, at the first POLL after PLAY
  bit              stop_at_poll;
  bit              played;

  // idle cycles between the reads of a POLL
  int              poll_gap                       = 32;

  // global registers whose script lines a test leaves out
  bit              drop_address[bit      [17:0]];

  // every channel c of the case also runs as c + stride, c + 2 stride, ...
  int              replicate                      = 1;
  int              stride                         = 8;

  // cycle of the last MARK
  longint          mark;

  // outcome of each PICK by name, or -1 where the ON that held it was not taken
  int              picked[string];

  bit              abort;
  bit              running;
  bit              ended;
  int              pause;

  function new(wb_tb_ahb_master master, wb_tb_adc adc, wb_tb_scoreboard scoreboard,
               wb_tb_collector collector);
    this.master     = master;
    this.adc        = adc;
    this.scoreboard = scoreboard;
    this.collector  = collector;
  endfunction

  function automatic bit load(string path);
    int fd;
    string line;
    this.path = path;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open host script %s", path));
      return 0;
    end
    while ($fgets(line, fd)) lines.push_back(line);
    $fclose(fd);
    return 1;
  endfunction

  // channel page of an address, or -1
  static function automatic int page_channel(bit [31:0] addr);
    if (addr[17:0] >= 18'h1_0000 && addr[17:0] < 18'h2_0000) return int'(addr[15:10]);
    return -1;
  endfunction

  function automatic bit dropped(bit [31:0] addr);
    int channel = page_channel(addr);
    if (drop_address.exists(addr[17:0])) return 1;
    if (channel < 0) return 0;
    if (only_channel >= 0 && channel != only_channel) return 1;
    return skip.exists(channel);
  endfunction

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  task automatic run();
    running = 1'b1;
    ended   = 1'b0;
    abort   = 1'b0;
    played  = 1'b0;
    foreach (lines[n]) begin
      string tokens[$];
      bit go_on;
      while (pause > 0 && !abort) #(CLK_PS);
      if (abort) break;
      split(lines[n], tokens);
      if (tokens.size() == 0 || tokens[0][0] == "#") continue;
      if (tokens[0] == "ON" && !taken(tokens, n + 1)) continue;
      for (int copy = 0; copy < copies(tokens); copy++) begin
        if (copy > 0) tokens[1] = $sformatf("%0h", tokens[1].atohex() + stride * 32'h400);
        command(tokens, n + 1, go_on);
        if (!go_on) break;
      end
      if (!go_on) break;
    end
    running = 1'b0;
  endtask

  // An ON line runs its command when the named PICK took the given outcome,
  // and its tokens are cut down to that command.
  function automatic bit taken(ref string tokens[$], input int number);
    string name;
    int choice;
    if (tokens.size() < 4) begin
      tb_error($sformatf("%s: cannot parse script line", where(number)));
      return 0;
    end
    name   = tokens[1];
    choice = tokens[2].atoi();
    if (!picked.exists(name)) begin
      tb_error($sformatf("%s: ON %s before its PICK", where(number), name));
      return 0;
    end
    repeat (3) void'(tokens.pop_front());
    if (picked[name] == choice) return 1;
    if (tokens[0] == "PICK" && tokens.size() > 1) picked[tokens[1]] = -1;
    return 0;
  endfunction

  // channel page accesses are repeated on the copies of the channel
  function automatic int copies(string tokens[$]);
    if (replicate < 2 || tokens.size() < 2) return 1;
    if (!(tokens[0] inside {"W", "WE", "R", "RE", "RANY", "POLL"})) return 1;
    return page_channel(tokens[1].atohex()) >= 0 ? replicate : 1;
  endfunction

  function automatic string where(int number);
    return $sformatf("%s:%0d", path, number);
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  task automatic command(string tokens[$], int number, output bit go_on);
    string        name = tokens[0];
    bit    [31:0] addr;
    bit    [31:0] data;
    bit    [31:0] mask;
    bit    [31:0] value;
    bit           error;
    go_on = 1'b1;
    if (tokens.size() > 1) addr = tokens[1].atohex();
    if (tokens.size() > 2) data = tokens[2].atohex();
    if (tokens.size() > 3) mask = tokens[3].atohex();
    case (name)
      "W", "WE": begin
        if (tokens.size() != 3) begin
          bad(number, go_on);
          return;
        end
        if (dropped(addr)) return;
        // a channel leaves the enabled set before its DISABLE is issued, so a
        // test watching for halts never takes the stop for one
        if (page_channel(addr) >= 0 && addr[9:0] == PAGE_CMD && data == CMD_DISABLE)
          enabled.delete(page_channel(addr));
        // Software sets RUN only once capture is ready. A WE of RUN is sent as it
        // stands, because it tests the refusal.
        if (name == "W" && addr[17:0] == 18'(REG_CTRL) && (data & CTRL_RUN) != 0)
          wait_capture_ready(number);
        master.write(addr, data, error);
        if (error != (name == "WE"))
          tb_error($sformatf(
                   "%s: write %05h = %08h got %s", where(number), addr, data, response(error)));
        if (!error && page_channel(addr) >= 0 && addr[9:0] == PAGE_CMD) begin
          if (data == CMD_ENABLE) enabled[page_channel(addr)] = 1'b1;
        end
      end
      "R": begin
        if (tokens.size() != 4) begin
          bad(number, go_on);
          return;
        end
        if (dropped(addr)) return;
        master.read(addr, value, error);
        if (error || (value & mask) != data)
          tb_error($sformatf(
                   "%s: read %05h = %08h %s, expected %08h under mask %08h",
                   where(
                       number
                   ),
                   addr,
                   value,
                   response(
                       error
                   ),
                   data,
                   mask
                   ));
      end
      "RANY": begin
        bit matched;
        if (tokens.size() < 4) begin
          bad(number, go_on);
          return;
        end
        if (dropped(addr)) return;
        master.read(addr, value, error);
        for (int i = 3; i < tokens.size(); i++)
        if ((value & data) == (tokens[i].atohex() & data)) matched = 1'b1;
        if (error || !matched)
          tb_error($sformatf(
                   "%s: read %05h = %08h %s, none of the allowed values under mask %08h",
                   where(
                       number
                   ),
                   addr,
                   value,
                   response(
                       error
                   ),
                   data
                   ));
      end
      "RE": begin
        if (tokens.size() != 2) begin
          bad(number, go_on);
          return;
        end
        if (dropped(addr)) return;
        master.read(addr, value, error);
        if (!error) tb_error($sformatf("%s: read %05h got OKAY", where(number), addr));
      end
      "POLL": begin
        longint limit;
        int polls;
        if (stop_at_poll && played) begin
          go_on = 1'b0;
          return;
        end
        if (tokens.size() != 5) begin
          bad(number, go_on);
          return;
        end
        if (dropped(addr)) return;
        limit = master.cycle + tokens[4].atoi();
        do begin
          while (pause > 0 && !abort) #(CLK_PS);
          if (dropped(addr) || abort) break;
          if (polls++ > 0) #(poll_gap * CLK_PS);
          master.read(addr, value, error);
          if (error) tb_error($sformatf("%s: poll %05h got ERROR", where(number), addr));
          if (master.cycle > limit) begin
            tb_error($sformatf("%s: poll %05h timed out at %08h", where(number), addr, value));
            break;
          end
        end while ((value & mask) != data && !error && !abort);
      end
      "RANGE": begin
        if (tokens.size() != 4) begin
          bad(number, go_on);
          return;
        end
        if (dropped(addr)) return;
        master.read(addr, value, error);
        if (error || value < data || value > mask)
          tb_error($sformatf(
                   "%s: read %05h = %08h %s, expected %08h to %08h",
                   where(
                       number
                   ),
                   addr,
                   value,
                   response(
                       error
                   ),
                   data,
                   mask
                   ));
      end
      "PLAY": begin
        adc.play();
        played = 1'b1;
      end
      "WAIT_BLOCK": begin
        int count = tokens[1].atoi() * BLOCK_SAMPLES;
        while (adc.lines_sampled < count && !abort) begin
          if (adc.finished() || adc.state == wb_tb_adc::IDLE) begin
            tb_error($sformatf("%s: playback ended before block %s", where(number), tokens[1]));
            break;
          end
          #(CLK_PS);
        end
      end
      "POLL_GAP": begin
        if (tokens.size() != 2) begin
          bad(number, go_on);
          return;
        end
        poll_gap = tokens[1].atoi();
      end
      "MARK":  mark = master.cycle;
      "WITHIN": begin
        if (tokens.size() != 2) begin
          bad(number, go_on);
          return;
        end
        if (master.cycle - mark > longint'(tokens[1].atoi()))
          tb_error($sformatf(
                   "%s: %0d cycles since MARK, the case needs at most %s",
                   where(
                       number
                   ),
                   master.cycle - mark,
                   tokens[1]
                   ));
        else tb_note($sformatf("%s: %0d cycles since MARK", where(number), master.cycle - mark));
      end
      "WAIT_HEAD": begin
        if (tokens.size() != 3) begin
          bad(number, go_on);
          return;
        end
        wait_head(tokens[1].atoi(), tokens[2].atoi(), number);
      end
      "ENABLE_RETRY": begin
        if (tokens.size() != 3) begin
          bad(number, go_on);
          return;
        end
        enable_retry(tokens[1].atoi(), tokens[2].atoi(), number);
      end
      "WAIT_CLK": begin
        longint limit = master.cycle + tokens[1].atoi();
        while (master.cycle < limit && !abort) #(CLK_PS);
      end
      // The collector finishes a service in progress before it stops, so the
      // script's record reads never fall between two of its reads.
      "COLLECT": begin
        if (tokens.size() != 2 || !(tokens[1] inside {"0", "1"})) begin
          bad(number, go_on);
          return;
        end
        collector.enabled = tokens[1] == "1";
        while (!collector.enabled && collector.busy && !abort) #(CLK_PS);
      end
      "IRQ": begin
        logic level;
        if (tokens.size() != 3 || !(tokens[2] inside {"0", "1"})) begin
          bad(number, go_on);
          return;
        end
        case (tokens[1])
          "result": level = master.vif.irq_result;
          "meas":   level = master.vif.irq_meas;
          "acq":    level = master.vif.irq_acq;
          "error":  level = master.vif.irq_error;
          default: begin
            bad(number, go_on);
            return;
          end
        endcase
        if (level !== 1'(tokens[2].atoi()))
          tb_error($sformatf(
                   "%s: irq_%s is %b, expected %s", where(number), tokens[1], level, tokens[2]));
      end
      "RESET": begin
        wb_tb_txn reset = new(wb_tb_txn::CORE_RESET);
        bit collecting = collector.enabled;
        if (tokens.size() != 2) begin
          bad(number, go_on);
          return;
        end
        collector.enabled  = 1'b0;
        reset.reset_cycles = tokens[1].atoi();
        master.queue.push_back(reset);
        while (!reset.done) #(CLK_PS);
        collector.enabled = collecting;
      end
      // One of the outcomes that the specification allows, told by a word
      // read back. ON lines then check that outcome alone.
      "PICK": begin
        int choice = -1;
        if (tokens.size() < 6) begin
          bad(number, go_on);
          return;
        end
        addr = tokens[2].atohex();
        mask = tokens[3].atohex();
        master.read(addr, value, error);
        for (int i = 4; i < tokens.size() && choice < 0; i++)
        if ((value & mask) == (tokens[i].atohex() & mask)) choice = i - 4;
        picked[tokens[1]] = choice;
        if (error || choice < 0)
          tb_error($sformatf(
                   "%s: %s read %05h = %08h %s, none of the outcomes under mask %08h",
                   where(
                       number
                   ),
                   tokens[1],
                   addr,
                   value,
                   response(
                       error
                   ),
                   mask
                   ));
        else tb_note($sformatf("%s: %s took outcome %0d", where(number), tokens[1], choice));
      end
      "KEEP": begin
        if (tokens.size() != 5 || !(tokens[2] inside {"T", "D"}) ||
            !(tokens[4] inside {"0", "1"})) begin
          bad(number, go_on);
          return;
        end
        if (!scoreboard.settle(
                tokens[1].atoi(), tokens[2] == "D", tokens[3].atohex(), tokens[4] == "1"
            ))
          tb_error($sformatf("%s: no optional record to settle", where(number)));
      end
      "DRAIN": drain(tokens.size() > 1 ? tokens[1].atoi() : 1_000_000, number);
      "CHECK": begin
        scoreboard.evaluate(0);
        scoreboard.check_state(master);
      end
      "END": begin
        ended = 1'b1;
        go_on = 1'b0;
      end
      default: bad(number, go_on);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Head transition: back-to-back reads of HEAD_L1 until it reaches a block
  // ---------------------------------------------------------------------------
  // The reads must see the block before the wanted one, so that the next
  // access follows the head change by a few cycles only.
  task automatic wait_head(bit [31:0] block, int timeout, int number);
    longint limit = master.cycle + timeout;
    bit [31:0] head;
    bit [31:0] previous;
    bit seen_before;
    forever begin
      master.rd(32'(REG_HEAD_L1), head);
      if (head == block) break;
      if (head - block < 32'h8000_0000) begin
        tb_error($sformatf("%s: head %0d passed block %0d unseen", where(number), head, block));
        return;
      end
      if (master.cycle > limit) begin
        tb_error($sformatf("%s: head %0d short of block %0d", where(number), head, block));
        return;
      end
      seen_before = head == block - 1;
      previous = head;
    end
    if (!seen_before)
      tb_error($sformatf(
               "%s: head went from %0d to %0d without the read of block %0d",
               where(
                   number
               ),
               previous,
               head,
               block - 1
               ));
  endtask

  // ---------------------------------------------------------------------------
  // ENABLE of an inactive channel, repeated while it gets ERROR
  // ---------------------------------------------------------------------------
  // A refused ENABLE must leave the channel inactive with its cause, and the
  // refusal must end after a bounded number of attempts.
  task automatic enable_retry(int channel, int attempts, int number);
    bit [31:0] first_status;
    bit [31:0] status;
    bit error;
    master.rd(chan_addr(channel, PAGE_STATUS), first_status);
    for (int attempt = 1; attempt <= attempts; attempt++) begin
      master.write(chan_addr(channel, PAGE_CMD), CMD_ENABLE, error);
      if (!error) begin
        enabled[channel] = 1'b1;
        tb_note($sformatf(
                "%s: ENABLE of channel %0d taken at attempt %0d", where(number), channel, attempt));
        return;
      end
      master.rd(chan_addr(channel, PAGE_STATUS), status);
      if (status != first_status)
        tb_error($sformatf(
                 "%s: refused ENABLE changed STATUS of channel %0d from %08h to %08h",
                 where(
                     number
                 ),
                 channel,
                 first_status,
                 status
                 ));
    end
    tb_error($sformatf(
             "%s: ENABLE of channel %0d refused %0d times", where(number), channel, attempts));
  endtask

  task automatic wait_capture_ready(int number);
    bit ready;
    master.wait_capture_ready(10_000, ready);
    if (!ready) tb_error($sformatf("%s: CAPTURE_READY not set before RUN", where(number)));
  endtask

  function automatic void bad(int number, output bit go_on);
    tb_error($sformatf("%s: cannot parse script line", where(number)));
    go_on = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Drain: playback over, every active channel idle at the head
  // ---------------------------------------------------------------------------
  task automatic drain(int timeout, int number);
    longint limit = master.cycle + timeout;
    longint want = drain_head == -2 ? adc.blocks() : drain_head;
    bit [31:0] head;
    bit [31:0] head_l5;
    bit [31:0] active[2];
    bit [31:0] status;
    bit [31:0] position;
    bit done;
    string reason;
    while (!adc.finished() && !abort) begin
      if (master.cycle > limit) begin
        tb_error($sformatf("%s: DRAIN timed out before playback ended", where(number)));
        return;
      end
      #(CLK_PS);
    end
    while (!done && !abort) begin
      done = 1'b1;
      master.rd(32'(REG_HEAD_L1), head);
      if (NUM_BANDS > 1) begin
        master.rd(32'(REG_HEAD_L5), head_l5);
        if (head_l5 != head) tb_error($sformatf("HEAD_L1 %08h, HEAD_L5 %08h", head, head_l5));
      end
      if (want >= 0 && head != want) begin
        done   = 1'b0;
        reason = $sformatf("head %0d, expected %0d", head, want);
      end
      master.rd(32'(REG_ACTIVE_LO), active[0]);
      master.rd(32'(REG_ACTIVE_HI), active[1]);
      for (int channel = 0; channel < NUM_CHANNELS && done; channel++)
      if (active[channel/32][channel%32]) begin
        master.rd(chan_addr(channel, PAGE_STATUS), status);
        master.rd(chan_addr(channel, PAGE_DYN), position);
        if (status[1:0] != OWN_IDLE || position != head) begin
          done = 1'b0;
          reason = $sformatf("channel %0d status %08h at block %0d, head %0d", channel, status,
                             position, head);
        end
      end
      if (done && (collector.busy || master.vif.irq_result === 1'b1)) begin
        done   = 1'b0;
        reason = "records pending";
      end
      if (!done) begin
        if (master.cycle > limit) begin
          tb_error($sformatf("%s: DRAIN timed out: %s", where(number), reason));
          return;
        end
        repeat (200) #(CLK_PS);
      end
    end
    drained = 1'b1;
    while (hold_after_drain && !abort) #(CLK_PS);
  endtask
endclass
