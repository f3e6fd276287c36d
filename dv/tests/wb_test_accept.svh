// =============================================================================
// wb_test_accept.svh : real-time run with lag, load and lock at the end
// =============================================================================
class wb_test_accept extends wb_test_case;
  longint blocks_issued;
  longint play_cycles;
  longint play_issued;
  int     worst_lag;
  int     worst_channel = -1;
  bit     watching;

  typedef struct {
    int        channel;
    bit [31:0] block;
    real       freq_word;
    real       phase;
    real       phase_period;
    real       code;
    real       code_length;
    real       freq_bound;
    real       phase_bound;
    real       code_bound;
    real       phase_expected;
  } lock_t;

  lock_t locks[$];

  localparam real TWO32 = 4294967296.0;
  localparam real SAMPLE_HZ = 45.0e6;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int max_lag = -1;
    void'($value$plusargs("max_lag=%d", max_lag));
    if (!load_locks({env.case_dir, "/lock.txt"})) return;
    watching = 1'b1;
    fork
      watch();
    join_none
    super.run();
    watching = 1'b0;
    check_locks();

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

  // ---------------------------------------------------------------------------
  // Lock at the end: truth and bounds from the model's signal generator
  // ---------------------------------------------------------------------------
  function automatic bit load_locks(string path);
    int fd;
    string line;
    string tokens[$];
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open %s", path));
      return 0;
    end
    while ($fgets(
        line, fd
    )) begin
      lock_t lock;
      split(line, tokens);
      if (tokens.size() == 0 || tokens[0][0] == "#") continue;
      if (tokens[0] != "L" || tokens.size() != 12) begin
        tb_error($sformatf("%s: cannot parse '%s'", path, line));
        $fclose(fd);
        return 0;
      end
      lock.channel        = tokens[1].atoi();
      lock.block          = 32'(tokens[2].atoi());
      lock.freq_word      = tokens[3].atoreal();
      lock.phase          = tokens[4].atoreal();
      lock.phase_period   = tokens[5].atoreal();
      lock.code           = tokens[6].atoreal();
      lock.code_length    = tokens[7].atoreal();
      lock.freq_bound     = tokens[8].atoreal();
      lock.phase_bound    = tokens[9].atoreal();
      lock.code_bound     = tokens[10].atoreal();
      lock.phase_expected = tokens[11].atoreal();
      locks.push_back(lock);
    end
    $fclose(fd);
    if (locks.size() == 0) tb_error($sformatf("%s lists no channel", path));
    return locks.size() != 0;
  endfunction

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real wrapped(real value, real period);
    return value - period * $floor(value / period + 0.5);
  endfunction

  // The rows are read after the script has stopped every channel, so they
  // hold the state at the channel's final block. The phase bound applies to
  // the error less the expected error of the case.
  task automatic check_locks();
    real worst_freq;
    real worst_phase;
    real worst_deviation;
    real worst_code;
    int  failed;
    foreach (locks[i]) begin
      lock_t        lock = locks[i];
      bit    [31:0] block;
      bit    [31:0] phase_word;
      bit    [31:0] frac_word;
      bit    [31:0] chip_word;
      bit    [31:0] freq_word;
      real          freq_error;
      real          phase_error;
      real          phase_deviation;
      real          code_error;
      bit           in_bounds;
      string        text;
      env.master.rd(chan_addr(lock.channel, PAGE_DYN), block);
      env.master.rd(chan_addr(lock.channel, PAGE_DYN) + 4, phase_word);
      env.master.rd(chan_addr(lock.channel, PAGE_DYN) + 12, frac_word);
      env.master.rd(chan_addr(lock.channel, PAGE_DYN) + 16, chip_word);
      env.master.rd(chan_addr(lock.channel, PAGE_RATE), freq_word);
      if (block != lock.block) begin
        tb_error($sformatf(
                 "lock: channel %0d ended at block %0d, truth is for block %0d",
                 lock.channel,
                 block,
                 lock.block
                 ));
        failed++;
        continue;
      end
      freq_error = wrapped(real'(freq_word) - lock.freq_word, TWO32) * SAMPLE_HZ / TWO32;
      phase_error = wrapped(real'(phase_word) / TWO32 - lock.phase, lock.phase_period);
      phase_deviation = wrapped(phase_error - lock.phase_expected, lock.phase_period);
      code_error =
          wrapped(real'(chip_word[13:0]) + real'(frac_word) / TWO32 - lock.code, lock.code_length);
      if (magnitude(freq_error) > magnitude(worst_freq)) worst_freq = freq_error;
      if (magnitude(phase_error) > magnitude(worst_phase)) worst_phase = phase_error;
      if (magnitude(phase_deviation) > magnitude(worst_deviation))
        worst_deviation = phase_deviation;
      if (magnitude(code_error) > magnitude(worst_code)) worst_code = code_error;
      in_bounds = magnitude(freq_error) <= lock.freq_bound;
      in_bounds &= magnitude(phase_deviation) <= lock.phase_bound;
      in_bounds &= magnitude(code_error) <= lock.code_bound;
      text = $sformatf(
          "lock: channel %0d errors %.3f Hz, %.2f deg, %.5f chips",
          lock.channel,
          freq_error,
          360.0 * phase_error,
          code_error
      );
      text = $sformatf(
          "%s, phase expected %.2f deg, off by %.2f deg",
          text,
          360.0 * lock.phase_expected,
          360.0 * phase_deviation
      );
      text = $sformatf(
          "%s, bounds %.3f, %.2f, %.5f",
          text,
          lock.freq_bound,
          360.0 * lock.phase_bound,
          lock.code_bound
      );
      if (!in_bounds) begin
        failed++;
        tb_error(text);
      end else if (i < 8) begin
        tb_note(text);
      end
    end
    tb_note($sformatf(
            "lock: %0d channels checked, %0d out of bounds, worst %.3f Hz, %.2f deg, %.5f chips",
            locks.size(),
            failed,
            worst_freq,
            360.0 * worst_phase,
            worst_code
            ));
    tb_note($sformatf(
            "lock: worst phase off the expected error by %.2f deg", 360.0 * worst_deviation));
  endtask
endclass
