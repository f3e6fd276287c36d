// =============================================================================
// wb_tb_collector.svh : interrupt-driven record reads
// =============================================================================
class wb_tb_collector;
  virtual wb_tb_ahb_if vif;
  wb_tb_ahb_master     master;
  wb_tb_scoreboard     scoreboard;

  bit                  enabled;
  bit                  busy;
  int                  serviced;

  // first-word rule: the first records of one channel are read in two parts
  // around the next dump
  int                  split_channel = -1;
  int                  split_left;
  int                  split_done;

  function new(virtual wb_tb_ahb_if vif, wb_tb_ahb_master master, wb_tb_scoreboard scoreboard);
    this.vif        = vif;
    this.master     = master;
    this.scoreboard = scoreboard;
  endfunction

  task automatic main();
    forever begin
      #(8 * CLK_PS);
      if (enabled && vif.rst_n && vif.irq_result === 1'b1) begin
        busy = 1'b1;
        service();
        busy = 1'b0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // One interrupt
  // ---------------------------------------------------------------------------
  task automatic service();
    bit [31:0] ready[4];
    master.wr(32'(REG_IRQ_STATUS), IRQ_RESULT);
    master.rd(32'(REG_TRACK_READY_LO), ready[0]);
    master.rd(32'(REG_TRACK_READY_HI), ready[1]);
    master.rd(32'(REG_DATA_READY_LO), ready[2]);
    master.rd(32'(REG_DATA_READY_HI), ready[3]);
    serviced++;
    for (int r = 0; r < 4; r++)
      for (int bit_index = 0; bit_index < 32; bit_index++)
        if (ready[r][bit_index]) begin
          int channel = bit_index + 32 * (r % 2);
          bit data = r >= 2;
          if (channel >= NUM_CHANNELS) tb_error($sformatf("ready bit of channel %0d", channel));
          else if (data && NUM_ARMS < MAX_ARMS) tb_error("data ready bit in a build without DP");
          else if (!data && channel == split_channel && split_left > 0) read_split(channel);
          else read_one(channel, data);
        end
  endtask

  task automatic clear_ready(int channel, bit data);
    bit [31:0] addr = data ? 32'(REG_DATA_READY_LO) : 32'(REG_TRACK_READY_LO);
    if (channel >= 32) addr += 4;
    master.wr(addr, 32'd1 << (channel % 32));
  endtask

  task automatic read_words(int channel, bit data, int first, int last, inout bit [31:0] words[$]);
    bit [31:0] base = chan_addr(channel, data ? PAGE_DATA : PAGE_TRACK);
    for (int w = first; w <= last; w++) begin
      bit [31:0] value;
      master.rd(base + 4 * w, value);
      words.push_back(value);
    end
  endtask

  function automatic wb_tb_record decode(int channel, bit data, bit [31:0] words[$]);
    wb_tb_record record = new();
    record.channel = channel;
    record.data    = data;
    record.seq     = words[0][15:0];
    record.offset  = words[0][18:16];
    record.blk     = words[1];
    if (words[0][31:19] != '0)
      tb_error($sformatf("channel %0d record word 0 = %08h has bits above 18 set", channel, words[0]
               ));
    record.cycle = master.cycle;
    for (int w = 2; w < words.size(); w++) begin
      if (words[w][31:24] != {8{words[w][23]}})
        tb_error($sformatf(
                 "channel %0d record word %0d = %08h is not sign extended", channel, w, words[w]));
      record.values.push_back(words[w][23:0]);
    end
    return record;
  endfunction

  task automatic read_one(int channel, bit data);
    bit [31:0] words[$];
    clear_ready(channel, data);
    read_words(channel, data, 0, (data ? DATA_WORDS : TRACK_WORDS) - 1, words);
    scoreboard.add(decode(channel, data, words));
  endtask

  // Word 0 is read, the next dump is let through, and the rest is read. The
  // first-word rule makes the rest belong to the record of word 0.
  task automatic read_split(int channel);
    bit [31:0] words[$];
    bit [31:0] ready;
    bit [31:0] addr = channel >= 32 ? 32'(REG_TRACK_READY_HI) : 32'(REG_TRACK_READY_LO);
    longint limit;
    wb_tb_record first;
    wb_tb_record second;
    clear_ready(channel, 1'b0);
    read_words(channel, 1'b0, 0, 0, words);
    limit = master.cycle + 4_000_000;
    do begin
      master.rd(addr, ready);
      if (master.cycle > limit) begin
        tb_error("first-word test: no further dump");
        split_left = 0;
        return;
      end
    end while (!ready[channel%32]);
    read_words(channel, 1'b0, 1, TRACK_WORDS - 1, words);
    first = decode(channel, 1'b0, words);
    scoreboard.add(first);
    words.delete();
    clear_ready(channel, 1'b0);
    read_words(channel, 1'b0, 0, TRACK_WORDS - 1, words);
    second = decode(channel, 1'b0, words);
    if (second.seq != first.seq + 16'd1)
      tb_error($sformatf("first-word test: record %04h followed by %04h", first.seq, second.seq));
    scoreboard.add(second);
    split_left--;
    split_done++;
  endtask
endclass
