// =============================================================================
// tb_acq.sv : acquisition unit testbench
// =============================================================================
`timescale 1ns / 1ps

module tb_acq
  import wb_pkg::*;
  import wb_regs_pkg::*;
#(
    parameter int NUM_BANDS  = 2,
    parameter int CODE_SLOTS = 36
);

  localparam int HALF_PERIOD = 5;
  localparam int CODE_ADDR_W = 13;
  localparam int CODE_DEPTH = CODE_SLOTS * SLOT_WORDS;
  localparam int POLL_GAP = 200;
  localparam int PASS_SETUP_MAX = 16;
  localparam int FILL_CYCLES_MAX = ACQ_CODE_CHIPS;
  localparam int CAPTURE_SLACK = 64;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  longint case_limit;
  longint case_start;

  wb_reg_if regs ();
  wb_csr_if #(
      .NUM_CHANNELS(MAX_CHANNELS),
      .NUM_BANDS   (NUM_BANDS)
  ) csr ();
  wb_snap_if #(.NUM_BANDS(NUM_BANDS)) snap ();
  wb_coderam_if #(.ADDR_W(CODE_ADDR_W)) code ();

  wb_acq #(
      .NUM_BANDS  (NUM_BANDS),
      .CODE_SLOTS (CODE_SLOTS),
      .CODE_ADDR_W(CODE_ADDR_W)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .regs (regs.slave),
      .csr  (csr.acq),
      .snap (snap.acq),
      .code (code.client)
  );

  always #(HALF_PERIOD) clk = !clk;

  // The watchdog limit is about five times the longest case of the test
  // (360,053 cycles). The full search passes its own limit.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - case_start > case_limit)
      $fatal(1, "watchdog: %0d cycles in one case", cycle - case_start);
  end

  // ---------------------------------------------------------------------------
  // Code RAM with engine and host load
  // ---------------------------------------------------------------------------
  // The fill reads through the arbiter of the design. The engine requests in
  // engine_percent of the cycles, and the host reads the window at random
  // while host_load is set. Preload words are written through the host port.
  wb_coderam_if #(.ADDR_W(CODE_ADDR_W)) engine_code ();
  wb_reg_if code_host ();

  wb_code_ram #(
      .CODE_SLOTS(CODE_SLOTS)
  ) u_code_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .engine(engine_code.ram),
      .acq   (code.ram),
      .host  (code_host.slave)
  );

  wb_code_ram_chk u_code_ram_chk (
      .clk            (clk),
      .rst_n          (rst_n),
      .engine_req     (engine_code.req),
      .engine_port_gnt(engine_code.gnt),
      .engine_gnt     (u_code_ram.engine_gnt),
      .engine_rvalid  (engine_code.rvalid),
      .acq_req        (code.req),
      .acq_port_gnt   (code.gnt),
      .acq_gnt        (u_code_ram.acq_gnt),
      .acq_rvalid     (code.rvalid),
      .acq_forced     (u_code_ram.acq_forced),
      .host_req       (code_host.req),
      .host_done      (code_host.done),
      .host_err       (code_host.err),
      .host_pending   (u_code_ram.host_pending),
      .host_gnt       (u_code_ram.host_gnt),
      .host_forced    (u_code_ram.host_forced)
  );

  int                 engine_percent = 100;
  bit                 host_load;
  int unsigned        preload_ofs          [$];
  logic        [31:0] preload_val          [$];


  always @(posedge clk) begin
    engine_code.req  <= rst_n && ($urandom_range(99) < engine_percent);
    engine_code.addr <= CODE_ADDR_W'($urandom_range(CODE_DEPTH - 1));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      code_host.req <= 1'b0;
    end else if (code_host.req) begin
      if (code_host.done) code_host.req <= 1'b0;
    end else if (preload_ofs.size() > 0) begin
      code_host.req   <= 1'b1;
      code_host.we    <= 1'b1;
      code_host.addr  <= CODE_BASE + HADDR_W'(4 * preload_ofs.pop_front());
      code_host.wdata <= preload_val.pop_front();
    end else if (host_load && $urandom_range(3) != 0) begin
      code_host.req  <= 1'b1;
      code_host.we   <= 1'b0;
      code_host.addr <= CODE_BASE + HADDR_W'(4 * $urandom_range(CODE_DEPTH - 1));
    end
  end

  // fill time from the START to the buffer being ready
  longint fill_from;
  longint fill_to;

  bit     fill_seen;

  always @(posedge clk) begin
    fill_seen <= u_dut.fill_ready;
    if (u_dut.start) fill_from <= cycle;
    if (u_dut.fill_ready && !fill_seen) fill_to <= cycle;
  end

  // ---------------------------------------------------------------------------
  // Register bus master
  // ---------------------------------------------------------------------------
  task automatic bus(input logic write, input int unsigned offset, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic err);
    regs.req   <= 1'b1;
    regs.we    <= write;
    regs.addr  <= ACQ_BASE + HADDR_W'(offset);
    regs.wdata <= wdata;
    do begin
      @(posedge clk);
      #1;
    end while (!regs.done);
    rdata = regs.rdata;
    err   = regs.err;
    regs.req <= 1'b0;
    @(posedge clk);
    #1;
  endtask

  task automatic reg_write(input int unsigned offset, input logic [31:0] value, output logic err);
    logic [31:0] unused;
    bus(1'b1, offset, value, unused, err);
  endtask

  task automatic reg_read(input int unsigned offset, output logic [31:0] value, output logic err);
    bus(1'b0, offset, '0, value, err);
  endtask

  // ---------------------------------------------------------------------------
  // Snapshot stream: one block of every band per valid cycle, head follows
  // ---------------------------------------------------------------------------
  logic [31:0] blocks          [$];
  logic [31:0] first_blk;
  bit          stream_done;
  int          gap_inject;
  int          overflow_inject;

  task automatic drive_stream();
    int idle;
    for (int i = 0; i < blocks.size(); i++) begin
      idle = $urandom_range(3);
      for (int gap = 0; gap < idle; gap++) begin
        snap.valid      <= 1'b0;
        csr.ev_gap      <= '0;
        csr.ev_overflow <= '0;
        @(posedge clk);
      end
      snap.valid <= 1'b1;
      snap.blk   <= first_blk + i;
      for (int band = 0; band < NUM_BANDS; band++) begin
        snap.data[band] <= blocks[i][16*band+:16];
        csr.head[band]  <= first_blk + i + 1;
      end
      csr.ev_gap      <= (i == gap_inject) ? '1 : '0;
      csr.ev_overflow <= (i == overflow_inject) ? '1 : '0;
      @(posedge clk);
    end
    snap.valid      <= 1'b0;
    csr.ev_gap      <= '0;
    csr.ev_overflow <= '0;
    stream_done = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Pass timing, from the pass starts of the sequencer
  // ---------------------------------------------------------------------------
  longint last_pass_start;
  longint worst_pass;
  int     passes_seen;

  always @(posedge clk) begin
    if (u_dut.data_valid && u_dut.data_block == 0) begin
      if (passes_seen > 0 && cycle - last_pass_start > worst_pass) begin
        worst_pass <= cycle - last_pass_start;
      end
      last_pass_start <= cycle;
      passes_seen     <= passes_seen + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Correlator taps against a shared delay line
  // ---------------------------------------------------------------------------
  // Every block that a correlator takes must hold, for correlator h, the
  // samples of tap 0 from h steps earlier, as one line shared by the taps
  // would give them.
  localparam int TAP_BLOCKS = 256;

  logic   [BLOCK_SAMPLES-1:0] tap_line       [2][TAP_BLOCKS];
  longint                     tap_cycle = 0;
  int                         tap_errors = 0;
  int                         tap_checks = 0;

  always @(posedge clk) begin
    int                           stream;
    longint                       first;
    logic   [2*BLOCK_SAMPLES-1:0] pair;
    logic   [  BLOCK_SAMPLES-1:0] expected;
    for (int k = 0; k < 2; k++) tap_line[k][tap_cycle%TAP_BLOCKS] = u_dut.taps[k][0];
    if (u_dut.u_corr.mix_valid && tap_cycle >= TAP_BLOCKS) begin
      stream = int'(u_dut.u_corr.mix_flags.stream);
      for (int h = 1; h < ACQ_CORRELATORS; h++) begin
        first = BLOCK_SAMPLES * tap_cycle - h * int'(u_dut.hyp_step);
        pair = {
          tap_line[stream][(first/BLOCK_SAMPLES+1)%TAP_BLOCKS],
          tap_line[stream][(first/BLOCK_SAMPLES)%TAP_BLOCKS]
        };
        expected = BLOCK_SAMPLES'(pair >> (first % BLOCK_SAMPLES));
        tap_checks++;
        if (u_dut.taps[stream][h] !== expected) begin
          if (tap_errors < 10)
            $display("tap %0d of stream %0d differs at step %0d", h, stream, u_dut.hyp_step);
          tap_errors++;
        end
      end
    end
    tap_cycle++;
  end

  // ---------------------------------------------------------------------------
  // Case files
  // ---------------------------------------------------------------------------
  int errors;
  bit verbose;
  int case_index;

  function automatic bit read_pairs(input string path, ref int unsigned offsets[$],
                                    ref logic [31:0] values[$]);
    int                 fd;
    int unsigned        offset;
    logic        [31:0] value;
    string              line;
    offsets.delete();
    values.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 3) continue;
      if ($sscanf(line, "%h %h", offset, value) != 2) begin
        $display("unparsed line in %s: %s", path, line);
        $fclose(fd);
        return 1'b0;
      end
      offsets.push_back(offset);
      values.push_back(value);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function automatic bit read_case_info(input string path, output logic [31:0] first,
                                        output logic [31:0] head, output bit expect_ok);
    int    fd;
    string line;
    string key;
    string word;
    int    found;
    logic [31:0] value;
    found = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(
        line, fd
    )) begin
      if ($sscanf(line, "%s %s", key, word) != 2) continue;
      if (key == "first") begin
        void'($sscanf(word, "%h", value));
        first = value;
        found++;
      end else if (key == "head") begin
        void'($sscanf(word, "%h", value));
        head = value;
        found++;
      end else if (key == "expect_start") begin
        expect_ok = (word == "ok");
        found++;
      end
    end
    $fclose(fd);
    return found == 3;
  endfunction

  function automatic bit read_blocks(input string path);
    int          fd;
    logic [31:0] value;
    blocks.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fscanf(fd, "%h", value) == 1) blocks.push_back(value);
    $fclose(fd);
    return blocks.size() > 0;
  endfunction

  // ---------------------------------------------------------------------------
  // One case
  // ---------------------------------------------------------------------------
  task automatic reset_dut();
    rst_n           <= 1'b0;
    regs.req        <= 1'b0;
    snap.valid      <= 1'b0;
    csr.ev_gap      <= '0;
    csr.ev_overflow <= '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
  endtask

  typedef enum int {
    MODE_VECTOR,
    MODE_BUSY,
    MODE_GAP,
    MODE_OVERFLOW,
    MODE_ABORT,
    MODE_FULL_LOAD
  } mode_e;

  int         ev_acq_count;
  int         ev_error_count;
  longint     search_from;
  longint     search_to;

  // search time from the state change into SEARCHING to DONE
  acq_state_e state_seen;

  always @(posedge clk) begin
    state_seen <= u_dut.u_regs.state;
    if (state_seen != ACQ_SEARCHING && u_dut.u_regs.state == ACQ_SEARCHING) search_from <= cycle;
    if (state_seen == ACQ_SEARCHING && u_dut.u_regs.state == ACQ_DONE) search_to <= cycle;
  end

  always @(posedge clk) begin
    if (csr.ev_acq) ev_acq_count <= ev_acq_count + 1;
    if (csr.ev_acq_error) ev_error_count <= ev_error_count + 1;
  end

  // Accesses while busy: each must give the response of the register map.
  task automatic check_busy(ref int mismatches);
    logic [31:0] value;
    logic        err;
    reg_write(ACQ_CMD, ACQ_START, err);
    if (!err) mismatches++;
    reg_write(ACQ_CTRL, 32'h0, err);
    if (!err) mismatches++;
    reg_write(ACQ_CODE, 32'h0, err);
    if (!err) mismatches++;
    reg_write(ACQ_CMD, 32'h3, err);
    if (!err) mismatches++;
    reg_read(14'h03C, value, err);
    if (!err) mismatches++;
    reg_read(14'h0AC, value, err);
    if (!err) mismatches++;
    reg_write(ACQ_PEAK_BIN, 32'hFF, err);
    if (err) mismatches++;
    reg_read(ACQ_CMD, value, err);
    if (err || value != 0) mismatches++;
    if (mismatches != 0) $display("busy accesses: %0d wrong responses", mismatches);
  endtask

  task automatic run_case(input string dir, input string name, input mode_e mode);
    int unsigned        offsets      [$];
    logic        [31:0] values       [$];
    int unsigned        expect_ofs   [$];
    logic        [31:0] expect_val   [$];
    int unsigned        code_ofs     [$];
    logic        [31:0] code_val     [$];
    logic        [31:0] head;
    logic        [31:0] value;
    logic        [31:0] kn;
    logic        [31:0] step;
    logic        [31:0] pass_max;
    logic        [31:0] groups;
    logic        [31:0] bin_count;
    logic               err;
    bit                 expect_ok;
    int                 mismatches;
    longint             search_start;
    acq_state_e         state;
    logic        [31:0] ctrl;
    bit                 aborted;

    mismatches = 0;
    aborted    = 1'b0;
    ctrl       = '0;
    if (!read_case_info(
            {dir, "/case.txt"}, first_blk, head, expect_ok
        ) || !read_pairs(
            {dir, "/regs.txt"}, offsets, values
        ) || !read_blocks(
            {dir, "/snap.hex"}
        )) begin
      $display("FAIL %s (case files missing or unparsed)", name);
      errors++;
      return;
    end
    if (expect_ok && !read_pairs({dir, "/expect.txt"}, expect_ofs, expect_val)) begin
      $display("FAIL %s (expect.txt missing or unparsed)", name);
      errors++;
      return;
    end
    if (!read_pairs({dir, "/coderam.hex"}, code_ofs, code_val)) begin
      code_ofs.delete();
      code_val.delete();
    end

    case_start = cycle;
    case_limit = 2_000_000;
    if ($value$plusargs("limit=%d", case_limit)) $display("case limit %0d", case_limit);
    gap_inject      = -1;
    overflow_inject = -1;
    stream_done     = 1'b0;
    for (int band = 0; band < NUM_BANDS; band++) csr.head[band] = head;
    host_load = 1'b0;
    reset_dut();
    ev_acq_count   = 0;
    ev_error_count = 0;

    // memory code through the host port, engine load from the first case
    foreach (code_ofs[i]) begin
      preload_ofs.push_back(code_ofs[i]);
      preload_val.push_back(code_val[i]);
    end
    while (preload_ofs.size() > 0 || code_host.req) @(posedge clk);
    #1;
    engine_percent = (mode == MODE_FULL_LOAD) ? 100 : ((case_index % 2 == 0) ? 90 : 60);
    fill_from      = -1;
    fill_to        = -1;

    // configuration
    kn             = 0;
    step           = 0;
    groups         = 0;
    bin_count      = 0;
    foreach (offsets[i]) begin
      reg_write(offsets[i], values[i], err);
      if (err) begin
        $display("configuration write %03x refused", offsets[i]);
        mismatches++;
      end
    end
    foreach (offsets[i]) begin
      reg_read(offsets[i], value, err);
      if (offsets[i] == ACQ_CTRL) ctrl = values[i];
      if (offsets[i] == ACQ_HYP_COUNT) groups = (values[i][15:0] + 15) / 16;
      if (offsets[i] == ACQ_DOPP_COUNT) bin_count = values[i][7:0];
      if (offsets[i] == ACQ_COH_LEN) kn = values[i][12:0];
      if (offsets[i] == ACQ_NONCOH) kn = kn * values[i][7:0];
      if (offsets[i] == ACQ_HYP_STEP) step = values[i][6:0];
    end

    // A pass takes max(K N, ceil(15 step / 8)) cycles plus its setup, because
    // the replica streams warm their delay lines over 15 hypothesis steps.
    pass_max = ((15 * step + 7) / 8 > kn) ? (15 * step + 7) / 8 : kn;
    pass_max = pass_max + PASS_SETUP_MAX;

    // START
    reg_write(ACQ_CMD, ACQ_START, err);
    if (err == expect_ok) begin
      $display("START %s, expected %s", err ? "refused" : "accepted", expect_ok ? "ok" : "error");
      mismatches++;
    end
    if (!expect_ok) begin
      reg_read(ACQ_STATUS, value, err);
      if (value[2:0] != ACQ_IDLE) mismatches++;
      $display("%s %s", (mismatches == 0) ? "PASS" : "FAIL", name);
      if (mismatches != 0) errors++;
      return;
    end

    // capture and search
    if (mode == MODE_GAP) gap_inject = 100;
    if (mode == MODE_OVERFLOW) overflow_inject = 100;
    if (mode == MODE_BUSY) check_busy(mismatches);
    worst_pass   = 0;
    passes_seen  = 0;
    search_start = -1;
    host_load    = 1'b1;
    fork
      drive_stream();
    join_none

    // The fill must end within its bound while the engine requests every
    // cycle. A fill that has not ended is aborted, so the run goes on.
    if (mode == MODE_FULL_LOAD) begin
      while (!u_dut.fill_ready && cycle - fill_from <= FILL_CYCLES_MAX) @(posedge clk);
      #1;
      if (!u_dut.fill_ready) begin
        $display("%s: no code fill within %0d cycles under full engine load", name,
                 FILL_CYCLES_MAX);
        $display("FAIL %s_fill_time", name);
        errors++;
        reg_write(ACQ_CMD, ACQ_ABORT, err);
        wait (stream_done);
        host_load = 1'b0;
        return;
      end
    end

    do begin
      repeat (POLL_GAP) @(posedge clk);
      #1;
      if (search_start < 0 && u_dut.u_regs.state == ACQ_SEARCHING) search_start = cycle;
      reg_read(ACQ_STATUS, value, err);
      state = acq_state_e'(value[2:0]);
      if (verbose) begin
        $display("%0d: status %08x count %0d blk %08x fill %0d phase %0d run %0d passes %0d",
                 cycle - case_start, value, u_dut.u_capture.count,
                 u_dut.u_capture.active ? snap.blk : 32'hdead, u_dut.fill_ready, u_dut.phase_ready,
                 u_dut.search_run, passes_seen);
      end
      if (mode == MODE_ABORT && !aborted && state == ACQ_SEARCHING) begin
        repeat (POLL_GAP) @(posedge clk);
        #1;
        reg_write(ACQ_CMD, ACQ_ABORT, err);
        if (err) mismatches++;
        reg_read(ACQ_STATUS, value, err);
        if (value[2:0] != ACQ_IDLE) mismatches++;
        repeat (4 * POLL_GAP) @(posedge clk);
        #1;
        if (ev_acq_count != 0 || ev_error_count != 0) mismatches++;

        // search again on the snapshot now held
        reg_write(ACQ_CTRL, ctrl & ~32'h3, err);
        if (err) mismatches++;
        passes_seen = 0;
        worst_pass  = 0;
        reg_write(ACQ_CMD, ACQ_START, err);
        if (err) mismatches++;
        if (mismatches != 0)
          $display("%s: ABORT and restart gave %0d wrong responses", name, mismatches);
        aborted = 1'b1;
        state   = ACQ_SEARCHING;
      end
    end while (state == ACQ_CAPTURING || state == ACQ_SEARCHING);
    wait (stream_done);
    host_load = 1'b0;
    repeat (4) @(posedge clk);
    #1;

    if (mode == MODE_GAP || mode == MODE_OVERFLOW) begin
      reg_read(ACQ_STATUS, value, err);
      if (value != {24'h0, (mode == MODE_GAP) ? ACQ_CAUSE_GAP : ACQ_CAUSE_OVERFLOW, 1'b0, ACQ_ERROR}
          || ev_error_count != 1 || ev_acq_count != 0) begin
        $display("%s: status %08x, %0d error events, %0d done events", name, value, ev_error_count,
                 ev_acq_count);
        mismatches++;
      end
      $display("%s %s", (mismatches == 0) ? "PASS" : "FAIL", name);
      if (mismatches != 0) errors++;
      return;
    end

    if (state != ACQ_DONE || ev_acq_count != 1 || ev_error_count != 0) begin
      $display("state %0d after the search, %0d done events, %0d error events", state,
               ev_acq_count, ev_error_count);
      mismatches++;
    end
    foreach (expect_ofs[i]) begin
      reg_read(expect_ofs[i], value, err);
      if (err || value !== expect_val[i]) begin
        $display("%s: register %03x reads %08x, expected %08x", name, expect_ofs[i], value,
                 expect_val[i]);
        mismatches++;
      end
    end
    reg_read(ACQ_CYCLES, value, err);
    $display(
        "%s: ACQ_CYCLES %0d, search %0d cycles, %0d passes, longest pass %0d cycles for K N = %0d",
        name, value, search_to - search_from, passes_seen, worst_pass, kn);
    if (passes_seen != groups * bin_count) begin
      $display("%s: %0d passes, expected %0d", name, passes_seen, groups * bin_count);
      mismatches++;
    end
    $display("%s %s", (mismatches == 0) ? "PASS" : "FAIL", name);
    if (mismatches != 0) errors++;

    // code fill against its bound, under engine and host load
    if (fill_from < 0 || fill_to < fill_from || fill_to - fill_from > FILL_CYCLES_MAX) begin
      $display("%s: code fill from cycle %0d to %0d, bound %0d", name, fill_from, fill_to,
               FILL_CYCLES_MAX);
      $display("FAIL %s_fill_time", name);
      errors++;
    end else begin
      $display("%s: code fill %0d cycles, engine requests in %0d%% of cycles", name,
               fill_to - fill_from, engine_percent);
      $display("PASS %s_fill_time", name);
    end

    // pass time against the specified bound
    if (passes_seen > 1) begin
      $display("%s: longest pass %0d cycles, bound %0d", name, worst_pass, pass_max);
      $display("%s %s_pass_time", (worst_pass <= pass_max) ? "PASS" : "FAIL", name);
      if (worst_pass > pass_max) errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Every hypothesis step on the snapshot just searched
  // ---------------------------------------------------------------------------
  // Runs after a case with 16 hypotheses, a short coherent length and a period
  // that every step fits, and checks the taps and the pass time of each step.
  task automatic step_sweep(input string name);
    logic   [31:0] value;
    logic   [31:0] kn;
    logic   [31:0] pass_max;
    logic          err;
    int            mismatches;
    int            errors_before;
    longint        worst;

    mismatches    = 0;
    errors_before = tap_errors;
    worst         = 0;
    reg_read(ACQ_COH_LEN, kn, err);
    kn = kn[12:0];
    reg_read(ACQ_NONCOH, value, err);
    kn = kn * value[7:0];
    reg_write(ACQ_CTRL, 32'h0, err);
    if (err) mismatches++;
    for (int step = 1; step <= ACQ_STEP_MAX; step++) begin
      reg_write(ACQ_HYP_STEP, step, err);
      if (err) mismatches++;
      passes_seen = 0;
      worst_pass  = 0;
      reg_write(ACQ_CMD, ACQ_START, err);
      if (err) begin
        $display("%s: START refused at step %0d", name, step);
        mismatches++;
        continue;
      end
      do begin
        repeat (16) @(posedge clk);
        #1;
        reg_read(ACQ_STATUS, value, err);
      end while (value[2:0] == ACQ_SEARCHING);
      if (value[2:0] != ACQ_DONE) mismatches++;
      pass_max = ((15 * step + 7) / 8 > kn) ? (15 * step + 7) / 8 : kn;
      pass_max = pass_max + PASS_SETUP_MAX;
      if (worst_pass > pass_max) begin
        $display("%s: step %0d, pass of %0d cycles, bound %0d", name, step, worst_pass, pass_max);
        mismatches++;
      end
      if (worst_pass > worst) worst = worst_pass;
    end
    $display("%s: steps 1 to %0d, %0d tap checks in all, longest pass %0d cycles", name,
             ACQ_STEP_MAX, tap_checks, worst);
    if (tap_errors != errors_before) mismatches++;
    $display("%s %s", (mismatches == 0) ? "PASS" : "FAIL", name);
    if (mismatches != 0) errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Hypothesis count changed between searches on the snapshot just searched
  // ---------------------------------------------------------------------------
  // Runs after a case of 32 hypotheses whose peak lies in the first group. One
  // group must give that peak in one pass per bin, three groups three passes
  // per bin, and the case's own count every result of the model again.
  localparam int HYP_GROUP = 16;

  task automatic search_again(input logic [31:0] hyp_count, input logic [31:0] bin_count,
                              input string name, ref int mismatches);
    logic [31:0] value;
    logic        err;
    reg_write(ACQ_HYP_COUNT, hyp_count, err);
    if (err) mismatches++;
    passes_seen = 0;
    reg_write(ACQ_CMD, ACQ_START, err);
    if (err) begin
      $display("%s: START refused for %0d hypotheses", name, hyp_count);
      mismatches++;
      return;
    end
    do begin
      repeat (POLL_GAP) @(posedge clk);
      #1;
      reg_read(ACQ_STATUS, value, err);
    end while (value[2:0] == ACQ_SEARCHING);
    if (value[2:0] != ACQ_DONE) mismatches++;
    if (passes_seen != (hyp_count + HYP_GROUP - 1) / HYP_GROUP * bin_count) begin
      $display("%s: %0d hypotheses in %0d passes, expected %0d", name, hyp_count, passes_seen,
               (hyp_count + HYP_GROUP - 1) / HYP_GROUP * bin_count);
      mismatches++;
    end
  endtask

  task automatic hyp_change(input string dir, input string name);
    int unsigned        offsets    [$];
    logic        [31:0] values     [$];
    int unsigned        expect_ofs [$];
    logic        [31:0] expect_val [$];
    logic        [31:0] value;
    logic        [31:0] ctrl;
    logic        [31:0] hyp_count;
    logic        [31:0] bin_count;
    logic               err;
    int                 mismatches;

    mismatches = 0;
    ctrl       = '0;
    hyp_count  = '0;
    bin_count  = '0;
    if (!read_pairs(
            {dir, "/regs.txt"}, offsets, values
        ) || !read_pairs(
            {dir, "/expect.txt"}, expect_ofs, expect_val
        )) begin
      $display("FAIL %s (case files missing or unparsed)", name);
      errors++;
      return;
    end
    foreach (offsets[i]) begin
      if (offsets[i] == ACQ_CTRL) ctrl = values[i];
      if (offsets[i] == ACQ_HYP_COUNT) hyp_count = values[i][15:0];
      if (offsets[i] == ACQ_DOPP_COUNT) bin_count = values[i][7:0];
    end
    if (hyp_count != 2 * HYP_GROUP) begin
      $display("FAIL %s (case has %0d hypotheses, not %0d)", name, hyp_count, 2 * HYP_GROUP);
      errors++;
      return;
    end
    reg_write(ACQ_CTRL, ctrl & ~32'h3, err);
    if (err) mismatches++;

    // one group keeps the peak of the first
    search_again(HYP_GROUP, bin_count, name, mismatches);
    foreach (expect_ofs[i]) begin
      if (expect_ofs[i] inside {ACQ_PEAK_POWER_LO, ACQ_PEAK_POWER_HI, ACQ_PEAK_BIN, ACQ_PEAK_HYP})
      begin
        reg_read(expect_ofs[i], value, err);
        if (err || value !== expect_val[i]) begin
          $display("%s: one group, register %03x reads %08x, expected %08x", name, expect_ofs[i],
                   value, expect_val[i]);
          mismatches++;
        end
      end
    end

    // three groups, then the case's own two
    search_again(3 * HYP_GROUP, bin_count, name, mismatches);
    search_again(hyp_count, bin_count, name, mismatches);
    foreach (expect_ofs[i]) begin
      reg_read(expect_ofs[i], value, err);
      if (err || value !== expect_val[i]) begin
        $display("%s: register %03x reads %08x, expected %08x", name, expect_ofs[i], value,
                 expect_val[i]);
        mismatches++;
      end
    end
    $display("%s %s", (mismatches == 0) ? "PASS" : "FAIL", name);
    if (mismatches != 0) errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Case list
  // ---------------------------------------------------------------------------
  initial begin
    string list;
    string first_dir;
    string first_name;
    string memory_dir;
    string longest_dir;
    string dir;
    string name;
    int    fd;
    int    count;
    int    seed;

    errors = 0;
    count = 0;
    verbose = $test$plusargs("verbose");
    case_start = 0;
    case_limit = 100000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("cases=%s", list)) $fatal(1, "no +cases= list");
    fd = $fopen(list, "r");
    if (fd == 0) $fatal(1, "cannot open %s", list);
    while ($fscanf(
        fd, "%s %s", name, dir
    ) == 2) begin
      case_index = count;
      run_case(dir, name, MODE_VECTOR);
      if (name == "memory_code") memory_dir = dir;
      if (name == "memory_longest") longest_dir = dir;
      if (name == "bounds_step_ahead") step_sweep("step_sweep");
      if (name == "peak_first_hyp") hyp_change(dir, "hyp_count_change");
      if (count == 0) begin
        first_dir  = dir;
        first_name = name;
      end
      count++;
    end
    $fclose(fd);

    // directed runs on the first case of the list
    if (count > 0 && !$test$plusargs("vectors_only")) begin
      run_case(first_dir, {first_name, "_busy"}, MODE_BUSY);
      run_case(first_dir, {first_name, "_gap"}, MODE_GAP);
      run_case(first_dir, {first_name, "_overflow"}, MODE_OVERFLOW);
      run_case(first_dir, {first_name, "_abort"}, MODE_ABORT);
    end
    if (memory_dir != "") run_case(memory_dir, "memory_code_full_load", MODE_FULL_LOAD);
    if (longest_dir != "") run_case(longest_dir, "memory_longest_full_load", MODE_FULL_LOAD);
    if (count == 0) begin
      $display("FAIL no_cases");
      errors++;
    end
    $display("%s correlator_taps (%0d checks, %0d wrong)",
             (tap_errors == 0 && tap_checks > 0) ? "PASS" : "FAIL", tap_checks, tap_errors);
    if (tap_errors != 0 || tap_checks == 0) errors++;
    $finish;
  end

endmodule
