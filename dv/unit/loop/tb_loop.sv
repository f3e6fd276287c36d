// =============================================================================
// tb_loop.sv : loop assist unit testbench
// =============================================================================
`timescale 1ns / 1ps

module tb_loop
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_ARMS     = 6,
    parameter int NUM_BANDS    = 2
);

  localparam int TRACK_ARMS = (NUM_ARMS == MAX_ARMS) ? NUM_ARMS - 1 : NUM_ARMS;
  localparam int RECORD_W = $bits(dump_hdr_t) + 2 * TRACK_ARMS * ACC_W;
  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG = 2_000_000;
  localparam int WATCHDOG_PER_VECTOR = 400;
  localparam int UPDATE_BOUND = 120;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n;
  longint cycle = 0;
  longint watchdog = WATCHDOG;

  wb_loop_req_if #(.NUM_CHANNELS(NUM_CHANNELS)) req ();
  wb_bank_if #(.WIDTH(RATE_ROW_W)) rate_port ();
  wb_bank_if #(.WIDTH(LOOP_ROW_W)) loop_port ();
  wb_rec_rd_if #(.RECORD_W(RECORD_W)) rec ();

  logic [NUM_BANDS-1:0][FREQ_W-1:0] if_word;

  wb_loop_assist #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (req.loop),
      .rate_port(rate_port.master),
      .loop_port(loop_port.master),
      .rec      (rec.client),
      .if_word  (if_word)
  );

  always #(HALF_PERIOD) clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("FAIL loop_watchdog");
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  typedef struct {
    bit                  carr_applied;
    bit                  code_applied;
    logic [FREQ_W-1:0]   if_word;
    rate_row_t           rate;
    loop_row_t           loop_row;
    logic [RECORD_W-1:0] record;
    bit                  expect_write;
    rate_row_t           exp_rate;
    loop_row_t           exp_loop;
  } vector_t;

  vector_t vectors     [$];
  int      num_vectors;

  function automatic int load_vectors(string path);
    int fd;
    int n;
    int got;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    n = 0;
    while (!$feof(
        fd
    )) begin
      vector_t v;
      int      carr;
      int      code;
      int      write;
      got = $fscanf(
          fd,
          "%d %d %h %h %h %h %d %h %h\n",
          carr,
          code,
          v.if_word,
          v.rate,
          v.loop_row,
          v.record,
          write,
          v.exp_rate,
          v.exp_loop
      );
      if (got == 9) begin
        v.carr_applied = carr[0];
        v.code_applied = code[0];
        v.expect_write = write[0];
        vectors.push_back(v);
        n++;
      end else if (got > 0) begin
        $display("ERROR vector line %0d has %0d fields", n + 1, got);
        $fclose(fd);
        return -2;
      end
    end
    $fclose(fd);
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned ch;
    int          vec;
    bit          drop;
  } post_t;

  post_t                    posted         [           $];
  int                       chan_vec       [NUM_CHANNELS];
  bit                       chan_busy      [NUM_CHANNELS];
  bit                       chan_drop      [NUM_CHANNELS];
  int                       rate_writes    [NUM_CHANNELS];
  int                       loop_writes    [NUM_CHANNELS];
  rate_row_t                rate_mem       [NUM_CHANNELS];
  loop_row_t                loop_mem       [NUM_CHANNELS];
  logic      [RECORD_W-1:0] rec_mem        [NUM_CHANNELS];

  int                       errors;
  int                       compared;
  int                       row_mismatches;
  int                       drops;
  int                       sw_done;
  int                       late_stops;
  int                       served;
  int                       max_update;
  int                       updates_timed;
  int                       max_queued;
  longint                   pop_cycle;
  int                       seq_errors;
  int                       drop_errors;
  int                       sw_errors;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Bank and record servers
  // ---------------------------------------------------------------------------
  // Each grant is refused at random, which stands for engine and host cycles
  // on the same bank and for dump writes on the record RAM.
  int busy_pct;
  bit rate_rvalid_q;
  bit loop_rvalid_q;
  bit rec_rvalid_q;
  int rate_rd_ch;
  int loop_rd_ch;
  int rec_rd_ch;

  bit [2:0] grant_ok;

  always_comb begin
    rate_port.gnt = rate_port.req && grant_ok[0];
    loop_port.gnt = loop_port.req && grant_ok[1];
    rec.gnt       = rec.req && grant_ok[2];
  end

  always @(posedge clk) begin
    for (int k = 0; k < 3; k++) grant_ok[k] <= ($urandom_range(1, 100) > busy_pct);
  end

  assign rate_port.rvalid = rate_rvalid_q;
  assign loop_port.rvalid = loop_rvalid_q;
  assign rec.rvalid       = rec_rvalid_q;

  always @(posedge clk) begin
    rate_rvalid_q   <= 1'b0;
    loop_rvalid_q   <= 1'b0;
    rec_rvalid_q    <= 1'b0;
    rate_port.rdata <= 'x;
    loop_port.rdata <= 'x;
    rec.rdata       <= 'x;
    if (rst_n) begin
      if (rate_port.gnt) begin
        int c;
        c = int'(rate_port.ch);
        if (rate_port.we) begin
          rate_mem[c] <= rate_port.wdata;
          check_rate_write(c, rate_port.wdata);
        end else begin
          rate_rvalid_q   <= 1'b1;
          rate_port.rdata <= rate_mem[c];
          if (chan_busy[c]) begin
            vector_t v;
            v = vectors[chan_vec[c]];
            if_word[(NUM_BANDS>1)?int'(rate_mem[c].band) : 0] <= v.if_word;
          end
        end
      end
      if (loop_port.gnt) begin
        int c;
        c = int'(loop_port.ch);
        if (loop_port.we) begin
          loop_mem[c] <= loop_port.wdata;
          check_loop_write(c, loop_port.wdata);
        end else begin
          loop_rvalid_q   <= 1'b1;
          loop_port.rdata <= loop_mem[c];
        end
      end
      if (rec.gnt) begin
        rec_rvalid_q <= 1'b1;
        rec.rdata    <= rec_mem[int'(rec.ch)];
      end
    end
  end

  function automatic void check_rate_write(int c, rate_row_t got);
    vector_t v;
    if (!chan_busy[c] || chan_drop[c]) begin
      fail($sformatf("rate row write to ch %0d without a served request", c));
      drop_errors++;
      return;
    end
    v = vectors[chan_vec[c]];
    rate_writes[c]++;
    if (!v.expect_write) begin
      fail($sformatf("rate row write to ch %0d in software-loop mode", c));
      sw_errors++;
    end else begin
      compared++;
      if (got !== v.exp_rate) begin
        row_mismatches++;
        fail($sformatf("ch %0d vector %0d rate row %x, expected %x", c, chan_vec[c], got, v.exp_rate
             ));
      end
    end
  endfunction

  function automatic void check_loop_write(int c, loop_row_t got);
    vector_t v;
    if (!chan_busy[c] || chan_drop[c]) begin
      fail($sformatf("loop row write to ch %0d without a served request", c));
      drop_errors++;
      return;
    end
    v = vectors[chan_vec[c]];
    loop_writes[c]++;
    if (!v.expect_write) begin
      fail($sformatf("loop row write to ch %0d in software-loop mode", c));
      sw_errors++;
    end else begin
      compared++;
      if (got !== v.exp_loop) begin
        row_mismatches++;
        fail($sformatf("ch %0d vector %0d loop row differs", c, chan_vec[c]));
        for (int b = 0; b < LOOP_ROW_W; b += 32) begin
          logic [31:0] gw;
          logic [31:0] ew;
          gw = 32'(got >> b);
          ew = 32'(v.exp_loop >> b);
          if (gw !== ew) $display("   bits %0d+: %08x, expected %08x", b, gw, ew);
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Update time and service order
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.pop) pop_cycle <= cycle;
      if (u_dut.update_end) begin
        int took;
        took = int'(cycle - pop_cycle);
        updates_timed++;
        if (took > max_update) max_update = took;
        if (took > UPDATE_BOUND) fail($sformatf("update took %0d cycles", took));
      end
      if (int'(u_dut.u_queue.count) > max_queued) max_queued = int'(u_dut.u_queue.count);
    end
  end

  always @(posedge clk) begin
    if (rst_n && req.done_valid) begin
      post_t   p;
      int      c;
      vector_t v;
      c = int'(req.done_ch);
      if (posted.size() == 0) begin
        fail($sformatf("done for ch %0d with nothing posted", c));
        seq_errors++;
      end else begin
        p = posted.pop_front();
        if (p.ch != c) begin
          fail($sformatf("done for ch %0d, oldest request is ch %0d", c, p.ch));
          seq_errors++;
        end
        v = vectors[p.vec];
        if (p.drop) begin
          drops++;
          if (rate_writes[c] != 0 || loop_writes[c] != 0) drop_errors++;
        end else if (!v.expect_write) begin
          sw_done++;
          if (rate_writes[c] != 0 || loop_writes[c] != 0) sw_errors++;
        end else begin
          served++;
          if (rate_writes[c] != 1 || loop_writes[c] != 1) begin
            fail($sformatf(
                 "ch %0d done after %0d rate and %0d loop writes", c, rate_writes[c], loop_writes[c]
                 ));
            seq_errors++;
          end
        end
      end
      chan_busy[c] = 1'b0;
      chan_drop[c] = 1'b0;
      req.stopping[c] <= 1'b0;
    end
  end

  // A request already in service finishes its writes when its channel starts
  // to stop.
  always @(posedge clk) begin
    if (rst_n && u_dut.rec.req && !chan_drop[u_dut.rec.ch] && $urandom_range(
            0, 199
        ) == 0 && !req.stopping[u_dut.rec.ch]) begin
      req.stopping[u_dut.rec.ch] <= 1'b1;
      late_stops++;
    end
  end

  // ---------------------------------------------------------------------------
  // Request driver
  // ---------------------------------------------------------------------------
  task automatic post(int c, int vec, bit drop);
    vector_t v;
    v              = vectors[vec];
    rate_mem[c]    = v.rate;
    loop_mem[c]    = v.loop_row;
    rec_mem[c]     = v.record;
    chan_vec[c]    = vec;
    chan_busy[c]   = 1'b1;
    chan_drop[c]   = drop;
    rate_writes[c] = 0;
    loop_writes[c] = 0;
    posted.push_back('{ch: c, vec: vec, drop: drop});
    req.req_valid        <= 1'b1;
    req.req_ch           <= CH_W'(c);
    req.req_carr_applied <= v.carr_applied;
    req.req_code_applied <= v.code_applied;
    if (drop) req.stopping[c] <= 1'b1;
    @(posedge clk);
    req.req_valid <= 1'b0;
  endtask

  task automatic run_vectors(int burst_pct, int drop_pct);
    int next;
    next = 0;
    while (next < num_vectors) begin
      int c;
      int tries;
      @(posedge clk);
      if ($urandom_range(1, 100) > burst_pct) continue;
      c = $urandom_range(0, NUM_CHANNELS - 1);
      tries = 0;
      while (chan_busy[c] && tries < NUM_CHANNELS) begin
        c = (c + 1) % NUM_CHANNELS;
        tries++;
      end
      if (chan_busy[c]) continue;
      if ($urandom_range(1, 100) <= drop_pct) begin
        post(c, next, 1'b1);
      end else begin
        post(c, next, 1'b0);
        next++;
      end
    end
    for (int t = 0; t < 50000 && posted.size() != 0; t++) @(posedge clk);
    if (posted.size() != 0) begin
      fail($sformatf("%0d requests never done", posted.size()));
      seq_errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    int    seed;
    string path;
    int    e0;
    bit    replay;
    bit    replayed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("vec=%s", path)) path = "";
    replay               = $test$plusargs("replay");

    req.req_valid        = 1'b0;
    req.req_ch           = '0;
    req.req_carr_applied = 1'b0;
    req.req_code_applied = 1'b0;
    req.stopping         = '0;
    if_word              = '0;
    busy_pct             = 30;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      chan_busy[c] = 1'b0;
      chan_drop[c] = 1'b0;
    end

    num_vectors = load_vectors(path);
    if (num_vectors <= 0) begin
      $display("ERROR cannot read vectors from '%s' (%0d)", path, num_vectors);
      $display("FAIL loop_vectors");
      $finish;
    end
    $display("-- %0d vectors from %s", num_vectors, path);
    watchdog = WATCHDOG + longint'(WATCHDOG_PER_VECTOR) * num_vectors;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // A replay of a closed-loop run takes each update once, in bursts, and
    // checks nothing but the rows.
    e0 = errors;
    if (replay) begin
      run_vectors(100, 0);
      $display("   replay of %0d updates: %0d served, %0d row writes compared, %0d mismatches",
               num_vectors, served, compared, row_mismatches);
      replayed = served == num_vectors && compared == 2 * num_vectors && row_mismatches == 0;
      $display("%s loop_replay", (replayed && errors == e0) ? "PASS" : "FAIL");
      $finish;
    end

    // sparse requests, then bursts that fill the queue, then drops
    run_vectors(5, 0);
    run_vectors(100, 0);
    run_vectors(100, 15);

    $display("   compared %0d row writes, %0d mismatches", compared, row_mismatches);
    $display("   served %0d, software-loop %0d, dropped %0d, stopped in service %0d", served,
             sw_done, drops, late_stops);
    $display("   deepest queue %0d entries", max_queued);
    $display("   update time %0d cycles at most over %0d updates, bound %0d", max_update,
             updates_timed, UPDATE_BOUND);

    $display("%s loop_vectors", (compared > 0 && row_mismatches == 0) ? "PASS" : "FAIL");
    $display("%s loop_order", (seq_errors == 0 && max_queued > 1) ? "PASS" : "FAIL");
    $display("%s loop_drop", (drops > 0 && drop_errors == 0) ? "PASS" : "FAIL");
    $display("%s loop_software_mode", (sw_done > 0 && sw_errors == 0) ? "PASS" : "FAIL");
    $display("%s loop_stop_in_service", (late_stops > 0 && seq_errors == 0) ? "PASS" : "FAIL");
    $display("%s loop_update_time",
             (updates_timed > 0 && max_update <= UPDATE_BOUND) ? "PASS" : "FAIL");
    $display("%s loop_errors", (errors == e0) ? "PASS" : "FAIL");
    $finish;
  end

endmodule
