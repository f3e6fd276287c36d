// =============================================================================
// wb_tb_scoreboard.svh : records and final state against the model
// =============================================================================
class wb_tb_scoreboard;
  typedef struct {
    int         channel;
    string      field;
    bit [127:0] value;
  } state_line_t;

  wb_tb_record        expected      [$];
  wb_tb_record        received      [$];
  wb_tb_record        earlier       [$];
  state_line_t        state_lines   [$];
  bit                 state_checked;

  // per channel: records from this block on are not expected
  bit          [31:0] cut[int];
  // per channel: records past the cut are checked by the test, not here
  bit                 soft_cut[int];

  bit                 ignore;
  int                 only_channel       = -1;

  // ---------------------------------------------------------------------------
  // Expected file
  // ---------------------------------------------------------------------------
  function automatic bit load(string path);
    int fd;
    string line;
    string tokens[$];
    int number;
    bit optional;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open expected file %s", path));
      return 0;
    end
    while ($fgets(
        line, fd
    )) begin
      number++;
      split(line, tokens);
      if (tokens.size() == 0 || tokens[0][0] == "#") continue;
      if (tokens.size() > 1 && tokens[0] == "OPTIONAL" && tokens[1] inside {"T", "D"}) begin
        optional = 1'b1;
        void'(tokens.pop_front());
      end else begin
        optional = 1'b0;
      end
      if (tokens[0] == "T" || tokens[0] == "D") begin
        wb_tb_record record = new();
        int arms;
        int first;
        record.optional = optional;
        record.data     = tokens[0] == "D";
        record.channel  = tokens[1].atoi();
        record.seq      = 16'(tokens[2].atohex());
        record.blk      = tokens[3].atohex();
        record.offset   = 3'(tokens[4].atohex());
        // a data line may carry its arm count, which is always one
        arms            = record.data ? 1 : tokens[5].atoi();
        first           = (record.data && tokens.size() == 7) ? 5 : 6;
        if (tokens.size() != first + 2 * arms) begin
          tb_error($sformatf("%s:%0d: malformed record line", path, number));
          continue;
        end
        if (!record.data && arms != TRACK_ARMS)
          tb_error($sformatf("%s:%0d: %0d arms, build has %0d", path, number, arms, TRACK_ARMS));
        for (int i = 0; i < 2 * arms; i++) record.values.push_back(24'(tokens[first+i].atohex()));
        if (only_channel < 0 || record.channel == only_channel) expected.push_back(record);
      end else if (tokens[0] == "S" && tokens.size() == 4) begin
        state_line_t state;
        state.channel = tokens[1].atoi();
        state.field   = tokens[2];
        state.value   = hex128(tokens[3]);
        if (only_channel < 0 || state.channel == only_channel) state_lines.push_back(state);
      end else begin
        tb_error($sformatf("%s:%0d: unknown line '%s'", path, number, line));
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  // expected records of the channel copies that a test runs
  function automatic void replicate(int count, int stride);
    int size = expected.size();
    for (int copy = 1; copy < count; copy++)
    for (int i = 0; i < size; i++) begin
      wb_tb_record record = new();
      record.channel  = expected[i].channel + copy * stride;
      record.data     = expected[i].data;
      record.seq      = expected[i].seq;
      record.blk      = expected[i].blk;
      record.offset   = expected[i].offset;
      record.values   = expected[i].values;
      record.optional = expected[i].optional;
      expected.push_back(record);
    end
  endfunction

  function automatic void add(wb_tb_record record);
    received.push_back(record);
  endfunction

  // records of an aborted run are checked as far as they go, then set aside
  function automatic void restart();
    evaluate(0);
    foreach (received[i]) earlier.push_back(received[i]);
    received.delete();
    state_checked = 0;
  endfunction

  // The script tells whether an optional record was written, once it has
  // read the state that shows it.
  function automatic bit settle(int channel, bit data, bit [31:0] blk, bit kept);
    bit found;
    foreach (expected[i])
    if (expected[i].optional && expected[i].channel == channel && expected[i].data == data &&
        expected[i].blk == blk) begin
      expected[i].kept = kept;
      found = 1'b1;
    end
    return found;
  endfunction

  function automatic bit expects(int channel);
    foreach (expected[i]) if (expected[i].channel == channel) return 1;
    foreach (state_lines[i]) if (state_lines[i].channel == channel) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  function automatic void evaluate(bit final_check);
    string keys[$];
    bit seen[string];
    if (ignore) return;
    foreach (expected[i])
    if (!seen.exists(expected[i].key())) begin
      seen[expected[i].key()] = 1;
      keys.push_back(expected[i].key());
    end
    foreach (received[i])
    if (!seen.exists(received[i].key())) begin
      seen[received[i].key()] = 1;
      keys.push_back(received[i].key());
    end
    foreach (keys[k]) evaluate_stream(keys[k], final_check);
  endfunction

  function automatic void evaluate_stream(string key, bit final_check);
    wb_tb_record want[$];
    wb_tb_record got[$];
    int channel = -1;
    int reported;
    bit has_cut;
    bit unsettled;
    foreach (expected[i])
    if (expected[i].key() == key) begin
      channel = expected[i].channel;
      if (cut.exists(channel) && expected[i].blk >= cut[channel]) continue;
      if (expected[i].optional && expected[i].kept < 0) begin
        if (final_check)
          tb_error($sformatf("optional record never settled by the script: %s", expected[i].image()
                   ));
        unsettled = 1'b1;
        continue;
      end
      if (!expected[i].optional || expected[i].kept == 1) want.push_back(expected[i]);
    end
    foreach (received[i])
    if (received[i].key() == key) begin
      channel = received[i].channel;
      if (cut.exists(channel) && received[i].blk >= cut[channel]) begin
        if (!soft_cut.exists(channel))
          tb_error($sformatf(
                   "record after the channel stopped at block %08h: %s",
                   cut[channel],
                   received[i].image()
                   ));
      end else begin
        got.push_back(received[i]);
      end
    end
    // the order of the stream is known only once the script has settled it
    if (unsettled && !final_check) return;
    for (int i = 0; i < got.size() && i < want.size(); i++) begin
      if (!got[i].same(want[i]) && reported < 5) begin
        tb_error(
            $sformatf(
            "%s record %0d\n  expected %s\n  read     %s", key, i, want[i].image(), got[i].image()
            ));
        reported++;
      end
    end
    if (got.size() > want.size())
      tb_error($sformatf(
               "%s: %0d records read, %0d expected, first extra %s",
               key,
               got.size(),
               want.size(),
               got[want.size()].image()
               ));
    if (final_check && got.size() < want.size())
      tb_error($sformatf(
               "%s: %0d records read, %0d expected, first missing %s",
               key,
               got.size(),
               want.size(),
               want[got.size()].image()
               ));
  endfunction

  // ---------------------------------------------------------------------------
  // Final state of the dynamic row
  // ---------------------------------------------------------------------------
  task automatic check_state(wb_tb_ahb_master master);
    bit [DYN_WORDS*32-1:0] row[int];
    if (ignore || state_checked) return;
    state_checked = 1;
    foreach (state_lines[i]) begin
      int lsb;
      int width;
      bit [127:0] value;
      int channel = state_lines[i].channel;
      if (cut.exists(channel)) continue;
      if (!dyn_field(state_lines[i].field, lsb, width)) begin
        tb_error($sformatf("unknown state field %s", state_lines[i].field));
        continue;
      end
      if (!row.exists(channel)) read_dyn(master, channel, row[channel]);
      value = 128'((row[channel] >> lsb) & ((129'd1 << width) - 1));
      if (value != state_lines[i].value)
        tb_error($sformatf(
                 "channel %0d %s: expected %0h, read %0h",
                 channel,
                 state_lines[i].field,
                 state_lines[i].value,
                 value
                 ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  function automatic void write_records(string path);
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      tb_error($sformatf("cannot write %s", path));
      return;
    end
    for (int channel = 0; channel < MAX_CHANNELS; channel++)
    for (int data = 0; data < 2; data++)
    foreach (received[i])
    if (received[i].channel == channel && received[i].data == data)
      $fdisplay(fd, "%s", received[i].image());
    $fclose(fd);
  endfunction
endclass
