// =============================================================================
// tb_code_ram.sv : code RAM ports, host window and host wait bound
// =============================================================================
module tb_code_ram;
  import wb_pkg::*;
  import wb_cfg_pkg::*;

  localparam int DEPTH = CODE_SLOTS * SLOT_WORDS;
  localparam int HOST_BOUND = 3;
  localparam int FILL_WAIT = 16;
  localparam int FILL_REFUSALS_MAX = 19;
  localparam int TRAFFIC = 20000;
  localparam int RESET_CYCLES = 4;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  wb_coderam_if engine ();
  wb_coderam_if acq ();
  wb_reg_if host ();

  wb_code_ram #(
      .CODE_SLOTS(CODE_SLOTS)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .engine(engine),
      .acq   (acq),
      .host  (host)
  );

  // ===========================================================================
  // Random numbers and reference memory
  // ===========================================================================
  logic [63:0] rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  logic   [CODE_WORD_W-1:0] ref_mem[DEPTH];
  int                       errors;
  int                       checks;
  longint                   cycle;

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("[%0d] ERROR %s", cycle, msg);
    end
  endfunction

  // ===========================================================================
  // Requesters: engine and acquisition hold req until granted
  // ===========================================================================
  int engine_load;
  int acq_load;
  bit engine_pending;
  bit acq_pending;
  int engine_last;
  int acq_last;
  bit engine_expect;
  bit acq_expect;
  int engine_denied;
  int engine_reads;
  int acq_reads;
  int acq_streak;
  int acq_streak_max;
  int fill_refusals;
  longint fill_last;
  int fill_spacing_min;

  // Engine handshakes are sampled at the clock edge. The fill's grant comes
  // one cycle after the cycle it took, with the read data, so it is sampled
  // in the cycle it is seen.
  bit engine_took;
  bit engine_refused;
  bit acq_took;
  bit acq_refused;
  bit host_took;

  always @(posedge clk) begin
    engine_took    <= rst_n && engine.req && engine.gnt;
    engine_refused <= rst_n && engine.req && !engine.gnt;
  end

  // ===========================================================================
  // Host master: one access at a time, req held until done
  // ===========================================================================
  typedef enum int {
    H_IDLE,
    H_BUSY
  } host_phase_e;

  host_phase_e                   host_phase;
  int                            host_waiting;
  int                            host_gap;
  longint                        host_start;
  bit                            host_want_err;
  bit                            host_write;
  int                            host_word;
  logic        [CODE_WORD_W-1:0] host_data;
  int                            host_wait_max;
  int                            host_accesses;
  int                            host_errs;
  bit                            host_enable;

  function automatic void host_new();
    int kind;
    kind          = int'(rnd() % 16);
    host_write    = rnd() % 2 == 0;
    host_data     = rnd();
    host_want_err = 1'b0;
    host.we       = host_write;
    host.wdata    = host_data;
    if (kind == 0) begin
      // past the last slot
      host_word     = DEPTH + int'(rnd() % (8192 - DEPTH));
      host.addr     = CODE_BASE + HADDR_W'(4 * host_word);
      host_want_err = 1'b1;
    end else if (kind == 1) begin
      host_word     = int'(rnd() % DEPTH);
      host.addr     = CODE_BASE + HADDR_W'(4 * host_word) + HADDR_W'(1 + rnd() % 3);
      host_want_err = 1'b1;
    end else if (kind == 2) begin
      host_word     = 0;
      host.addr     = HADDR_W'(rnd() % 32'h2_0000);
      host_want_err = 1'b1;
    end else begin
      host_word = int'(rnd() % DEPTH);
      host.addr = CODE_BASE + HADDR_W'(4 * host_word);
    end
    host.req   = 1'b1;
    host_phase = H_BUSY;
    host_start = cycle;
  endfunction

  // ===========================================================================
  // Cycle loop: sample between edges, drive for the next edge
  // ===========================================================================
  task automatic step(input bit in_reset);
    @(negedge clk);
    cycle++;

    // No grant, completion or read data while in reset. The engine's grant
    // only offers the cycle, and the unit takes none in reset.
    if (in_reset || !rst_n) begin
      check(!acq.gnt && !host.done && !engine.rvalid && !acq.rvalid,
            "grant or completion in reset");
    end

    // read data of the engine's grant at the last edge, and of the fill's
    // grant now
    acq_took      = rst_n && acq.req && acq.gnt;
    acq_refused   = rst_n && acq.req && !acq.gnt;
    engine_expect = engine_took;
    acq_expect    = acq_took;
    check(engine.rvalid == engine_expect, "engine rvalid one cycle after its grant");
    if (engine.rvalid && engine_expect) begin
      check(engine.rdata == ref_mem[engine_last], $sformatf("engine word %0d", engine_last));
      engine_reads++;
    end
    check(acq.rvalid == acq_expect, "acquisition rvalid with its grant");
    if (acq.rvalid && acq_expect) begin
      check(acq.rdata == ref_mem[acq_last], $sformatf("acquisition word %0d", acq_last));
      acq_reads++;
    end

    // host completion, one cycle after the cycle the access took
    host_took = 1'b0;
    if (host_phase == H_BUSY && host.done) begin
      int waited;
      waited = int'(cycle - host_start);
      if (waited > host_wait_max) host_wait_max = waited;
      check(waited <= HOST_BOUND, $sformatf("host access done after %0d cycles", waited));
      check(host.err == host_want_err, $sformatf("host error response for %h", host.addr));
      if (!host.err && host_write) ref_mem[host_word] = host_data;
      if (!host.err && !host_write) begin
        check(host.rdata == ref_mem[host_word], $sformatf("host read of word %0d", host_word));
      end
      if (host.err) host_errs++;
      host_took = !host.err;
      host_accesses++;
      host.req   = 1'b0;
      host_phase = H_IDLE;
      host_gap   = 2;
    end else if (host_gap > 0) begin
      host_gap--;
    end

    // The engine may be refused for a host access that has waited two cycles,
    // or for a fill read that has waited FILL_WAIT cycles and meets no host
    // access.
    if (engine_refused) begin
      engine_denied++;
      if (host_took) begin
        check(host_waiting == 2, $sformatf(
              "engine refused for a host access that waited %0d cycles", host_waiting));
      end else begin
        fill_refusals++;
        check(acq_took && acq_streak >= FILL_WAIT, $sformatf(
              "engine refused for a fill read that waited %0d cycles", acq_streak));
        if (fill_last >= 0 && int'(cycle - fill_last) < fill_spacing_min)
          fill_spacing_min = int'(cycle - fill_last);
        fill_last = cycle;
      end
    end
    if (acq_took) begin
      check(acq_streak <= FILL_REFUSALS_MAX, $sformatf(
            "fill read granted after %0d refusals", acq_streak));
      if (acq_streak > acq_streak_max) acq_streak_max = acq_streak;
      acq_streak = 0;
    end else if (acq_refused) begin
      acq_streak++;
    end else begin
      acq_streak = 0;
    end
    if (engine_took) engine_pending = 1'b0;
    if (acq_took) acq_pending = 1'b0;
    host_waiting = (host_phase == H_BUSY) ? int'(cycle - host_start) : 0;

    // next requests
    if (!engine_pending && int'(rnd() % 100) < engine_load) begin
      engine_pending = 1'b1;
      engine_last    = int'(rnd() % DEPTH);
    end
    if (!acq_pending && int'(rnd() % 100) < acq_load) begin
      acq_pending = 1'b1;
      acq_last    = int'(rnd() % DEPTH);
    end
    engine.req  = engine_pending;
    engine.addr = 13'(engine_last);
    acq.req     = acq_pending;
    acq.addr    = 13'(acq_last);
    // Like the AHB slave, the master presents its next access two cycles
    // after the done cycle at the earliest.
    if (host_enable && host_phase == H_IDLE && host_gap == 0 && rnd() % 3 != 0) host_new();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state        = 64'hD1B5_4A32_D192_ED03 ^ 64'(seed);
    errors           = 0;
    checks           = 0;
    cycle            = 0;
    engine_pending   = 1'b0;
    acq_pending      = 1'b0;
    engine_expect    = 1'b0;
    acq_expect       = 1'b0;
    engine_denied    = 0;
    engine_reads     = 0;
    acq_reads        = 0;
    acq_streak       = 0;
    acq_streak_max   = 0;
    fill_refusals    = 0;
    fill_last        = -1;
    fill_spacing_min = 1000;
    host_wait_max    = 0;
    host_accesses    = 0;
    host_errs        = 0;
    host_phase       = H_IDLE;
    host_waiting     = 0;
    host_gap         = 0;
    host_enable      = 1'b0;
    engine.req       = 1'b0;
    engine.addr      = '0;
    acq.req          = 1'b0;
    acq.addr         = '0;
    host.req         = 1'b0;
    host.we          = 1'b0;
    host.addr        = '0;
    host.wdata       = '0;
    engine_load      = 0;
    acq_load         = 0;

    rst_n            = 1'b0;
    repeat (RESET_CYCLES) step(1'b1);
    rst_n = 1'b1;

    // fill every word from the host
    for (int w = 0; w < DEPTH; w++) begin
      host_word     = w;
      host_write    = 1'b1;
      host_want_err = 1'b0;
      host_data     = rnd();
      host.we       = 1'b1;
      host.wdata    = host_data;
      host.addr     = CODE_BASE + HADDR_W'(4 * w);
      host.req      = 1'b1;
      host_phase    = H_BUSY;
      host_start    = cycle;
      while (host_phase == H_BUSY) step(1'b0);
      step(1'b0);
    end

    // mixed traffic, then the engine asking every cycle
    host_enable = 1'b1;
    engine_load = 40;
    acq_load    = 30;
    repeat (TRAFFIC) step(1'b0);
    engine_load = 100;
    repeat (TRAFFIC) step(1'b0);

    // the fill asking every cycle as well
    acq_load = 100;
    repeat (TRAFFIC) step(1'b0);
    acq_load = 30;

    // reset in mid-traffic, then an access in the first cycle after it
    while (host_phase == H_BUSY) step(1'b0);
    host_enable = 1'b0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) step(1'b1);
    engine_pending = 1'b0;
    acq_pending = 1'b0;
    acq_streak = 0;
    fill_last = -1;
    rst_n = 1'b1;
    host_new();
    host_enable = 1'b1;
    engine_load = 100;
    repeat (TRAFFIC / 4) step(1'b0);
    host_enable = 1'b0;
    repeat (8) step(1'b0);

    $display("unit_code_ram (%0d slots, seed %0d): %0d host accesses, %0d errors answered",
             CODE_SLOTS, seed, host_accesses, host_errs);
    $display("  engine reads %0d, refused %0d times, acquisition reads %0d", engine_reads,
             engine_denied, acq_reads);
    $display("  host access to done, at most %0d cycles (bound %0d)", host_wait_max, HOST_BOUND);
    $display("  engine refused %0d times for the fill, at least %0d cycles apart", fill_refusals,
             fill_spacing_min);
    $display("  fill read granted after at most %0d refusals (bound %0d)", acq_streak_max,
             FILL_REFUSALS_MAX);
    check(host_errs > 100 && acq_reads > 100 && engine_denied > 100 && fill_refusals > 100,
          "traffic mix reached");
    check(fill_spacing_min > FILL_WAIT, "engine refusals for the fill spaced by the fill wait");
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) begin
      $display("unit_code_ram: PASS");
      $finish;
    end else begin
      $display("unit_code_ram: FAIL");
      $fatal(1, "unit_code_ram failed");
    end
  end

endmodule
