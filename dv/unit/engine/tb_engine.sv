// =============================================================================
// tb_engine.sv : engine unit testbench against the per-sample model
// =============================================================================
module tb_engine;
  import wb_pkg::*;
  import wb_cfg_pkg::*;
  import tb_engine_pkg::*;

  localparam int MAX_JOBS = 64;
  localparam int MAX_CYCLES = 600000;
  localparam int VISIT_LIMIT = 600;
  localparam int SETUP_LEAD = 16;
  localparam int MAX_BUBBLES = 4;
  localparam int MAX_LAG = 420;
  localparam logic [BLK_IDX_W-1:0] BASE_BLK = 32'hFFFF_FE00;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  import "DPI-C" function void m_init(
    input int seed,
    input int code_words,
    input int num_arms
  );
  import "DPI-C" function int m_sample_word(
    input int band,
    input int blk
  );
  import "DPI-C" function void m_chan_cfg(
    input int id,
    input bit [27:0][31:0] fields
  );
  import "DPI-C" function void m_set_dyn(
    input int id,
    input int field,
    input int value
  );
  import "DPI-C" function int m_dyn(
    input int id,
    input int field
  );
  import "DPI-C" function void m_set_acc(
    input int id,
    input int arm,
    input int comp,
    input int value
  );
  import "DPI-C" function int m_acc(
    input int id,
    input int arm,
    input int comp
  );
  import "DPI-C" function void m_run(
    input int id,
    input int nblk
  );
  import "DPI-C" function int m_run_dump_blocks(input int id);
  import "DPI-C" function int m_last_block_dump(input int id);
  import "DPI-C" function int m_rec_count(
    input int id,
    input int stream
  );
  import "DPI-C" function int m_rec_field(
    input int id,
    input int stream,
    input int field
  );
  import "DPI-C" function void m_rec_pop(
    input int id,
    input int stream
  );
  import "DPI-C" function void m_meas_arm(
    input int id,
    input int blk,
    input int sample
  );
  import "DPI-C" function int m_meas_armed(input int id);
  import "DPI-C" function int m_next_prompt_block(
    input int id,
    input int max_blocks
  );
  import "DPI-C" function int m_meas_count(input int id);
  import "DPI-C" function int m_meas_field(
    input int id,
    input int field
  );
  import "DPI-C" function void m_meas_pop(input int id);
  import "DPI-C" function int m_cov(
    input int id,
    input int item
  );

  // ===========================================================================
  // Clock, reset and the unit under test
  // ===========================================================================
  logic clk;
  logic rst_n;
  logic refuse;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  wb_visit_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS)
  ) visit ();
  wb_ring_rd_if #(.NUM_BANDS(NUM_BANDS)) ring ();
  wb_coderam_if code ();
  wb_dump_if #(.NUM_ARMS(NUM_ARMS)) dump ();
  wb_meas_if #(.NUM_CHANNELS(NUM_CHANNELS)) meas ();

  wb_engine #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS),
      .CODE_SLOTS  (CODE_SLOTS)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .visit(visit),
      .ring (ring),
      .code (code),
      .dump (dump),
      .meas (meas.engine)
  );

  tb_engine_ring #(
      .NUM_BANDS(NUM_BANDS)
  ) u_ring (
      .clk (clk),
      .ring(ring)
  );

  tb_engine_code u_code (
      .clk   (clk),
      .rst_n (rst_n),
      .refuse(refuse || forced_slot),
      .code  (code)
  );

  // ===========================================================================
  // Forced code RAM slots of the host and the fill
  // ===========================================================================
  // With +code_stress the engine loses every cycle that the code RAM rule can
  // give away: a host slot in every fifth cycle, the fastest that the AHB
  // slave presents code RAM accesses, and a fill slot after each 16 cycles
  // that the fill has waited.
  localparam int HOST_SPACING = 5;
  localparam int FILL_WAIT = 16;

  bit code_stress;
  int host_phase;
  int fill_wait;
  bit host_slot;
  bit fill_slot;
  bit forced_slot;

  assign host_slot   = code_stress && (host_phase == 0);
  assign fill_slot   = code_stress && (fill_wait >= FILL_WAIT) && !host_slot;
  assign forced_slot = host_slot || fill_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_phase <= 0;
      fill_wait  <= 0;
    end else begin
      host_phase <= (host_phase == HOST_SPACING - 1) ? 0 : host_phase + 1;
      if (fill_slot || (!code.req && !host_slot)) fill_wait <= 0;
      else fill_wait <= fill_wait + 1;
    end
  end

  // ===========================================================================
  // Running code windows: no chip from a word that has not arrived
  // ===========================================================================
  int window_dry;
  int window_uses;
  int run_wait    [2];
  int run_wait_max[2];

  function automatic bit window_dry_now(input bit issue, input bit run_en, input bit v1,
                                        input bit v2, input int pos1, input int pos2,
                                        input int fill0, input int fill1);
    bit need1;
    bit need2;
    need1 = (pos1 >= fill0) || (pos2 == fill0) || ((pos2 > fill0) && (fill1 > 1));
    need2 = (pos2 > fill0) && (fill1 <= 1);
    return issue && run_en && ((need1 && !v1) || (need2 && !v2));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_code_gen.u_track_window.issue && dut.u_code_gen.u_track_window.run_en)
        window_uses++;
      if (window_dry_now(
              dut.u_code_gen.u_track_window.issue,
              dut.u_code_gen.u_track_window.run_en,
              dut.u_code_gen.u_track_window.v1,
              dut.u_code_gen.u_track_window.v2,
              int'(dut.u_code_gen.u_track_window.pos1),
              int'(dut.u_code_gen.u_track_window.pos2),
              int'(dut.u_code_gen.u_track_window.fill0),
              int'(dut.u_code_gen.u_track_window.fill1)
          ) || window_dry_now(
              dut.u_code_gen.u_data_window.issue,
              dut.u_code_gen.u_data_window.run_en,
              dut.u_code_gen.u_data_window.v1,
              dut.u_code_gen.u_data_window.v2,
              int'(dut.u_code_gen.u_data_window.pos1),
              int'(dut.u_code_gen.u_data_window.pos2),
              int'(dut.u_code_gen.u_data_window.fill0),
              int'(dut.u_code_gen.u_data_window.fill1)
          )) begin
        window_dry++;
      end

      // cycles a running window's read has waited for its grant
      run_wait[0] = dut.u_code_gen.track_run_req && !dut.u_code_gen.track_run_gnt ?
          run_wait[0] + 1 : 0;
      run_wait[1] = dut.u_code_gen.data_run_req && !dut.u_code_gen.data_run_gnt ?
          run_wait[1] + 1 : 0;
      for (int w = 0; w < 2; w++) if (run_wait[w] > run_wait_max[w]) run_wait_max[w] = run_wait[w];
    end
  end

  // ===========================================================================
  // Jobs in flight
  // ===========================================================================
  tb_rng                    sched;

  job_t                     jobs        [           $];
  int                       job_ch      [    MAX_JOBS];
  int                       job_done    [    MAX_JOBS];
  bit                       job_started [    MAX_JOBS];
  bit                       job_inflight[    MAX_JOBS];
  bit                       job_finished[    MAX_JOBS];
  dyn_row_t                 job_dyn     [    MAX_JOBS];
  logic     [ACC_ROW_W-1:0] job_acc     [    MAX_JOBS];
  rec_t                     job_pending [    MAX_JOBS] [$];
  rec_t                     job_history [    MAX_JOBS] [$];
  int                       chan_job    [NUM_CHANNELS];
  bit                       job_stale   [    MAX_JOBS];

  function automatic int unsigned rnd();
    return sched.rnd();
  endfunction

  function automatic int unsigned rnd_range(input int unsigned lo, input int unsigned hi);
    return sched.rnd_range(lo, hi);
  endfunction

  // ===========================================================================
  // Measurements: one index m at a time, several channels armed for it
  // ===========================================================================
  typedef struct {
    logic                  code_valid;
    logic [CHIP_W-1:0]     chip;
    logic [FRAC_W-1:0]     frac;
    logic [SEC_IDX_W-1:0]  sec_idx;
    logic [PRIM_CNT_W-1:0] prim_cnt;
    logic [CYCLE_W-1:0]    cycles;
    logic [PHASE_W-1:0]    phase;
  } meas_t;

  meas_t                     job_meas            [MAX_JOBS][$];
  tb_rng                     meas_rng;
  logic   [NUM_CHANNELS-1:0] pending;
  int                        n_meas_armed;
  int                        n_meas_rounds;
  int                        n_meas_records;
  int                        n_meas_rate_changes;

  // jobs measured on a just-wrapped carrier phase: 0 before the ARM, 1 armed, 2 recorded
  localparam int WRAP_REACH = 200;
  logic   [ BLK_IDX_W-1:0]   wrap_blk            [MAX_JOBS];
  int                        wrap_state          [MAX_JOBS];
  int                        n_wrap_records;
  int                        n_wrap_inside;

  // ===========================================================================
  // Checks and counters
  // ===========================================================================
  int                        errors;
  int                        checks;
  longint                    cycle;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 20) begin
      $display("[%0d] ERROR %s", cycle, msg);
    end
  endfunction

  function automatic void expect_eq(input string what, input longint got, input longint want);
    checks++;
    if (got != want) begin
      fail($sformatf("%s: got %0h, expected %0h", what, got, want));
    end
  endfunction

  // ===========================================================================
  // Visits in acceptance order
  // ===========================================================================
  typedef struct {
    int                   ch;
    int                   job;
    logic [BLK_IDX_W-1:0] pos;
    int                   granted;
    longint               accept_cycle;
    longint               first_cycle;
    longint               last_cycle;
    int                   blocks;
    bit                   ended;
    bit                   stopped;
    bit                   reload;
  } visit_t;

  visit_t                 visits           [           $];
  int                     issue_idx;
  int                     end_idx;
  int                     n_zero_visits;
  int                     n_stopped_visits;
  int                     n_dump_visits;
  int                     n_full_visits;
  int                     n_reload_visits;

  // ===========================================================================
  // Scheduler and head
  // ===========================================================================
  logic   [BLK_IDX_W-1:0] head;
  int                     rr;
  int                     next_job;
  int                     stop_hold        [NUM_CHANNELS];
  bit                     presenting;
  bit                     accept_pending;

  function automatic int job_lag(input int jid);
    return int'(head - job_dyn[jid].blk_pos);
  endfunction

  task automatic send_cfg(input int jid);
    job_t j;
    bit [27:0][31:0] f;
    j = jobs[jid];
    f = '0;
    f[0] = 32'(j.cfg.code_len);
    f[1] = 32'(j.cfg.code_src);
    f[2] = 32'(j.cfg.boc_en);
    f[3] = 32'(j.cfg.sec_en);
    f[4] = 32'(j.cfg.data_en);
    f[5] = 32'(j.cfg.lfsr_a_taps);
    f[6] = 32'(j.cfg.lfsr_a_out);
    f[7] = 32'(j.cfg.lfsr_a_init);
    f[8] = 32'(j.cfg.lfsr_a_short);
    f[9] = 32'(j.cfg.lfsr_b_taps);
    f[10] = 32'(j.cfg.lfsr_b_out);
    f[11] = 32'(j.cfg.lfsr_b_init);
    f[12] = 32'(j.cfg.lfsr_b_short);
    f[13] = 32'(j.cfg.lfsr_b2_init);
    f[14] = 32'(j.cfg.track_slot);
    f[15] = 32'(j.cfg.data_slot);
    f[16] = 32'(j.cfg.el_spacing);
    f[17] = 32'(j.cfg.vv_spacing);
    f[18] = 32'(j.cfg.track_len);
    f[19] = 32'(j.cfg.data_len);
    f[20] = 32'(j.rate.band);
    f[21] = j.rate.carr_freq;
    f[22] = j.rate.code_rate;
    f[23] = 32'(j.sec.sec_len);
    f[24] = j.sec.sec_chips[31:0];
    f[25] = j.sec.sec_chips[63:32];
    f[26] = j.sec.sec_chips[95:64];
    f[27] = j.sec.sec_chips[127:96];
    m_chan_cfg(jid, f);
  endtask

  task automatic start_job(input int jid, input int ch);
    job_t j;
    j                = jobs[jid];
    job_ch[jid]      = ch;
    chan_job[ch]     = jid;
    job_started[jid] = 1'b1;
    job_dyn[jid]     = j.dyn;
    job_acc[jid]     = j.acc;
    if (j.twin >= 0 && job_started[j.twin]) begin
      job_dyn[jid].blk_pos = job_dyn[j.twin].blk_pos - BLK_IDX_W'(job_done[j.twin]);
    end else begin
      job_dyn[jid].blk_pos = head - BLK_IDX_W'(j.lag);
    end

    // A few jobs start with a code part left in the row and are never armed,
    // so their first visit must drop it.
    job_stale[jid]               = (meas_rng.rnd() % 6 == 0);
    if (j.wrap_sample >= 0) begin
      job_stale[jid] = 1'b0;
      wrap_blk[jid]  = job_dyn[jid].blk_pos + BLK_IDX_W'(j.wrap_ahead);
    end
    job_dyn[jid].meas_code_valid = job_stale[jid];
    job_dyn[jid].meas_chip       = CHIP_W'(meas_rng.rnd());
    job_dyn[jid].meas_frac       = meas_rng.rnd();
    job_dyn[jid].meas_sec_idx    = SEC_IDX_W'(meas_rng.rnd());

    send_cfg(jid);
    for (int n = 0; n < NUM_FIELDS; n++) begin
      m_set_dyn(jid, n, int'(dyn_field(job_dyn[jid], n)));
    end
    for (int a = 0; a < NUM_ARMS; a++) begin
      for (int c = 0; c < 2; c++) begin
        m_set_acc(jid, a, c, int'({{8{j.acc[(2*a+c)*ACC_W+ACC_W-1]}}, j.acc[(2*a+c)*ACC_W+:ACC_W]
                  }));
      end
    end
  endtask

  function automatic int pick_nblk(input int jid);
    int room;
    int n;
    room = job_lag(jid);
    if (jobs[jid].blocks - job_done[jid] < room) room = jobs[jid].blocks - job_done[jid];
    if (room > VISIT_MAX) room = VISIT_MAX;
    case (jobs[jid].mode)
      MODE_LONG:  n = room;
      MODE_SHORT: n = int'(rnd_range(1, 6));
      default: begin
        case (rnd() % 10)
          0, 1, 2, 3: n = room;
          4, 5:       n = int'(rnd_range(1, 4));
          default:    n = int'(rnd_range(1, VISIT_MAX));
        endcase
      end
    endcase
    if (n > room) n = room;
    if (wrap_guarded(jid)) begin
      if (wrap_state[jid] == 0 && n > wrap_distance(jid) - 4) n = wrap_distance(jid) - 4;
      if (wrap_state[jid] == 1 && n == wrap_distance(jid)) n = (n > 1) ? n - 1 : 2;
    end
    return n;
  endfunction

  // ===========================================================================
  // Index on a just-wrapped carrier phase
  // ===========================================================================
  function automatic bit wrap_guarded(input int jid);
    return jid >= 0 && jobs[jid].wrap_sample >= 0 && wrap_state[jid] < 2;
  endfunction

  function automatic int wrap_distance(input int jid);
    return int'(wrap_blk[jid] - job_dyn[jid].blk_pos);
  endfunction

  // Until its ARM the job stops four blocks short of MEAS_BLK, so the ARM
  // cannot come too late. After it no visit may start at MEAS_BLK, because
  // the wrap is held only from a block before in the same visit.
  function automatic bit wrap_waits(input int jid);
    if (!wrap_guarded(jid)) return 1'b0;
    if (wrap_state[jid] == 0) return wrap_distance(jid) <= 4;
    return wrap_distance(jid) == 1 && job_lag(jid) < 2;
  endfunction

  // ===========================================================================
  // Visit end: compare with the model
  // ===========================================================================
  task automatic check_end(input visit_t v);
    int jid;
    int nblk;
    dyn_row_t d;
    logic [BLK_IDX_W-1:0] last_blk;
    logic [BLK_IDX_W-1:0] next_pos;
    jid  = v.job;
    nblk = int'(visit.end_nblk);
    d    = visit.end_dyn;

    expect_eq("end_ch", longint'(visit.end_ch), longint'(v.ch));
    expect_eq("end_nblk vs issued blocks", longint'(nblk), longint'(v.blocks));
    if (nblk > v.granted) fail("visit issued more blocks than granted");
    if (!visit.end_stopped && !visit.end_track_dump && nblk != v.granted) begin
      fail($sformatf(
           "job %s: visit ended early after %0d of %0d blocks", jobs[jid].name, nblk, v.granted));
    end

    m_run(jid, nblk);
    expect_eq("dump blocks in visit", longint'(m_run_dump_blocks(jid)),
              longint'(visit.end_track_dump));
    expect_eq("last block dump", longint'(m_last_block_dump(jid)), longint'(visit.end_track_dump));
    last_blk = v.pos + BLK_IDX_W'(nblk - 1);
    next_pos = v.pos + BLK_IDX_W'(nblk);
    if (visit.end_track_dump) begin
      expect_eq("end_dump_blk", longint'(visit.end_dump_blk), longint'(last_blk));
      n_dump_visits++;
    end
    if (visit.end_stopped) n_stopped_visits++;
    if (nblk == 0) n_zero_visits++;
    if (!visit.end_stopped && !visit.end_track_dump) n_full_visits++;

    // records of the visit
    for (int s = 0; s < 2; s++) begin
      int want;
      int got;
      want = m_rec_count(jid, s);
      got  = 0;
      for (int n = 0; n < job_pending[jid].size(); n++) begin
        if (job_pending[jid][n].data == s[0]) got++;
      end
      expect_eq($sformatf("job %s stream %0d record count", jobs[jid].name, s), longint'(got),
                longint'(want));
    end
    while (job_pending[jid].size() > 0) begin
      rec_t r;
      int   s;
      int   arms;
      r = job_pending[jid].pop_front();
      s = int'(r.data);
      if (m_rec_count(jid, s) == 0) break;
      arms = r.data ? 1 : TRACK_ARMS;
      expect_eq($sformatf("job %s rec seq", jobs[jid].name), longint'(r.seq), longint'(m_rec_field(
                jid, s, 0)));
      expect_eq($sformatf("job %s rec blk", jobs[jid].name), longint'(r.blk),
                longint'(unsigned'(m_rec_field(jid, s, 1))));
      expect_eq($sformatf("job %s rec ofs", jobs[jid].name), longint'(r.ofs), longint'(m_rec_field(
                jid, s, 2)));
      for (int a = 0; a < arms; a++) begin
        for (int c = 0; c < 2; c++) begin
          expect_eq($sformatf(
                    "job %s stream %0d blk %0h arm %0d comp %0d", jobs[jid].name, s, r.blk, a, c),
                    longint'(r.vals[(2*a+c)*ACC_W+:ACC_W]), longint'(m_rec_field(
                    jid, s, 3 + 2 * a + c)));
        end
      end
      m_rec_pop(jid, s);
    end
    for (int s = 0; s < 2; s++) begin
      while (m_rec_count(jid, s) > 0) m_rec_pop(jid, s);
    end

    // measurement records of the visit
    if (wrap_guarded(jid) && wrap_state[jid] == 1 && job_meas[jid].size() > 0) begin
      wrap_state[jid] = 2;
      n_wrap_records++;
      if (int'(wrap_blk[jid] - v.pos) >= 1 && int'(wrap_blk[jid] - v.pos) < nblk) n_wrap_inside++;
    end
    expect_eq($sformatf("job %s measurement record count", jobs[jid].name),
              longint'(job_meas[jid].size()), longint'(m_meas_count(jid)));
    while (job_meas[jid].size() > 0 && m_meas_count(
        jid
    ) > 0) begin
      meas_t r;
      r = job_meas[jid].pop_front();
      expect_eq($sformatf("job %s meas code valid", jobs[jid].name), longint'(r.code_valid),
                longint'(m_meas_field(jid, 6)));
      expect_eq($sformatf("job %s meas chip", jobs[jid].name), longint'(r.chip),
                longint'(unsigned'(m_meas_field(jid, 0))));
      expect_eq($sformatf("job %s meas frac", jobs[jid].name), longint'(r.frac),
                longint'(unsigned'(m_meas_field(jid, 1))));
      expect_eq($sformatf("job %s meas sec_idx", jobs[jid].name), longint'(r.sec_idx),
                longint'(unsigned'(m_meas_field(jid, 2))));
      expect_eq($sformatf("job %s meas prim_cnt", jobs[jid].name), longint'(r.prim_cnt),
                longint'(unsigned'(m_meas_field(jid, 3))));
      expect_eq($sformatf("job %s meas cycles", jobs[jid].name), longint'(r.cycles),
                longint'(unsigned'(m_meas_field(jid, 4))));
      expect_eq($sformatf("job %s meas phase", jobs[jid].name), longint'(r.phase),
                longint'(unsigned'(m_meas_field(jid, 5))));
      n_meas_records++;
      m_meas_pop(jid);
    end
    job_meas[jid].delete();
    while (m_meas_count(jid) > 0) m_meas_pop(jid);

    // final dynamic row and accumulators
    for (int n = 0; n < NUM_FIELDS; n++) begin
      expect_eq($sformatf("job %s %s", jobs[jid].name, field_name(n)), longint'(dyn_field(d, n)),
                longint'(unsigned'(m_dyn(jid, n))));
    end
    for (int a = 0; a < NUM_ARMS; a++) begin
      for (int c = 0; c < 2; c++) begin
        expect_eq($sformatf("job %s acc arm %0d comp %0d", jobs[jid].name, a, c),
                  longint'(visit.end_acc[(2*a+c)*ACC_W+:ACC_W]), longint'(m_acc(jid, a, c)));
      end
    end
    expect_eq("end blk_pos", longint'(d.blk_pos), longint'(next_pos));

    job_dyn[jid] = d;
    job_acc[jid] = visit.end_acc;
    job_done[jid] += nblk;
    job_inflight[jid] = 1'b0;

    // The rate changes at a dump that falls between the code part and the
    // record, so the code part must keep the rate of the visit that took it.
    if (visit.end_track_dump && m_meas_armed(jid) != 0 && d.meas_code_valid && !has_twin(jid)) begin
      jobs[jid].rate.carr_freq = meas_rng.rnd();
      jobs[jid].rate.code_rate = jobs[jid].rate.code_rate ^ (meas_rng.rnd() & 32'h0000_FFFF);
      if (jobs[jid].rate.code_rate > CODE_RATE_MAX) jobs[jid].rate.code_rate = CODE_RATE_MAX;
      send_cfg(jid);
      n_meas_rate_changes++;
    end
  endtask

  function automatic bit has_twin(input int jid);
    if (jobs[jid].twin >= 0) return 1'b1;
    foreach (jobs[other]) if (jobs[other].twin == jid) return 1'b1;
    return 1'b0;
  endfunction

  // ===========================================================================
  // Arming: a new index m once no channel is pending
  // ===========================================================================
  task automatic arm_meas();
    int                   cand   [$];
    int                   pick;
    logic [BLK_IDX_W-1:0] blk;
    logic [          2:0] sample;
    bit                   hold;

    // a guarded job is armed alone, and no other index is armed while it comes near
    hold = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      int jid;
      jid = chan_job[ch];
      if (wrap_guarded(jid) && wrap_state[jid] == 0) begin
        if (wrap_distance(jid) <= WRAP_REACH) hold = 1'b1;
        if (pending == '0 && !job_inflight[jid] && wrap_distance(jid) >= 4
            && wrap_distance(jid) <= 80) begin
          meas.blk     = wrap_blk[jid];
          meas.sample  = 3'(jobs[jid].wrap_sample);
          pending[ch]  = 1'b1;
          meas.pending = pending;
          m_meas_arm(jid, int'(wrap_blk[jid]), jobs[jid].wrap_sample);
          n_meas_armed++;
          wrap_state[jid] = 1;
          return;
        end
      end
    end
    if (hold) return;

    if (pending != '0 || meas_rng.rnd() % 8 != 0) return;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      int jid;
      jid = chan_job[ch];
      if (jid >= 0 && !job_inflight[jid] && !job_stale[jid] && !wrap_guarded(jid)
          && job_done[jid] < jobs[jid].blocks) begin
        cand.push_back(ch);
      end
    end
    if (cand.size() == 0) return;
    pick   = cand[meas_rng.rnd_range(0, cand.size() - 1)];
    blk    = job_dyn[chan_job[pick]].blk_pos + BLK_IDX_W'(meas_rng.rnd_range(4, 24));
    sample = 3'(n_meas_rounds);
    n_meas_rounds++;
    // now and then m is the last sample of a block that holds a prompt epoch
    if (meas_rng.rnd() % 3 == 0) begin
      logic [BLK_IDX_W-1:0] epoch_blk;
      epoch_blk = BLK_IDX_W'(m_next_prompt_block(chan_job[pick], 80));
      if (int'(epoch_blk - job_dyn[chan_job[pick]].blk_pos) >= 4) begin
        blk    = epoch_blk;
        sample = 3'd7;
      end
    end
    meas.blk    = blk;
    meas.sample = sample;
    foreach (cand[n]) begin
      int jid;
      int ahead;
      jid   = chan_job[cand[n]];
      ahead = int'(blk - job_dyn[jid].blk_pos);
      if (ahead >= 4 && ahead <= 80 && job_done[jid] + ahead + 1 <= jobs[jid].blocks) begin
        pending[cand[n]] = 1'b1;
        m_meas_arm(jid, int'(blk), int'(sample));
        n_meas_armed++;
      end
    end
    meas.pending = pending;
  endtask

  // ===========================================================================
  // Cycle loop: sample outputs and drive inputs between clock edges
  // ===========================================================================
  tb_engine_jobs builder;
  int seed;
  int bubble_pairs;
  int bubble_max;
  int bubble_hist[8];
  int setup_min;
  int setup_max;

  task automatic drive_idle();
    visit.start_valid = 1'b0;
    visit.stop_mask   = '0;
    refuse            = 1'b0;
  endtask

  task automatic advance_head();
    int max_lag;
    max_lag = 0;
    foreach (jobs[jid]) begin
      if (job_started[jid] && !job_finished[jid] && job_done[jid] < jobs[jid].blocks) begin
        if (job_lag(jid) > max_lag) max_lag = job_lag(jid);
      end
    end
    if (max_lag < MAX_LAG && rnd() % 4 != 0) begin
      for (int b = 0; b < NUM_BANDS; b++) begin
        u_ring.put(b, head, BLOCK_W'(m_sample_word(b, int'(head))));
      end
      head = head + 1'b1;
    end
    for (int b = 0; b < NUM_BANDS; b++) begin
      ring.head[b] = head;
    end
  endtask

  task automatic observe();
    // blocks issued
    if (visit.blk_valid) begin
      int v;
      // a visit's blocks are contiguous and visits issue in acceptance order
      v = issue_idx;
      while (v < visits.size() && !(visits[v].ch == int'(visit.blk_ch)
                                    && visits[v].pos + BLK_IDX_W'(visits[v].blocks) == visit.blk_idx
                                    && !visits[v].ended)) begin
        v++;
      end
      if (v >= visits.size()) begin
        fail($sformatf(
             "block %0h of channel %0d is not the next block of a visit in order",
             visit.blk_idx,
             visit.blk_ch
             ));
      end else begin
        issue_idx = v;
        if (visits[v].blocks == 0) visits[v].first_cycle = cycle;
        visits[v].last_cycle = cycle;
        visits[v].blocks++;
      end
    end

    // dump records
    if (dump.track_valid || dump.data_valid) begin
      int jid;
      jid = chan_job[dump.ch];
      if (!dump.ch_valid) fail("record without ch_valid");
      if (jid < 0) begin
        fail("record of an idle channel");
      end else begin
        if (dump.track_valid) begin
          rec_t r;
          r.data = 1'b0;
          r.seq  = dump.track_hdr.seq;
          r.blk  = dump.track_hdr.blk;
          r.ofs  = dump.track_hdr.offset;
          r.vals = dump.track_vals;
          job_pending[jid].push_back(r);
          job_history[jid].push_back(r);
        end
        if (dump.data_valid) begin
          rec_t r;
          r.data = 1'b1;
          r.seq  = dump.data_hdr.seq;
          r.blk  = dump.data_hdr.blk;
          r.ofs  = dump.data_hdr.offset;
          r.vals = TRACK_W'(dump.data_vals);
          job_pending[jid].push_back(r);
          job_history[jid].push_back(r);
        end
      end
    end

    // measurement events
    if (meas.code_valid) begin
      checks++;
      if (!pending[meas.code_ch])
        fail($sformatf("code part latched for channel %0d without pending", meas.code_ch));
    end
    if (meas.rec_valid) begin
      int    jid;
      meas_t r;
      jid = chan_job[meas.rec_ch];
      checks++;
      if (!pending[meas.rec_ch] || jid < 0) begin
        fail($sformatf("measurement record of channel %0d without pending", meas.rec_ch));
      end else begin
        r.code_valid = meas.rec_code_valid;
        r.chip       = meas.rec_chip;
        r.frac       = meas.rec_frac;
        r.sec_idx    = meas.rec_sec_idx;
        r.prim_cnt   = meas.rec_prim_cnt;
        r.cycles     = meas.rec_cycles;
        r.phase      = meas.rec_phase;
        job_meas[jid].push_back(r);
      end
      pending[meas.rec_ch] = 1'b0;
      meas.pending = pending;
    end

    // visit ends, in order
    if (visit.end_valid) begin
      if (end_idx >= visits.size()) begin
        fail("end without a visit");
      end else begin
        visits[end_idx].ended   = 1'b1;
        visits[end_idx].stopped = visit.end_stopped;
        check_end(visits[end_idx]);
        end_idx++;
      end
    end
  endtask

  task automatic schedule();
    int jid;
    // the context seen ready at the last falling edge was taken at the rising edge
    if (accept_pending) begin
      visit_t v;
      jid            = chan_job[visit.start_ch];
      v.ch           = int'(visit.start_ch);
      v.job          = jid;
      v.pos          = visit.start_dyn.blk_pos;
      v.granted      = int'(visit.start_nblk);
      v.accept_cycle = cycle;
      v.first_cycle  = -1;
      v.last_cycle   = -1;
      v.blocks       = 0;
      v.ended        = 1'b0;
      v.stopped      = 1'b0;
      v.reload       = (visit.start_cfg.code_src == CODE_SRC_MEMORY) && !visit.start_dyn.buf_valid;
      visits.push_back(v);
      if (v.reload) n_reload_visits++;
      job_inflight[jid] = 1'b1;
      presenting        = 1'b0;
      accept_pending    = 1'b0;
      if (rnd() % 60 == 0 && !wrap_guarded(jid)) stop_hold[visit.start_ch] = int'(rnd_range(4, 12));
    end

    // release finished jobs and start new ones
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      jid = chan_job[ch];
      if (jid >= 0 && !job_inflight[jid] && job_done[jid] >= jobs[jid].blocks) begin
        job_finished[jid] = 1'b1;
        chan_job[ch]      = -1;
        jid               = -1;
      end
      if (jid < 0 && next_job < jobs.size()) begin
        start_job(next_job, ch);
        next_job++;
      end
    end

    // next context
    if (!presenting) begin
      for (int k = 0; k < NUM_CHANNELS; k++) begin
        int ch;
        ch  = (rr + k) % NUM_CHANNELS;
        jid = chan_job[ch];
        if (jid >= 0 && !job_inflight[jid] && job_done[jid] < jobs[jid].blocks && job_lag(
                jid
            ) > 0 && !wrap_waits(jid) && rnd() % 8 != 0) begin
          visit.start_ch   = CH_W'(ch);
          visit.start_nblk = VISIT_CNT_W'(pick_nblk(jid));
          visit.start_cfg  = jobs[jid].cfg;
          visit.start_rate = jobs[jid].rate;
          visit.start_sec  = jobs[jid].sec;
          visit.start_dyn  = job_dyn[jid];
          visit.start_acc  = job_acc[jid];
          if (jobs[jid].cfg.code_src == CODE_SRC_MEMORY && rnd() % 12 == 0) begin
            visit.start_dyn.buf_valid = 1'b0;
          end
          presenting = 1'b1;
          rr         = ch + 1;
          break;
        end
      end
    end
    visit.start_valid = presenting;
    accept_pending    = presenting && visit.start_ready;

    // disable requests on channels in flight
    if (rnd() % 150 == 0) begin
      int ch;
      ch = int'(rnd_range(0, NUM_CHANNELS - 1));
      if (chan_job[ch] >= 0 && job_inflight[chan_job[ch]] && !wrap_guarded(chan_job[ch])) begin
        stop_hold[ch] = int'(rnd_range(1, 3));
      end
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      visit.stop_mask[ch] = stop_hold[ch] > 0;
      if (stop_hold[ch] > 0) stop_hold[ch]--;
    end

    refuse = (rnd() % 10 == 0) && !code_stress;
  endtask

  // ===========================================================================
  // Final checks
  // ===========================================================================
  function automatic int cov_sum(input string prefix, input int item);
    int total;
    total = 0;
    foreach (jobs[jid]) begin
      if (prefix == "" || jobs[jid].name.substr(0, prefix.len() - 1) == prefix) begin
        total += m_cov(jid, item);
      end
    end
    return total;
  endfunction

  task automatic cover_check(input string what, input bit ok);
    checks++;
    if (!ok) begin
      fail($sformatf("coverage: %s", what));
    end else begin
      $display("  covered: %s", what);
    end
  endtask

  task automatic final_checks();
    // bubbles between back-to-back visits
    for (int v = 1; v < visits.size(); v++) begin
      visit_t p;
      visit_t n;
      p = visits[v-1];
      n = visits[v];
      if (p.blocks > 0 && n.blocks > 0 && !p.stopped && !n.stopped
          && n.accept_cycle + SETUP_LEAD <= p.last_cycle) begin
        longint gap;
        gap = n.first_cycle - p.last_cycle - 1;
        bubble_pairs++;
        if (gap > bubble_max) bubble_max = int'(gap);
        bubble_hist[(gap>7)?7 : int'(gap)]++;
        if (gap > MAX_BUBBLES) begin
          fail($sformatf("%0d idle issue cycles between visits %0d and %0d", gap, v - 1, v));
        end
      end
      if (n.blocks > 0 && p.blocks > 0 && !p.stopped && p.last_cycle < n.accept_cycle) begin
        int lat;
        lat = int'(n.first_cycle - n.accept_cycle);
        if (!n.reload && lat < setup_min) setup_min = lat;
        if (!n.reload && lat > setup_max) setup_max = lat;
      end
    end
    $display("  visits %0d, back-to-back pairs measured %0d, most idle issue cycles %0d",
             visits.size(), bubble_pairs, bubble_max);
    $display("  idle cycles histogram 0..7+: %0d %0d %0d %0d %0d %0d %0d %0d", bubble_hist[0],
             bubble_hist[1], bubble_hist[2], bubble_hist[3], bubble_hist[4], bubble_hist[5],
             bubble_hist[6], bubble_hist[7]);
    $display("  setup latency from accept to first block, idle engine: %0d to %0d cycles",
             setup_min, setup_max);
    cover_check("back-to-back visits measured", bubble_pairs >= 100);

    // code windows against the forced slots
    $display("  code windows: %0d chip uses from a missing word in %0d running uses", window_dry,
             window_uses);
    $display("  running window read waited at most %0d cycles (tracking), %0d (data)",
             run_wait_max[0], run_wait_max[1]);
    expect_eq("chips taken from a code word not yet read", longint'(window_dry), 0);
    if (code_stress) begin
      expect_eq("idle issue cycles between back-to-back visits", longint'(bubble_max), 1);
    end

    // identical records from long and short visits
    foreach (jobs[jid]) begin
      if (jobs[jid].twin > jid) begin
        int t;
        t = jobs[jid].twin;
        expect_eq("split twin record count", longint'(job_history[jid].size()),
                  longint'(job_history[t].size()));
        for (int n = 0; n < job_history[jid].size() && n < job_history[t].size(); n++) begin
          checks++;
          if (job_history[jid][n] != job_history[t][n]) fail($sformatf("split twin record %0d", n));
        end
        cover_check("split visits give the records of long visits", job_history[jid].size() > 20);
      end
    end

    cover_check("prompt epoch dump on sample 0", cov_sum("epoch_first", 0) > 5);
    cover_check("prompt epoch dump on sample 7", cov_sum("epoch_last", 7) > 5);
    for (int i = 0; i < 8; i++) begin
      cover_check($sformatf("dump at offset %0d", i), cov_sum("", i) > 0);
    end
    cover_check("dump period of 256 samples", cov_sum("doppler", 16) > 3);
    cover_check("dump period stretched to 257 samples", cov_sum("doppler", 17) > 3);
    cover_check("accumulator wrap", cov_sum("acc_wrap", 18) > 0);
    cover_check("LFSR A short cycle at 8190", cov_sum("lfsr_short", 19) > 0);
    cover_check("LFSR code wrap", cov_sum("lfsr_short", 21) > 0);
    cover_check("memory code across two slots", cov_sum("mem_", 22) > 0);
    cover_check("memory code last word", cov_sum("mem_", 23) > 0);
    cover_check("block jumping over a one-chip last word", cov_sum("mem_", 24) > 0);
    cover_check("data records", (NUM_ARMS == 3) || (cov_sum("", 26) > 10));
    for (int s = 1; s <= 16; s++) begin
      cover_check($sformatf("spacing %0d with dumps", s), cov_sum($sformatf("spacing_%0d", s), 25
                  ) >= 4);
    end
    cover_check("visits ended by a tracking dump", n_dump_visits > 50);
    cover_check("visits ended by their grant", n_full_visits > 50);
    cover_check("visits ended by a stop", n_stopped_visits > 5);
    cover_check("visits stopped before their first block", n_zero_visits > 2);
    cover_check("memory code buffers reloaded", n_reload_visits > 5);

    // measurement latch
    $display("  measurements armed %0d, records %0d, rate changes between the parts %0d",
             n_meas_armed, n_meas_records, n_meas_rate_changes);
    expect_eq("measurement records of every armed channel", longint'(n_meas_records),
              longint'(n_meas_armed));
    expect_eq("pending flags left at the end", longint'(pending != '0), 0);
    for (int i = 0; i < 8; i++) begin
      cover_check($sformatf("code part at leading offset %0d", i), cov_sum("", 27 + i) > 0);
      cover_check($sformatf("record at sample %0d", i), cov_sum("", 35 + i) > 0);
    end
    cover_check("code part and record in different visits", cov_sum("", 43) > 5);
    cover_check("code part and record in one block", cov_sum("", 44) > 5);
    cover_check("record in the first block of a visit", cov_sum("", 45) > 5);
    cover_check("record in the last block of a visit", cov_sum("", 46) > 5);
    cover_check("record on a dump block", cov_sum("", 47) > 0);
    cover_check("record after a prompt epoch of its block", cov_sum("", 48) > 0);
    cover_check("dump between code part and record", cov_sum("", 49) > 0);
    cover_check("rate change between code part and record", n_meas_rate_changes > 0);
    cover_check("stale code part dropped", cov_sum("", 50) > 0);

    // each guarded job measured once on its just-wrapped phase, after the first block of a visit
    begin
      int wrap_jobs;
      wrap_jobs = 0;
      foreach (jobs[jid]) if (jobs[jid].wrap_sample >= 0) wrap_jobs++;
      $display("  just-wrapped carrier phase: %0d jobs, %0d records, %0d inside a visit", wrap_jobs,
               n_wrap_records, n_wrap_inside);
      expect_eq("records on a just-wrapped carrier phase", longint'(n_wrap_records),
                longint'(wrap_jobs));
      expect_eq("of them after the first block of a visit", longint'(n_wrap_inside),
                longint'(wrap_jobs));
      cover_check("jobs on a just-wrapped carrier phase", wrap_jobs > 0);
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    code_stress = $test$plusargs("code_stress");
    window_dry = 0;
    window_uses = 0;
    run_wait = '{default: 0};
    run_wait_max = '{default: 0};
    sched = new(seed, 64'hC2B2_AE3D_27D4_EB4F);
    builder = new(seed);
    meas_rng = new(seed, 64'h5851_F42D_4C95_7F2D);
    pending = '0;
    meas.blk = '0;
    meas.sample = '0;
    meas.pending = '0;
    n_meas_armed = 0;
    n_meas_rounds = 0;
    n_meas_records = 0;
    n_meas_rate_changes = 0;
    n_wrap_records = 0;
    n_wrap_inside = 0;
    foreach (wrap_state[jid]) wrap_state[jid] = 0;
    m_init(seed, CODE_SLOTS * SLOT_WORDS, NUM_ARMS);
    errors         = 0;
    checks         = 0;
    cycle          = 0;
    issue_idx      = 0;
    end_idx        = 0;
    bubble_max     = 0;
    bubble_pairs   = 0;
    setup_min      = 1000;
    setup_max      = 0;
    next_job       = 0;
    rr             = 0;
    presenting     = 1'b0;
    accept_pending = 1'b0;
    head           = BASE_BLK;
    foreach (chan_job[ch]) chan_job[ch] = -1;
    foreach (stop_hold[ch]) stop_hold[ch] = 0;
    for (int n = 0; n < MAX_JOBS; n++) begin
      job_ch[n]       = -1;
      job_done[n]     = 0;
      job_started[n]  = 1'b0;
      job_inflight[n] = 1'b0;
      job_finished[n] = 1'b0;
    end
    builder.build(jobs);
    if (jobs.size() > MAX_JOBS) $fatal(1, "too many jobs");

    // fill the ring so the first jobs can lag behind the head
    for (int n = 0; n < 320; n++) begin
      for (int b = 0; b < NUM_BANDS; b++)
      u_ring.put(b, head, BLOCK_W'(m_sample_word(b, int'(head))));
      head = head + 1'b1;
    end
    for (int b = 0; b < NUM_BANDS; b++) ring.head[b] = head;

    rst_n = 1'b0;
    drive_idle();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      cycle++;
      observe();
      advance_head();
      schedule();
      arm_meas();
      if (next_job >= jobs.size()) begin
        bit all_done;
        all_done = 1'b1;
        foreach (jobs[jid]) if (!job_finished[jid]) all_done = 1'b0;
        if (all_done && end_idx == visits.size()) break;
      end
      for (int v = end_idx; v < visits.size() && v < end_idx + 4; v++) begin
        if (cycle - visits[v].accept_cycle > VISIT_LIMIT) begin
          fail($sformatf(
               "visit %0d of channel %0d has not ended after %0d cycles",
               v,
               visits[v].ch,
               VISIT_LIMIT
               ));
          $fatal(1, "watchdog");
        end
      end
      if (cycle > MAX_CYCLES) begin
        fail("cycle watchdog expired");
        break;
      end
    end

    $display("unit_engine (%0d arms, %0d channels, seed %0d%s): %0d cycles", NUM_ARMS,
             NUM_CHANNELS, seed, code_stress ? ", forced code RAM slots" : "", cycle);
    final_checks();
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) begin
      $display("unit_engine: PASS");
      $finish;
    end else begin
      $display("unit_engine: FAIL");
      $fatal(1, "unit_engine failed");
    end
  end

endmodule
