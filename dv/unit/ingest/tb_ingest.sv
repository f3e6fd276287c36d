// =============================================================================
// tb_ingest.sv : sample ingest unit testbench
// =============================================================================
`timescale 1ps / 1ps

module tb_ingest;
  import wb_pkg::*;

  localparam int NUM_BANDS = 2;
  localparam int CORE_HALF_PS = 833;
  localparam int ADC_HALF_PS = 11111;
  localparam int MAX_ADC_CYCLES = 48000;
  localparam int MAX_CORE_CYCLES = 700000;
  localparam int READ_WINDOW = 508;
  localparam int START_LATENCY_MAX = 24;
  localparam int SEARCH_LIMIT = 2000;
  localparam int STOPPED_CORE_CYCLES = 400;
  localparam int POWERUP_BLOCKS = 40;

  // drop to overflow status bits, in adc_clk cycles, from the interface
  // specification
  localparam int OVERFLOW_REPORT_BOUND = 14;

  // ---------------------------------------------------------------------------
  // Clocks, resets and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic adc_clk = 1'b0;
  logic rst_n;
  logic adc_rst_n;
  logic [SAMPLE_W-1:0] adc_l1;
  logic [SAMPLE_W-1:0] adc_l5;

  wb_csr_if #(.NUM_BANDS(NUM_BANDS)) csr ();
  wb_ring_rd_if #(.NUM_BANDS(NUM_BANDS)) ring ();
  wb_snap_if #(.NUM_BANDS(NUM_BANDS)) snap ();

  wb_ingest #(
      .NUM_BANDS(NUM_BANDS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_clk  (adc_clk),
      .adc_rst_n(adc_rst_n),
      .adc_l1   (adc_l1),
      .adc_l5   (adc_l5),
      .csr      (csr.ingest),
      .ring     (ring.ingest),
      .snap     (snap.ingest)
  );

  logic clk_held = 1'b0;

  // a held core clock stays low
  always #(CORE_HALF_PS) if (clk || !clk_held) clk = !clk;

  // the overflow timing changes the half period between runs of the clock
  int adc_half_ps = ADC_HALF_PS;

  // adc_clk is stopped low from power-on until the first power-up round
  // starts it
  bit adc_held = 1'b1;

  initial begin
    #(7001);
    forever #(adc_half_ps) if (adc_clk || !adc_held) adc_clk = !adc_clk;
  end

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------
  typedef sample_t [NUM_BANDS-1:0][BLOCK_SAMPLES-1:0] block_t;

  logic     [SAMPLE_W-1:0] history          [NUM_BANDS] [MAX_ADC_CYCLES];
  int                      adc_cycle;
  int                      core_cycle;

  adc_fmt_e                fmt_now;
  int                      expect_blk;
  bit                      have_start;
  int                      next_start;
  int                      resync_lo;
  int                      resync_max;
  int                      last_end;
  block_t                  ring_expect      [int];
  bit                      captured;

  int                      blocks_checked;
  int                      blocks_per_fmt   [        3];
  int                      restarts;
  int                      reads_checked;
  int                      reset_reads;
  int                      gaps_expected;
  int                      gaps_seen        [NUM_BANDS];
  int                      overflow_seen;
  int                      overflow_allowed;
  int                      holds;

  int                      err_index;
  int                      err_data;
  int                      err_latency;
  int                      err_loss;
  int                      err_ring;
  int                      err_reset_port;
  int                      err_gap;
  int                      err_overflow;
  int                      err_head;
  int                      err_held;
  int                      err_report;
  int                      err_discard;
  int                      discards_owed;
  int                      err_powerup;
  int                      powerups;
  bit                      powerup_states   [        4];

  bit                      check_paused;
  bit                      discard_window;
  bit                      edge_reset;
  bit                      read_now;
  bit                      read_pending;
  band_e                   read_band;
  int                      read_blk;

  // ---------------------------------------------------------------------------
  // ADC samples
  // ---------------------------------------------------------------------------
  always @(posedge adc_clk) begin
    history[0][adc_cycle] = adc_l1;
    history[1][adc_cycle] = adc_l5;
    adc_cycle++;
  end

  always @(negedge adc_clk) begin
    adc_l1 <= SAMPLE_W'($urandom);
    adc_l5 <= SAMPLE_W'($urandom);
  end

  always @(posedge clk) begin
    core_cycle++;
    if (core_cycle > MAX_CORE_CYCLES || adc_cycle > MAX_ADC_CYCLES - 16) begin
      $display("FAIL ingest_watchdog (core cycle %0d, adc cycle %0d)", core_cycle, adc_cycle);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Expected conversion, written from the level table
  // ---------------------------------------------------------------------------
  function automatic int adc_level(adc_fmt_e fmt, logic [1:0] code);
    int sign_mag  [4] = '{1, 3, -1, -3};
    int offset_bin[4] = '{-3, -1, 1, 3};
    int twos_comp [4] = '{1, 3, -3, -1};
    case (fmt)
      FMT_OFFSET_BIN: return offset_bin[code];
      FMT_TWOS_COMP:  return twos_comp[code];
      default:        return sign_mag[code];
    endcase
  endfunction

  function automatic block_t expected_block(int start, adc_fmt_e fmt);
    block_t block;
    int level;
    for (int band = 0; band < NUM_BANDS; band++) begin
      for (int i = 0; i < BLOCK_SAMPLES; i++) begin
        level = adc_level(fmt, history[band][start+i]);
        block[band][i].neg = (level < 0);
        block[band][i].mag3 = (level == 3) || (level == -3);
      end
    end
    return block;
  endfunction

  task automatic restart_model(int lo, int max_latency);
    have_start = 1'b0;
    resync_lo  = lo;
    resync_max = max_latency;
  endtask

  // ---------------------------------------------------------------------------
  // Snapshot stream against the model
  // ---------------------------------------------------------------------------
  task automatic check_block(int blk, block_t data);
    block_t expect_data;
    bit     found;

    if (blk != expect_blk) begin
      err_index++;
      $display("ERROR block index %0d, expected %0d", blk, expect_blk);
    end
    expect_blk = blk + 1;

    if (!have_start) begin
      found = 1'b0;
      for (int start = resync_lo; start <= adc_cycle - BLOCK_SAMPLES; start++) begin
        if (start - resync_lo > SEARCH_LIMIT) break;
        if (expected_block(start, fmt_now) == data) begin
          found      = 1'b1;
          next_start = start;
          break;
        end
      end
      if (!found) begin
        err_data++;
        $display("ERROR block %0d matches no samples since ADC cycle %0d", blk, resync_lo);
        next_start = adc_cycle - BLOCK_SAMPLES;
      end else if (next_start - resync_lo > resync_max) begin
        err_latency++;
        $display("ERROR block %0d starts %0d ADC cycles after restart", blk,
                 next_start - resync_lo);
      end
      have_start = 1'b1;
      restarts++;
    end

    expect_data = expected_block(next_start, fmt_now);
    if (expect_data != data) begin
      err_data++;
      $display("ERROR block %0d data %h, expected %h (start %0d)", blk, data, expect_data,
               next_start);
    end
    ring_expect[blk] = expect_data;
    last_end = next_start + BLOCK_SAMPLES - 1;
    next_start += BLOCK_SAMPLES;
    blocks_checked++;
    blocks_per_fmt[fmt_now]++;
    captured = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Core-side monitor and ring reader
  // ---------------------------------------------------------------------------
  // Reset as the DUT saw it at the last rising edge, because the stimulus
  // changes on falling edges.
  always @(posedge clk) edge_reset = !rst_n;

  always @(negedge clk) begin
    // read issued last cycle
    if (read_pending) begin
      if (edge_reset) begin
        if (ring.rd_data != '0) begin
          err_reset_port++;
          $display("ERROR ring read during reset returned %h", ring.rd_data);
        end
        reset_reads++;
      end else if (ring_expect.exists(read_blk)) begin
        if (ring.rd_data != ring_expect[read_blk][read_band]) begin
          err_ring++;
          $display("ERROR ring band %0d block %0d read %h, expected %h", read_band, read_blk,
                   ring.rd_data, ring_expect[read_blk][read_band]);
        end
        reads_checked++;
      end
    end

    if (edge_reset) begin
      if (snap.valid || (csr.ev_gap != '0) || (csr.ev_overflow != '0)) begin
        err_reset_port++;
        $display("ERROR output active during core reset");
      end
    end else begin
      if (snap.valid && check_paused) begin
        expect_blk = int'(snap.blk) + 1;
        captured   = 1'b1;
      end else if (snap.valid) begin
        check_block(int'(snap.blk), snap.data);
      end
      for (int band = 0; band < NUM_BANDS; band++) begin
        if (ring.head[band] != BLK_IDX_W'(expect_blk)) begin
          err_head++;
          $display("ERROR head[%0d] %0d, model %0d", band, ring.head[band], expect_blk);
        end
        if (csr.head[band] != ring.head[band]) err_head++;
        if (csr.ev_gap[band]) gaps_seen[band]++;
      end
      if (csr.ev_overflow != '0) begin
        overflow_seen++;
        if (discard_window) begin
          err_discard++;
          $display("ERROR overflow event after a core reset that discarded the drops");
        end else if (!overflow_allowed) begin
          err_overflow++;
          $display("ERROR overflow event without a stalled pop");
        end
        if (overflow_allowed && have_start) restart_model(next_start, 400);
      end
    end

    // next read
    read_pending = 1'b0;
    ring.rd_en <= 1'b0;
    if (read_now || ($urandom_range(0, 1) == 1)) begin
      int depth;
      read_now  = 1'b0;
      depth     = (expect_blk < READ_WINDOW) ? expect_blk : READ_WINDOW;
      read_band = band_e'($urandom_range(0, NUM_BANDS - 1));
      if (edge_reset) begin
        read_blk     = $urandom_range(0, 511);
        read_pending = 1'b1;
      end else if (depth > 0) begin
        read_blk     = expect_blk - 1 - $urandom_range(0, depth - 1);
        read_pending = 1'b1;
      end
      if (read_pending) begin
        ring.rd_en   <= 1'b1;
        ring.rd_band <= read_band;
        ring.rd_addr <= RING_ADDR_W'(read_blk);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence helpers
  // ---------------------------------------------------------------------------
  task automatic wait_core(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_adc(int cycles);
    repeat (cycles) @(negedge adc_clk);
  endtask

  task automatic wait_blocks(int blocks);
    int target;
    target = blocks_checked + blocks;
    while (blocks_checked < target) @(negedge clk);
  endtask

  task automatic start_run();
    @(negedge clk);
    csr.run <= 1'b1;
    restart_model(adc_cycle, START_LATENCY_MAX);
  endtask

  task automatic stop_run();
    int stop_cycle;
    @(negedge clk);
    csr.run <= 1'b0;
    stop_cycle = adc_cycle;
    wait_adc(40);
    if (last_end < stop_cycle - 1 || last_end > stop_cycle + 12) begin
      err_loss++;
      $display("ERROR last block ends at %0d, run fell at %0d", last_end, stop_cycle);
    end
  endtask

  task automatic adc_reset(int cycles);
    int reset_cycle;
    @(negedge adc_clk);
    adc_rst_n   = 1'b0;
    reset_cycle = adc_cycle;
    if (captured && csr.run && rst_n) gaps_expected++;
    wait_adc(cycles);
    adc_rst_n = 1'b1;
    @(negedge clk);
    read_now = 1'b1;
    if (last_end < reset_cycle - 10) begin
      err_loss++;
      $display("ERROR last block before ADC reset ends at %0d, reset at %0d", last_end,
               reset_cycle);
    end
    restart_model(adc_cycle, START_LATENCY_MAX);
  endtask

  task automatic core_reset(int cycles, bit restart);
    @(negedge clk);
    rst_n   <= 1'b0;
    csr.run <= 1'b0;
    wait_core(cycles);
    rst_n <= 1'b1;
    read_now   = 1'b1;
    expect_blk = 0;
    captured   = 1'b0;
    ring_expect.delete();
    have_start = 1'b0;
    if (restart) begin
      // run is set in the first cycle after the reset ends
      csr.run <= 1'b1;
      restart_model(adc_cycle, START_LATENCY_MAX);
    end
  endtask

  // The ADC keeps writing while the core clock is held, so the FIFO fills and
  // words are dropped. Every hold must raise an overflow event.
  task automatic hold_core(int blocks);
    int events_before;
    events_before = overflow_seen;
    overflow_allowed = 1;
    @(negedge clk);
    clk_held = 1'b1;
    wait_adc(BLOCK_SAMPLES * blocks);
    clk_held = 1'b0;
    wait_core(200);
    overflow_allowed = 0;
    holds++;
    $display("core clock held for %0d blocks, %0d overflow events", blocks,
             overflow_seen - events_before);
    if (overflow_seen == events_before) begin
      err_held++;
      $display("ERROR no overflow event after the core clock was held for %0d blocks", blocks);
    end
  endtask

  // A core reset with a drop owed, either as a request not yet seen by the
  // core or as drops held behind a hold of the core clock. The reset clears
  // BAND_STATUS and discards the drop, so no event may follow until the next
  // drop. RUN is set again only once CAPTURE_READY is set, as the host allows,
  // so no word is dropped in the window.
  task automatic overflow_core_reset(bit hold);
    int give_up;
    check_paused     = 1'b1;
    overflow_allowed = 1;
    if (hold) begin
      @(negedge clk);
      clk_held = 1'b1;
      wait_adc(BLOCK_SAMPLES * 11);
    end else begin
      force u_dut.pop = 1'b0;
      give_up = adc_cycle + BLOCK_SAMPLES * 20;
      do @(negedge clk); while (!u_dut.u_capture.overflow_req && adc_cycle < give_up);
    end

    // the owed drop is taken from the capture side
    if (u_dut.u_capture.overflow_req || u_dut.u_capture.overflow_held) discards_owed++;
    rst_n   <= 1'b0;
    csr.run <= 1'b0;
    discard_window   = 1'b1;
    overflow_allowed = 0;
    clk_held         = 1'b0;
    release u_dut.pop;
    wait_core(2);

    rst_n <= 1'b1;
    read_now   = 1'b1;
    expect_blk = 0;
    captured   = 1'b0;
    ring_expect.delete();
    have_start   = 1'b0;
    check_paused = 1'b0;
    wait (csr.capture_ready);
    start_run();
    wait_blocks(100);
    discard_window = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Drop to overflow status
  // ---------------------------------------------------------------------------
  // Every drop is tagged with the request that carries it, and requests and
  // events pair off in order. The wait runs from the drop, or from the first
  // clk edge after a hold of the core clock, to the clk edge at which the
  // event sets the status bits. The drop and the request are taken from the
  // capture side, because the pins do not show them.
  bit     measure_on;
  longint drops_waiting  [$];
  longint drops_sent     [$];
  int     drops_request  [$];
  int     requests_sent;
  int     events_seen;
  int     drops_measured;
  int     drops_held;
  int     resets_owing;
  real    wait_max_ratio;
  real    wait_max;
  longint last_clk_edge;

  always @(posedge adc_clk) begin
    if (measure_on) begin
      if (u_dut.u_capture.overflow) begin
        drops_waiting.push_back($time);
        if (!u_dut.u_capture.overflow_send) drops_held++;
      end
      if (u_dut.u_capture.overflow_send) begin
        requests_sent++;
        foreach (drops_waiting[i]) begin
          drops_sent.push_back(drops_waiting[i]);
          drops_request.push_back(requests_sent);
        end
        drops_waiting.delete();
      end
    end
  end

  always @(posedge clk) begin
    real wait_cycles;
    if (measure_on) begin
      // the first edge after a hold restarts the count of drops made during it
      if ($time - last_clk_edge > 3 * CORE_HALF_PS) begin
        foreach (drops_waiting[i]) if (drops_waiting[i] < $time) drops_waiting[i] = $time;
        foreach (drops_sent[i]) if (drops_sent[i] < $time) drops_sent[i] = $time;
      end
      if (rst_n && csr.ev_overflow[0]) begin
        events_seen++;
        while (drops_sent.size() > 0 && drops_request[0] <= events_seen) begin
          if (drops_request[0] < events_seen) begin
            err_report++;
            $display("ERROR overflow request %0d raised no event", drops_request[0]);
          end
          wait_cycles = real'($time - drops_sent[0]) / real'(2 * adc_half_ps);
          if (wait_cycles > wait_max_ratio) wait_max_ratio = wait_cycles;
          drops_measured++;
          void'(drops_sent.pop_front());
          void'(drops_request.pop_front());
        end
      end
    end
    last_clk_edge = $time;
  end

  // Isolated drops with the pop stalled, then drops piled up behind a hold of
  // the core clock, optionally followed by an ADC reset while a drop is still
  // owed. Block data are not checked here, and the model picks up the stream
  // again afterwards.
  task automatic overflow_timing(int half_ps, bit reset_after_hold);
    int    drops_before;
    string note;
    adc_half_ps = half_ps;
    wait_adc(4);
    check_paused     = 1'b1;
    overflow_allowed = 1;
    requests_sent    = 0;
    events_seen      = 0;
    wait_max_ratio   = 0.0;
    drops_before     = drops_measured;
    measure_on       = 1'b1;

    force u_dut.pop = 1'b0;
    wait_adc(8 * 20);
    release u_dut.pop;
    wait_adc(40);

    @(negedge clk);
    clk_held = 1'b1;
    wait_adc(8 * 11);
    clk_held = 1'b0;
    if (reset_after_hold) begin
      @(negedge adc_clk);
      if (drops_waiting.size() != 0 || drops_sent.size() != 0) resets_owing++;
      adc_rst_n = 1'b0;
      if (captured && csr.run && rst_n) gaps_expected++;
      wait_adc(2);
      adc_rst_n = 1'b1;
    end
    wait_adc(60);

    measure_on = 1'b0;
    if (drops_waiting.size() != 0 || drops_sent.size() != 0) begin
      err_report++;
      $display("ERROR %0d dropped words never reported", drops_waiting.size() + drops_sent.size());
      drops_waiting.delete();
      drops_sent.delete();
      drops_request.delete();
    end
    if (wait_max_ratio > wait_max) wait_max = wait_max_ratio;
    if (wait_max_ratio > real'(OVERFLOW_REPORT_BOUND)) begin
      err_report++;
      $display("ERROR overflow reported %0.2f adc_clk cycles after the drop, bound %0d",
               wait_max_ratio, OVERFLOW_REPORT_BOUND);
    end
    if (reset_after_hold) note = ", ADC reset after the hold";
    $display(
        "overflow report at clock ratio %0.2f: longest wait %0.2f adc_clk cycles over %0d drops%s",
        real'(half_ps) / real'(CORE_HALF_PS), wait_max_ratio, drops_measured - drops_before, note);

    overflow_allowed = 0;
    check_paused     = 1'b0;
    restart_model(adc_cycle - 64, 400);
    wait_blocks(30);
  endtask

  // ---------------------------------------------------------------------------
  // Power-up with adc_clk stopped
  // ---------------------------------------------------------------------------
  // Both resets are asserted and adc_clk is stopped, so the write-side flops
  // of the handshake keep whatever state they hold. The first round takes the
  // state drawn at power-on, and the later rounds load each state of the
  // acknowledge and down flops in turn. While adc_clk is stopped after the
  // core reset, the read side must stay down. Once the clock runs with
  // adc_rst_n low for four edges and RUN is set, block 0 must be the first
  // block captured.
  task automatic powerup_stopped(int state);
    int errors_before;
    int blocks_before;
    int give_up;
    logic ack_state;
    logic down_state;
    string note;

    @(negedge clk);
    csr.run <= 1'b0;
    rst_n   <= 1'b0;
    adc_held = 1'b1;
    wait (!adc_clk);
    adc_rst_n = 1'b0;
    if (state >= 0) begin
      force u_dut.u_rst_sync.clear_ack = state[1];
      force u_dut.u_rst_sync.wr_down = state[0];
      #1;
      release u_dut.u_rst_sync.clear_ack;
      release u_dut.u_rst_sync.wr_down;
    end
    ack_state  = u_dut.u_rst_sync.clear_ack;
    down_state = u_dut.u_rst_sync.wr_down;
    if (!$isunknown({ack_state, down_state})) powerup_states[{ack_state, down_state}] = 1'b1;
    wait_core(16);

    rst_n <= 1'b1;
    read_now   = 1'b1;
    expect_blk = 0;
    captured   = 1'b0;
    ring_expect.delete();
    have_start = 1'b0;
    repeat (STOPPED_CORE_CYCLES) begin
      @(negedge clk);
      if (!rst_n || edge_reset) continue;
      if (u_dut.rd_live !== 1'b0 || csr.capture_ready !== 1'b0 || snap.valid !== 1'b0 ||
          csr.head[0] != '0 || csr.head[NUM_BANDS-1] != '0) begin
        err_powerup++;
        $display(
            "ERROR adc_clk stopped, clear_ack %b wr_down %b: rd_live %b CAPTURE_READY %b head %0d",
            ack_state, down_state, u_dut.rd_live, csr.capture_ready, csr.head[0]);
        break;
      end
    end

    adc_held = 1'b0;
    wait_adc(4);
    adc_rst_n = 1'b1;
    give_up   = core_cycle + 400 * (adc_half_ps / CORE_HALF_PS + 1);
    while (!csr.capture_ready && core_cycle < give_up) @(negedge clk);
    if (!csr.capture_ready || csr.head[0] != '0) begin
      err_powerup++;
      $display("ERROR after adc_clk starts: CAPTURE_READY %b, head %0d", csr.capture_ready,
               csr.head[0]);
    end

    errors_before = err_index + err_data + err_latency + err_head;
    blocks_before = blocks_checked;
    start_run();
    wait_blocks(POWERUP_BLOCKS);
    stop_run();
    if (err_index + err_data + err_latency + err_head != errors_before ||
        blocks_checked - blocks_before < POWERUP_BLOCKS) begin
      err_powerup++;
      $display("ERROR the run after power-up did not start at block 0 with the sampled data");
    end
    powerups++;
    if (state < 0) note = " as drawn";
    $display("power-up with adc_clk stopped, clear_ack %b wr_down %b%s", ack_state, down_state,
             note);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ingest seed %0d", seed);

    rst_n            = 1'b0;
    adc_rst_n        = 1'b0;
    csr.run          = 1'b0;
    fmt_now          = FMT_SIGN_MAG;
    csr.fmt          = {NUM_BANDS{FMT_SIGN_MAG}};
    ring.rd_en       = 1'b0;
    ring.rd_band     = BAND_L1;
    ring.rd_addr     = '0;
    overflow_allowed = 0;

    // power-up rounds, then both resets again for the sequence below
    powerup_stopped(-1);
    for (int state = 0; state < 4; state++) powerup_stopped(state);
    @(negedge adc_clk);
    rst_n     = 1'b0;
    adc_rst_n = 1'b0;
    wait_core(2);
    expect_blk = 0;
    captured   = 1'b0;
    ring_expect.delete();
    have_start = 1'b0;
    wait_adc(4);
    if ($urandom_range(0, 1) == 1) begin
      adc_rst_n = 1'b1;
      wait_core(30);
      rst_n = 1'b1;
    end else begin
      rst_n = 1'b1;
      wait_adc(3);
      adc_rst_n = 1'b1;
    end
    wait_adc(20);

    // sign-magnitude, ADC resets of several lengths in mid-traffic
    start_run();
    wait_blocks(600);
    adc_reset(1);
    wait_blocks(100);
    adc_reset(2 + $urandom_range(0, 6));
    wait_blocks(100);
    adc_reset(30);
    wait_blocks(100);

    // core resets in mid-traffic, run set in the first cycle after each
    core_reset(1, 1'b1);
    wait_blocks(100);
    core_reset(3 + $urandom_range(0, 20), 1'b1);
    wait_blocks(600);
    stop_run();

    // offset binary, with a core reset that overlaps an ADC reset
    fmt_now = FMT_OFFSET_BIN;
    csr.fmt = {NUM_BANDS{FMT_OFFSET_BIN}};
    start_run();
    wait_blocks(300);
    fork
      core_reset(300, 1'b1);
      begin
        wait_adc(2);
        adc_reset(3);
      end
    join
    wait_blocks(300);
    stop_run();

    // two's complement, stop and start on close boundaries
    fmt_now = FMT_TWOS_COMP;
    csr.fmt = {NUM_BANDS{FMT_TWOS_COMP}};
    start_run();
    wait_blocks(300);
    stop_run();
    start_run();
    wait_blocks(100);

    // stalled pop, the only way to fill the FIFO
    overflow_allowed = 1;
    force u_dut.pop = 1'b0;
    wait_adc(8 * 14);
    release u_dut.pop;
    wait_blocks(100);
    overflow_allowed = 0;

    // core clock held, for lengths one block apart so that both odd and even
    // numbers of blocks are dropped
    for (int blocks = 12; blocks <= 15; blocks++) begin
      hold_core(blocks);
      wait_blocks(100);
    end

    // drops owed at a core reset
    overflow_core_reset(1'b0);
    overflow_core_reset(1'b1);

    // drop to status wait over the clock ratios that the specification allows
    overflow_timing(1666, 1'b1);
    overflow_timing(1667, 1'b0);
    overflow_timing(1750, 1'b1);
    overflow_timing(2083, 1'b0);
    overflow_timing(2500, 1'b1);
    overflow_timing(3331, 1'b0);
    overflow_timing(5831, 1'b1);
    overflow_timing(ADC_HALF_PS, 1'b0);
    adc_half_ps = ADC_HALF_PS;
    stop_run();

    // ---------------------------------------------------------------------------
    // Verdicts
    // ---------------------------------------------------------------------------
    wait_core(10);
    for (int band = 0; band < NUM_BANDS; band++) begin
      if (gaps_seen[band] != gaps_expected) begin
        err_gap++;
        $display("ERROR band %0d gap events %0d, expected %0d", band, gaps_seen[band],
                 gaps_expected);
      end
    end

    report("ingest_formats",
           err_data == 0 && blocks_per_fmt[0] > 500 &&
           blocks_per_fmt[1] > 500 && blocks_per_fmt[2] > 400);
    report("ingest_block_contiguity",
           err_index == 0 && err_head == 0 && err_loss == 0 && blocks_checked > 2000);
    report("ingest_restart_latency", err_latency == 0 && restarts >= 9);
    report("ingest_adc_reset_gap", err_gap == 0 && gaps_expected >= 3);
    report("ingest_core_reset_ports", err_reset_port == 0 && reset_reads > 5);
    report("ingest_ring_readback", err_ring == 0 && reads_checked > 1000);
    report("ingest_overflow_stalled_pop", err_overflow == 0 && overflow_seen > 0);
    report("ingest_overflow_core_held", err_overflow == 0 && err_held == 0 && holds == 4);
    report("ingest_overflow_report_wait",
           err_report == 0 && drops_measured > 100 && drops_held > 8 && wait_max > 0.0);
    report("ingest_overflow_adc_reset", err_report == 0 && err_gap == 0 && resets_owing == 4);
    report("ingest_overflow_core_reset", err_discard == 0 && discards_owed == 2);
    report("ingest_powerup_adc_stopped",
           err_powerup == 0 && powerups == 5 && powerup_states.and() == 1'b1);
    $display("overflow report: longest wait %0.2f adc_clk cycles, bound %0d, %0d drops, %0d held",
             wait_max, OVERFLOW_REPORT_BOUND, drops_measured, drops_held);
    $display("blocks %0d, restarts %0d, ring reads %0d, gaps %0d, overflow events %0d",
             blocks_checked, restarts, reads_checked, gaps_expected, overflow_seen);
    if (failures != 0) $fatal(1, "%0d test(s) failed", failures);
    $finish;
  end

  int failures;

  task automatic report(string name, bit ok);
    if (ok) $display("PASS %s", name);
    else begin
      $display("FAIL %s", name);
      failures++;
    end
  endtask

endmodule
