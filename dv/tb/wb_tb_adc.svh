// =============================================================================
// wb_tb_adc.svh : behavioral ADC playing a sample file
// =============================================================================
class wb_tb_adc;
  typedef enum {
    IDLE,
    ARMED,
    STARTING,
    PLAYING,
    FLUSH,
    STOPPED
  } state_e;

  virtual wb_tb_adc_if       vif;

  bit                  [3:0] lines           [$];
  state_e                    state                = IDLE;

  // adc_clk period in half periods of clk, so every adc_clk edge falls midway
  // between two clk edges and no edge of one clock meets an edge of the other
  int                        period_half          = 27;
  int                        start_latency        = 3;

  int                        rises_since_run;
  bit                        run_seen;
  int                        next_line;
  int                        lines_sampled;
  int                        flush_left;
  bit                        line_on_pins;
  int                        reset_rises;

  // The clock is held low around every CTRL write, so that no adc_clk edge
  // meets the update of RUN inside the design. The start latency then counts
  // synchronizer stages only, whatever the phase of the two clocks.
  bit                        hold;
  longint                    hold_until;

  // a test that times a write against an ADC reset keeps the clock running
  bit                        ignore_hold;

  // +adc_held_start keeps the clock stopped from power-on until start_clock
  bit                        held_at_start;

  function new(virtual wb_tb_adc_if vif);
    this.vif = vif;
    void'($value$plusargs("adc_halfclk=%d", period_half));
    void'($value$plusargs("adc_lat=%d", start_latency));
    held_at_start = $test$plusargs("adc_held_start");
    if (period_half < 2) period_half = 2;
  endfunction

  // ---------------------------------------------------------------------------
  // Sample file
  // ---------------------------------------------------------------------------
  function automatic bit load(string path);
    int fd;
    int code;
    bit [31:0] value;
    lines.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("cannot open sample file %s", path));
      return 0;
    end
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h\n", value);
      if (code != 1) break;
      lines.push_back(value[3:0]);
    end
    $fclose(fd);
    if (lines.size() == 0 || lines.size() % BLOCK_SAMPLES != 0) begin
      tb_error($sformatf("sample file %s has %0d lines", path, lines.size()));
      return 0;
    end
    return 1;
  endfunction

  function automatic void load_random(int blocks);
    lines.delete();
    for (int i = 0; i < blocks * BLOCK_SAMPLES; i++) lines.push_back(4'($urandom));
  endfunction

  function automatic int blocks();
    return lines.size() / BLOCK_SAMPLES;
  endfunction

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  function automatic void play();
    if (run_seen && rises_since_run >= start_latency - 1)
      tb_error("PLAY after the capture start edge of the last RUN write");
    next_line     = 0;
    lines_sampled = 0;
    flush_left    = 0;
    state         = run_seen ? STARTING : ARMED;
  endfunction

  function automatic void stop();
    state = IDLE;
  endfunction

  // After a stop, playback goes on from a line of the file, aligned to the
  // capture start of the next RUN.
  function automatic void resume(int line);
    next_line     = line;
    lines_sampled = line;
    flush_left    = 0;
    state         = ARMED;
  endfunction

  // called at the clk edge that completes a write raising CTRL.RUN
  function automatic void note_run();
    rises_since_run = 0;
    run_seen        = 1'b1;
    if (state == ARMED) state = STARTING;
  endfunction

  function automatic void note_core_reset();
    run_seen = 1'b0;
  endfunction

  function automatic bit finished();
    return state == STOPPED;
  endfunction

  task automatic wait_lines(int count);
    while (lines_sampled < count && state != STOPPED) #(CLK_PS);
  endtask

  // the reset stays asserted for the given rises once the clock runs
  function automatic void start_clock(int rises);
    reset_rises   = rises;
    held_at_start = 1'b0;
  endfunction

  // the clock task releases the reset at the falling edge after the last rise
  task automatic reset_pulse(int rises);
    @(negedge vif.adc_clk);
    reset_rises   = rises;
    vif.adc_rst_n = 1'b0;
    while (!vif.adc_rst_n) @(negedge vif.adc_clk);
  endtask

  // ---------------------------------------------------------------------------
  // Clock and pins
  // ---------------------------------------------------------------------------
  function automatic void on_rise();
    if (rises_since_run < 1_000_000) rises_since_run++;
    if (line_on_pins) lines_sampled++;
    if (reset_rises > 0) reset_rises--;
  endfunction

  function automatic void on_fall();
    bit [3:0] value = 4'($urandom);
    line_on_pins = 1'b0;
    if (state == STARTING && rises_since_run + 1 >= start_latency) state = PLAYING;
    case (state)
      PLAYING: begin
        value        = lines[next_line];
        line_on_pins = 1'b1;
        next_line++;
        if (next_line == lines.size()) begin
          state      = FLUSH;
          flush_left = BLOCK_SAMPLES;
        end
      end
      FLUSH: begin
        value = '0;
        flush_left--;
        if (flush_left == 0) state = STOPPED;
      end
      default: ;
    endcase
    vif.adc_l1 = value[1:0];
    vif.adc_l5 = value[3:2];
  endfunction

  task automatic main();
    int high = (period_half / 2) * 833;
    int low = (period_half - period_half / 2) * 833;
    vif.adc_clk   = 1'b0;
    vif.adc_rst_n = 1'b0;
    vif.adc_l1    = '0;
    vif.adc_l5    = '0;
    reset_rises   = 8;
    #416;
    while (held_at_start) #(CLK_PS);
    forever begin
      #(low);
      if (!ignore_hold && (hold || $time < hold_until)) continue;
      // A stopped clock stays low. The pins were set for the edge that is
      // skipped, which is harmless because nothing samples them.
      if (state == STOPPED) continue;
      vif.adc_clk = 1'b1;
      on_rise();
      #(high);
      vif.adc_clk = 1'b0;
      if (reset_rises == 0) vif.adc_rst_n = 1'b1;
      on_fall();
    end
  endtask
endclass
