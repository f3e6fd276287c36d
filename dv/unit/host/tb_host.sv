// =============================================================================
// tb_host.sv : host interface unit testbench
// =============================================================================
`timescale 1ns / 1ps

module tb_host
  import wb_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_ARMS     = 6,
    parameter int NUM_BANDS    = 2,
    parameter int CODE_SLOTS   = 36
);

  localparam int HALF_PERIOD = 5;
  localparam int WATCHDOG = 300000;

  // Wait states of an access to a target that answers in the cycle after its
  // request, from the interface specification, section 11
  localparam int ROUTED_READ_WAITS = 2;
  localparam int ROUTED_WRITE_WAITS = 3;
  localparam int CHECKED_WRITE_WAITS = 3;

  // bounds of the wait-state table for the accesses answered at once
  localparam int BOUND_GLOBAL_WRITE = 3;
  localparam int BOUND_READY_READ = 2;
  localparam int BOUND_READY_WRITE = 3;
  localparam int BOUND_MEAS_READ = 2;
  localparam int BOUND_MEAS_WRITE = 3;

  // register offsets, from the register map
  localparam int A_ID = 'h000;
  localparam int A_BUILD = 'h004;
  localparam int A_CTRL = 'h008;
  localparam int A_BAND_STATUS = 'h00c;
  localparam int A_HEAD_L1 = 'h010;
  localparam int A_HEAD_L5 = 'h014;
  localparam int A_THRESHOLD = 'h018;
  localparam int A_WORST_LAG = 'h01c;
  localparam int A_IRQ_STATUS = 'h020;
  localparam int A_IRQ_MASK = 'h024;
  localparam int A_ADC_STATUS = 'h028;
  localparam int A_ACTIVE_LO = 'h030;
  localparam int A_ACTIVE_HI = 'h034;
  localparam int A_READY_FIRST = 'h040;
  localparam int A_READY_LAST = 'h04c;
  localparam int A_IF_L1 = 'h050;
  localparam int A_IF_L5 = 'h054;

  localparam logic [1:0] HTRANS_IDLE = 2'b00;
  localparam logic [1:0] HTRANS_BUSY = 2'b01;
  localparam logic [1:0] HTRANS_NONSEQ = 2'b10;
  localparam logic [1:0] HTRANS_SEQ = 2'b11;

  // targets
  localparam int T_NONE = 0;
  localparam int T_GLOBAL = 1;
  localparam int T_CHECKED = 2;
  localparam int T_CHAN = 3;
  localparam int T_RESULTS = 4;
  localparam int T_CODE = 5;
  localparam int T_IDLE = 6;
  localparam int T_MEAS = 7;
  localparam int T_ACQ = 8;
  localparam int TARGETS = 9;
  localparam int SLAVES = 5;

  // ---------------------------------------------------------------------------
  // Clock, DUT and slaves
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n;
  logic        HSEL;
  logic [31:0] HADDR;
  logic [ 1:0] HTRANS;
  logic        HWRITE;
  logic [ 2:0] HSIZE;
  logic [ 2:0] HBURST;
  logic [ 3:0] HPROT;
  logic [31:0] HWDATA;
  logic        HREADYOUT;
  logic        HRESP;
  logic [31:0] HRDATA;
  logic        irq_result;
  logic        irq_meas;
  logic        irq_acq;
  logic        irq_error;

  wb_csr_if #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANDS   (NUM_BANDS)
  ) csr ();
  wb_reg_if chan ();
  wb_reg_if results ();
  wb_reg_if code ();
  wb_reg_if meas ();
  wb_reg_if acq ();

  wb_host #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_ARMS    (NUM_ARMS),
      .NUM_BANDS   (NUM_BANDS),
      .CODE_SLOTS  (CODE_SLOTS)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .HSEL      (HSEL),
      .HADDR     (HADDR),
      .HTRANS    (HTRANS),
      .HWRITE    (HWRITE),
      .HSIZE     (HSIZE),
      .HBURST    (HBURST),
      .HPROT     (HPROT),
      .HWDATA    (HWDATA),
      .HREADY    (HREADYOUT),
      .HREADYOUT (HREADYOUT),
      .HRESP     (HRESP),
      .HRDATA    (HRDATA),
      .csr       (csr.host),
      .chan      (chan.master),
      .results   (results.master),
      .code      (code.master),
      .meas      (meas.master),
      .acq       (acq.master),
      .irq_result(irq_result),
      .irq_meas  (irq_meas),
      .irq_acq   (irq_acq),
      .irq_error (irq_error)
  );

  int max_latency;
  int latency[SLAVES];
  int protocol_errors[SLAVES];
  int protocol_seen[SLAVES];

  tb_reg_slave #(
      .SALT(1)
  ) u_chan (
      .clk            (clk),
      .rst_n          (rst_n),
      .max_latency    (max_latency),
      .latency        (latency[0]),
      .protocol_errors(protocol_errors[0]),
      .regs           (chan.slave)
  );

  tb_reg_slave #(
      .SALT(2)
  ) u_results (
      .clk            (clk),
      .rst_n          (rst_n),
      .max_latency    (max_latency),
      .latency        (latency[1]),
      .protocol_errors(protocol_errors[1]),
      .regs           (results.slave)
  );

  tb_reg_slave #(
      .SALT(3)
  ) u_code (
      .clk            (clk),
      .rst_n          (rst_n),
      .max_latency    (max_latency),
      .latency        (latency[2]),
      .protocol_errors(protocol_errors[2]),
      .regs           (code.slave)
  );

  tb_reg_slave #(
      .SALT(4)
  ) u_meas (
      .clk            (clk),
      .rst_n          (rst_n),
      .max_latency    (max_latency),
      .latency        (latency[3]),
      .protocol_errors(protocol_errors[3]),
      .regs           (meas.slave)
  );

  tb_reg_slave #(
      .SALT(5)
  ) u_acq (
      .clk            (clk),
      .rst_n          (rst_n),
      .max_latency    (max_latency),
      .latency        (latency[4]),
      .protocol_errors(protocol_errors[4]),
      .regs           (acq.slave)
  );

  always #(HALF_PERIOD) clk = !clk;

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          run;
    logic [1:0]  fmt_l1;
    logic [1:0]  fmt_l5;
    logic [3:0]  band_status;
    logic [6:0]  threshold;
    logic [3:0]  irq_status;
    logic [3:0]  irq_mask;
    logic [31:0] if_l1;
    logic [31:0] if_l5;
  } model_t;

  model_t m;
  logic [3:0] irq_after[longint];

  // CAPTURE_READY as the last rising edge saw it, which gates the run sent to
  // capture
  bit ready_at_edge;

  always @(posedge clk) ready_at_edge = csr.capture_ready;

  function automatic model_t model_reset_value();
    model_t r;
    r.run         = 1'b0;
    r.fmt_l1      = 2'd0;
    r.fmt_l5      = 2'd0;
    r.band_status = '0;
    r.threshold   = 7'd32;
    r.irq_status  = '0;
    r.irq_mask    = '0;
    r.if_l1       = '0;
    r.if_l5       = '0;
    return r;
  endfunction

  // Target of an access, from the address map.
  function automatic int target_of(logic [31:0] addr, bit write);
    int offset;
    int ch;
    int page;
    offset = int'(addr[17:0]);
    if (offset < 'h1_0000) begin
      case (offset)
        A_ID, A_BUILD, A_BAND_STATUS, A_HEAD_L1, A_HEAD_L5, A_WORST_LAG, A_IRQ_STATUS, A_IRQ_MASK,
            A_ADC_STATUS, A_ACTIVE_LO, A_ACTIVE_HI, A_IF_L1, A_IF_L5:
        return T_GLOBAL;
        A_CTRL, A_THRESHOLD: return write ? T_CHECKED : T_GLOBAL;
        'h040, 'h044, 'h048, 'h04c: return T_RESULTS;
        default: return T_NONE;
      endcase
    end
    if (offset < 'h2_0000) begin
      ch   = (offset - 'h1_0000) / 'h400;
      page = (offset - 'h1_0000) % 'h400;
      if (ch >= NUM_CHANNELS) return T_NONE;
      if (page < 'h200) return T_CHAN;
      if (page < 'h280) return T_RESULTS;
      if (page < 'h300 && NUM_ARMS == 6) return T_RESULTS;
      return T_NONE;
    end
    if (offset < 'h2_0000 + 4 * 128 * CODE_SLOTS) return T_CODE;
    if (offset < 'h3_0000) return T_NONE;
    if (offset < 'h3_4000) return T_MEAS;
    if (offset < 'h3_8000) return T_ACQ;
    return T_NONE;
  endfunction

  function automatic logic [31:0] global_value(int offset);
    case (offset)
      A_ID:          return 32'h5742_0100;
      A_BUILD:       return (CODE_SLOTS << 16) | (NUM_BANDS << 12) | (NUM_ARMS << 8) | NUM_CHANNELS;
      A_CTRL:        return {27'd0, m.fmt_l5, m.fmt_l1, m.run};
      A_BAND_STATUS: return {28'd0, m.band_status};
      A_HEAD_L1:     return csr.head[0];
      A_HEAD_L5:     return (NUM_BANDS > 1) ? head_l5() : 32'd0;
      A_THRESHOLD:   return {25'd0, m.threshold};
      A_WORST_LAG:   return {19'd0, worst_lag_read()};
      A_IRQ_STATUS:  return {28'd0, m.irq_status};
      A_IRQ_MASK:    return {28'd0, m.irq_mask};
      A_ADC_STATUS:  return {31'd0, csr.capture_ready};
      A_ACTIVE_LO:   return active_word(0);
      A_ACTIVE_HI:   return active_word(1);
      A_IF_L1:       return m.if_l1;
      A_IF_L5:       return m.if_l5;
      default:       return 32'hdead_beef;
    endcase
  endfunction

  // A read in the data phase of a clear gets the lag that the clear loads.
  function automatic logic [12:0] worst_lag_read();
    return worst_lag_writes.exists(cycle) ? csr.worst_lag_sample : csr.worst_lag;
  endfunction

  function automatic logic [31:0] head_l5();
    logic [NUM_BANDS*32-1:0] heads;
    heads = csr.head;
    return heads[NUM_BANDS*32-1-:32];
  endfunction

  function automatic logic [31:0] active_word(int high);
    logic [63:0] all;
    all = 64'(csr.active);
    return high ? all[63:32] : all[31:0];
  endfunction

  // Checked writes: formats 0 to 2, RUN only while capture is ready, threshold
  // 1 to 64. A test changes the ready bit only while the bus is idle.
  function automatic bit write_ok(int offset, logic [31:0] data);
    if (offset == A_CTRL)
      return data[2:1] != 2'd3 && data[4:3] != 2'd3 && (!data[0] || csr.capture_ready);
    if (offset == A_THRESHOLD) return data[6:0] >= 1 && data[6:0] <= 64;
    return 1'b1;
  endfunction

  int worst_lag_writes[longint];

  function automatic void model_write(int offset, logic [31:0] data);
    case (offset)
      A_CTRL: begin
        m.run    = data[0];
        m.fmt_l1 = data[2:1];
        m.fmt_l5 = (NUM_BANDS > 1) ? data[4:3] : 2'd0;
      end
      A_THRESHOLD:   m.threshold = data[6:0];
      A_BAND_STATUS: m.band_status &= ~data[3:0];
      A_IRQ_STATUS:  m.irq_status &= ~data[3:0];
      A_IRQ_MASK:    m.irq_mask = data[3:0];
      A_WORST_LAG:   worst_lag_writes[cycle] = 1;
      A_IF_L1:       m.if_l1 = data;
      A_IF_L5:       if (NUM_BANDS > 1) m.if_l5 = data;
      default:       ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Master
  // ---------------------------------------------------------------------------
  typedef struct {
    longint      id;
    int          gap;
    logic [31:0] addr;
    bit          write;
    logic [31:0] wdata;
    logic [2:0]  size;
    logic [1:0]  trans;
    logic [2:0]  burst;
    int          target;
    logic [31:0] expect_rdata;
  } xfer_t;

  typedef struct {
    bit          error;
    logic [31:0] rdata;
    int          waits;
  } outcome_t;

  typedef struct {
    bit          write;
    logic [31:0] addr;
    logic [31:0] wdata;
    logic [31:0] rdata;
    bit          err;
    int          latency;
  } served_t;

  xfer_t           pending       [      $];
  outcome_t        outcome       [longint];
  served_t         served        [ SLAVES] [$];
  longint          next_id;
  longint          cycle;

  xfer_t           address_phase;
  bit              address_valid;
  xfer_t           data_phase;
  bit              data_valid;
  int              data_waits;
  bit              hready_prev;
  bit              hresp_prev;
  int              gap_left;

  int              errors;
  int              reset_left;
  bit              reset_junk;
  bit              events_on;
  bit              meet_on;
  int              meet_irq;
  int              meet_band;
  int              meet_lag;
  logic     [ 3:0] meet_bits     [longint];
  logic     [12:0] meet_lag_value[longint];
  int              max_waits     [TARGETS];

  function automatic void fail(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  function automatic bit form_ok(xfer_t x);
    return x.size == 3'b010 && x.addr[1:0] == 2'b00;
  endfunction

  function automatic int expected_kind(xfer_t x);
    if (x.trans[1] == 1'b0) return T_IDLE;
    if (!form_ok(x)) return T_NONE;
    return target_of(x.addr, x.write);
  endfunction

  // Check a finished data phase against the model and the slave log.
  function automatic void finish(xfer_t x, bit error, logic [31:0] rdata, int waits);
    int      kind;
    int      slave;
    served_t s;
    int      expect_waits;
    bit      expect_error;

    kind = x.target;
    outcome[x.id] = '{error, rdata, waits};
    if (waits > max_waits[kind]) max_waits[kind] = waits;
    case (kind)
      T_CHAN:    slave = 0;
      T_RESULTS: slave = 1;
      T_CODE:    slave = 2;
      T_MEAS:    slave = 3;
      T_ACQ:     slave = 4;
      default:   slave = -1;
    endcase
    for (int k = 0; k < SLAVES; k++) begin
      if (k != slave && served[k].size() != 0) begin
        fail($sformatf("slave %0d accessed by transfer to %h", k, x.addr));
        served[k].delete();
      end
    end

    case (kind)
      T_IDLE: begin
        if (error || waits != 0) fail("IDLE or BUSY transfer not a zero-wait OKAY");
      end
      T_NONE: begin
        if (!error || waits != 0) fail($sformatf("%h: expected a zero-wait ERROR", x.addr));
      end
      T_GLOBAL: begin
        if (error || waits != 0) fail($sformatf("%h: global access not a zero-wait OKAY", x.addr));
        if (!x.write && rdata !== x.expect_rdata) begin
          fail($sformatf("%h read %h, expected %h", x.addr, rdata, x.expect_rdata));
        end
        if (x.write && !error) model_write(int'(x.addr[17:0]), x.wdata);
      end
      T_CHECKED: begin
        expect_error = !write_ok(int'(x.addr[17:0]), x.wdata);
        if (error != expect_error || waits != CHECKED_WRITE_WAITS) begin
          fail($sformatf("%h <= %h: error %0b waits %0d", x.addr, x.wdata, error, waits));
        end
        if (!error) model_write(int'(x.addr[17:0]), x.wdata);
      end
      default: begin
        if (served[slave].size() != 1) begin
          fail($sformatf("%h: slave %0d served %0d accesses", x.addr, slave, served[slave].size()));
          served[slave].delete();
        end else begin
          s = served[slave].pop_front();
          expect_waits = (x.write ? ROUTED_WRITE_WAITS : ROUTED_READ_WAITS) + s.latency;
          if (s.addr != {14'd0, x.addr[17:0]} || s.write != x.write
              || (x.write && s.wdata != x.wdata)) begin
            fail($sformatf("%h: slave saw %0b %h %h", x.addr, s.write, s.addr, s.wdata));
          end
          if (error != s.err || waits != expect_waits) begin
            fail($sformatf(
                 "%h: error %0b waits %0d, expected %0b and %0d",
                 x.addr,
                 error,
                 waits,
                 s.err,
                 expect_waits
                 ));
          end
          if (!x.write && !error && rdata !== s.rdata) fail($sformatf("%h: read data", x.addr));
        end
      end
    endcase
  endfunction

  task automatic drive_idle();
    HSEL   = ($urandom_range(3) == 0);
    HADDR  = $urandom();
    HTRANS = HTRANS_IDLE;
    HWRITE = $urandom_range(1);
    HSIZE  = 3'b010;
    HBURST = 3'b000;
    HPROT  = $urandom();
  endtask

  task automatic drive_address(xfer_t x);
    HSEL   = 1'b1;
    HADDR  = x.addr;
    HTRANS = x.trans;
    HWRITE = x.write;
    HSIZE  = x.size;
    HBURST = x.burst;
    HPROT  = $urandom();
  endtask

  // ---------------------------------------------------------------------------
  // Events timed to a write
  // ---------------------------------------------------------------------------
  // Called in the data phase of a global write, before the events of the
  // cycle are driven. Each bit that the write clears is also set by its event
  // in the same cycle, with probability 3/4, and a WORST_LAG clear meets a
  // new lag sample.
  function automatic void meet_events(xfer_t x);
    logic [3:0] bits;
    bits = '0;
    if (x.target != T_GLOBAL) return;
    case (int'(x.addr[17:0]))
      A_IRQ_STATUS: begin
        for (int b = 0; b < 4; b++) bits[b] = x.wdata[b] && ($urandom_range(3) != 0);
        ev_result = bits[0];
        ev_meas   = bits[1];
        ev_acq    = bits[2];
        if (bits[3]) begin
          case ($urandom_range(
              3
          ))
            0: ev_overflow[$urandom_range(NUM_BANDS-1)] = 1'b1;
            1: ev_gap[$urandom_range(NUM_BANDS-1)] = 1'b1;
            2: ev_overrun = 1'b1;
            default: ev_acq_error = 1'b1;
          endcase
        end
        meet_irq += $countones(bits);
      end
      A_BAND_STATUS: begin
        for (int b = 0; b < 2 * NUM_BANDS; b++) bits[b] = x.wdata[b] && ($urandom_range(3) != 0);
        for (int b = 0; b < NUM_BANDS; b++) begin
          ev_overflow[b] = bits[2*b];
          ev_gap[b]      = bits[2*b+1];
        end
        meet_band += $countones(bits);
      end
      A_WORST_LAG: begin
        csr.worst_lag_sample = csr.worst_lag + 13'd1 + 13'($urandom_range(200));
        meet_lag_value[x.id] = csr.worst_lag_sample;
        meet_lag++;
      end
      default: ;
    endcase
    meet_bits[x.id] = bits;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle process
  // ---------------------------------------------------------------------------
  // Everything is driven and sampled at the falling edge, so the values seen
  // here are the ones the rising edge at the end of this cycle will take.
  logic [NUM_BANDS-1:0] ev_overflow;
  logic [NUM_BANDS-1:0] ev_gap;
  logic                 ev_overrun;
  logic                 ev_result;
  logic                 ev_meas;
  logic                 ev_acq;
  logic                 ev_acq_error;

  function automatic void clear_events();
    ev_overflow  = '0;
    ev_gap       = '0;
    ev_overrun   = 1'b0;
    ev_result    = 1'b0;
    ev_meas      = 1'b0;
    ev_acq       = 1'b0;
    ev_acq_error = 1'b0;
  endfunction

  function automatic void drive_events();
    csr.ev_overflow  = ev_overflow;
    csr.ev_gap       = ev_gap;
    csr.ev_overrun   = ev_overrun;
    csr.ev_result    = ev_result;
    csr.ev_meas      = ev_meas;
    csr.ev_acq       = ev_acq;
    csr.ev_acq_error = ev_acq_error;
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);

    // interrupts follow the status of two cycles back, or the reset of the
    // last cycle
    if (cycle > 3) begin
      logic [3:0] irq_expect;
      irq_expect = irq_after.exists(cycle - 2) ? irq_after[cycle-2] : 4'd0;
      if (!rst_n) irq_expect = 4'd0;
      if ({irq_error, irq_acq, irq_meas, irq_result} !== irq_expect) begin
        fail($sformatf("irq %b, expected %b", {irq_error, irq_acq, irq_meas, irq_result}, irq_expect
             ));
      end
    end

    // reset
    if (reset_left > 0) begin
      if (!rst_n && (HREADYOUT !== 1'b1 || HRESP !== 1'b0 || HRDATA !== '0)) begin
        fail("AHB outputs not idle in reset");
      end
      rst_n = 1'b0;
      reset_left--;
      m             = model_reset_value();
      address_valid = 1'b0;
      data_valid    = 1'b0;
      hready_prev   = 1'b1;
      for (int k = 0; k < SLAVES; k++) served[k].delete();
      clear_events();
      // transfers in reset must be ignored
      HSEL             = reset_junk;
      HTRANS           = reset_junk ? HTRANS_NONSEQ : HTRANS_IDLE;
      HWRITE           = 1'b1;
      HSIZE            = 3'b010;
      HADDR            = ($urandom_range(1) == 0) ? A_IRQ_MASK : 32'h1_0004;
      HWDATA           = 32'hffff_ffff;
      irq_after[cycle] = 4'd0;
      drive_events();
    end else begin
      rst_n = 1'b1;

      // status events
      clear_events();
      if (events_on) begin
        for (int b = 0; b < NUM_BANDS; b++) begin
          ev_overflow[b] = ($urandom_range(40) == 0);
          ev_gap[b]      = ($urandom_range(40) == 0);
        end
        ev_overrun   = ($urandom_range(60) == 0);
        ev_result    = ($urandom_range(10) == 0);
        ev_meas      = ($urandom_range(30) == 0);
        ev_acq       = ($urandom_range(30) == 0);
        ev_acq_error = ($urandom_range(80) == 0);
        if ($urandom_range(20) == 0) csr.head = {$urandom(), $urandom()};
        if ($urandom_range(20) == 0) csr.active = {$urandom(), $urandom()};
        if ($urandom_range(20) == 0) csr.worst_lag = $urandom();
        if ($urandom_range(3) == 0) csr.worst_lag_sample = $urandom();
      end
      if (meet_on && address_valid && hready_prev && address_phase.write)
        meet_events(address_phase);
      drive_events();
      // slave log
      for (int k = 0; k < SLAVES; k++) begin
        if (protocol_errors[k] > protocol_seen[k]) fail($sformatf("slave %0d protocol", k));
        protocol_seen[k] = protocol_errors[k];
      end
      if (chan.done)
        served[0].push_back('{chan.we, 32'(chan.addr), chan.wdata, chan.rdata, chan.err, latency[0]
                            });
      if (results.done)
        served[1].push_back('{results.we, 32'(results.addr), results.wdata, results.rdata,
                            results.err, latency[1]});
      if (code.done)
        served[2].push_back('{code.we, 32'(code.addr), code.wdata, code.rdata, code.err, latency[2]
                            });
      if (meas.done)
        served[3].push_back('{meas.we, 32'(meas.addr), meas.wdata, meas.rdata, meas.err, latency[3]
                            });
      if (acq.done)
        served[4].push_back('{acq.we, 32'(acq.addr), acq.wdata, acq.rdata, acq.err, latency[4]});

      // data phase
      if (address_valid && hready_prev) begin
        data_phase = address_phase;
        data_valid = 1'b1;
        data_waits = 0;
      end
      if (data_valid && data_phase.write) HWDATA = data_phase.wdata;
      else HWDATA = $urandom();
      if (data_valid) begin
        if (HRESP && HREADYOUT && !hresp_prev) fail("ERROR second cycle without the first");
        if (HREADYOUT) begin
          finish(data_phase, HRESP, HRDATA, data_waits);
          data_valid = 1'b0;
        end else if (!HRESP) begin
          data_waits++;
        end
      end

      // the lag clear goes out with the write
      if (csr.worst_lag_clr !== worst_lag_writes.exists(cycle)) fail("worst_lag_clr pulse");

      // events of this cycle win over a clear completing in it
      for (int b = 0; b < NUM_BANDS; b++) begin
        if (ev_overflow[b]) m.band_status[2*b] = 1'b1;
        if (ev_gap[b]) m.band_status[2*b+1] = 1'b1;
      end
      if (ev_result) m.irq_status[0] = 1'b1;
      if (ev_meas) m.irq_status[1] = 1'b1;
      if (ev_acq) m.irq_status[2] = 1'b1;
      if ((|ev_overflow) || (|ev_gap) || ev_overrun || ev_acq_error) m.irq_status[3] = 1'b1;

      // address phase
      if (!(address_valid && !hready_prev)) begin
        address_valid = 1'b0;
        if (gap_left > 0) begin
          gap_left--;
          drive_idle();
        end else if (pending.size() > 0) begin
          address_phase = pending.pop_front();
          address_phase.target = expected_kind(address_phase);
          address_valid = 1'b1;
          drive_address(address_phase);
          if (pending.size() > 0) gap_left = pending[0].gap;
        end else begin
          drive_idle();
        end
      end

      // a held address phase is taken in the last cycle it is held
      if (address_valid && address_phase.target == T_GLOBAL && !address_phase.write) begin
        address_phase.expect_rdata = global_value(int'(address_phase.addr[17:0]));
      end
      irq_after[cycle] = m.irq_status & m.irq_mask;

      // control outputs follow the model in the same cycle
      if (csr.run !== (m.run && ready_at_edge) || csr.threshold !== m.threshold || csr.fmt[0] !== m.fmt_l1
          || (NUM_BANDS > 1 && csr.fmt[NUM_BANDS-1] !== m.fmt_l5)) begin
        fail("control outputs differ from the model");
      end
    end
    hready_prev = HREADYOUT;
    hresp_prev  = HRESP;
  end

  // ---------------------------------------------------------------------------
  // Transfer helpers
  // ---------------------------------------------------------------------------
  function automatic longint push(logic [31:0] addr, bit write, logic [31:0] wdata,
                                  logic [2:0] size = 3'b010, logic [1:0] trans = HTRANS_NONSEQ,
                                  logic [2:0] burst = 3'b000, int gap = 0);
    xfer_t x;
    x.id    = next_id++;
    x.gap   = gap;
    x.addr  = addr;
    x.write = write;
    x.wdata = wdata;
    x.size  = size;
    x.trans = trans;
    x.burst = burst;
    if (pending.size() == 0 && !address_valid) gap_left = gap;
    pending.push_back(x);
    return x.id;
  endfunction

  task automatic drain();
    do @(posedge clk); while (pending.size() != 0 || address_valid || data_valid);
    @(posedge clk);
  endtask

  task automatic access (logic [31:0] addr, bit write, logic [31:0] wdata, output outcome_t result,
                         input logic [2:0] size = 3'b010);
    longint id;
    id = push(addr, write, wdata, size);
    drain();
    result = outcome[id];
  endtask

  // ---------------------------------------------------------------------------
  // Address pools
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] random_addr();
    logic [31:0] a;
    int          ch;
    ch = $urandom_range(NUM_CHANNELS + 1);
    case ($urandom_range(
        11
    ))
      0, 1:    a = 4 * $urandom_range(20);
      2:       a = 'h040 + 4 * $urandom_range(3);
      3, 4:    a = 'h1_0000 + ch * 'h400 + 4 * $urandom_range('h7f);
      5:       a = 'h1_0000 + ch * 'h400 + 'h200 + 4 * $urandom_range('h3f);
      6:       a = 'h1_0000 + ch * 'h400 + 'h300 + 4 * $urandom_range('h3f);
      7, 8:    a = 'h2_0000 + 4 * $urandom_range(4 * 128 * CODE_SLOTS / 4 + 200);
      9:       a = 'h3_0000 + 4 * $urandom_range('h3fff);
      10:      a = 4 * $urandom_range('h3fff);
      default: a = 'h2_8000 + 4 * $urandom_range('h1fff);
    endcase
    a[31:18] = $urandom();
    return a;
  endfunction

  function automatic logic [31:0] random_data(logic [31:0] addr);
    case ($urandom_range(
        3
    ))
      0:       return $urandom_range(127);
      1:       return $urandom_range(31);
      default: return $urandom();
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Test cases
  // ---------------------------------------------------------------------------
  int passed;
  int failed;

  task automatic verdict(string name, int errors_at_start);
    if (errors == errors_at_start) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // Read every global register, the model supplies the values.
  task automatic read_globals();
    for (int a = 0; a <= 'h28; a += 4) void'(push(a, 1'b0, '0));
    void'(push(A_ACTIVE_LO, 1'b0, '0));
    void'(push(A_ACTIVE_HI, 1'b0, '0));
    void'(push(A_IF_L1, 1'b0, '0));
    void'(push(A_IF_L5, 1'b0, '0));
    drain();
  endtask

  int global_writable[$] = '{
      A_CTRL,
      A_BAND_STATUS,
      A_THRESHOLD,
      A_WORST_LAG,
      A_IRQ_STATUS,
      A_IRQ_MASK,
      A_IF_L1,
      A_IF_L5
  };

  task automatic test_globals();
    int start;
    start = errors;
    max_latency = 0;
    read_globals();
    void'(push(A_IRQ_MASK, 1'b1, 32'hffff_ffff));
    void'(push(A_IRQ_MASK, 1'b0, '0));
    void'(push(A_CTRL, 1'b1, 32'h15));
    void'(push(A_CTRL, 1'b0, '0));
    void'(push(A_THRESHOLD, 1'b1, 64));
    void'(push(A_THRESHOLD, 1'b0, '0));
    void'(push(A_THRESHOLD, 1'b1, 1));
    void'(push(A_THRESHOLD, 1'b0, '0));
    void'(push(A_WORST_LAG, 1'b1, '0));
    void'(push(A_ID, 1'b1, 32'h1234_5678));
    void'(push(A_IF_L1, 1'b1, 32'h0a1b_2c3d));
    void'(push(A_IF_L5, 1'b1, 32'hf0e1_d2c3));
    void'(push(A_IF_L1, 1'b0, '0));
    void'(push(A_IF_L5, 1'b0, '0));
    drain();
    events_on = 1'b1;
    repeat (200) begin
      void'(
          push(4 * $urandom_range(10), $urandom_range(1), random_data(0), .gap($urandom_range(2))));
    end
    drain();

    // a read in the data phase of a write to the same register
    repeat (100) begin
      int offset;
      offset = global_writable[$urandom_range(global_writable.size()-1)];
      void'(push(offset, 1'b1, random_data(0), .gap($urandom_range(2))));
      void'(push(offset, 1'b0, '0));
    end
    drain();
    for (int k = 0; k < 100; k++) begin
      void'(push(A_IRQ_STATUS, 1'b0, '0));
      void'(push(A_IRQ_STATUS, 1'b1, $urandom()));
      void'(push(A_BAND_STATUS, 1'b1, $urandom()));
      void'(push(A_BAND_STATUS, 1'b0, '0));
    end
    drain();
    events_on = 1'b0;
    read_globals();
    verdict("globals", start);
  endtask

  // Every refused access answers ERROR and leaves every register and row
  // word as it was.
  task automatic test_errors();
    int              start;
    outcome_t        before_value;
    outcome_t        after_value;
    outcome_t        result;
    logic     [31:0] routed       [4];
    start = errors;
    max_latency = 3;
    routed[0] = 'h1_0004;
    routed[1] = 'h2_0010;
    routed[2] = 'h1_0000 + (NUM_CHANNELS - 1) * 'h400 + 'h40;
    routed[3] = 'h1_0000 + 'h138;
    foreach (routed[k]) begin
      access (routed[k], 1'b1, 32'hcafe_0000 + k, result);
      access (routed[k], 1'b0, '0, before_value);
      access (routed[k] + 1, 1'b1, 32'h1111_1111, result);
      if (!result.error) fail("unaligned write accepted");
      access (routed[k], 1'b1, 32'h2222_2222, result, 3'b001);
      if (!result.error) fail("halfword write accepted");
      access (routed[k], 1'b1, 32'h3333_3333, result, 3'b000);
      if (!result.error) fail("byte write accepted");
      access (routed[k], 1'b0, '0, after_value);
      if (after_value.rdata != before_value.rdata) fail("refused write changed a row word");
    end

    // a slave error on write stores nothing
    access ('h1_003c, 1'b0, '0, before_value);
    access ('h1_003c, 1'b1, 32'h4444_4444, result);
    if (!result.error) fail("slave error not passed on");
    access ('h1_003c, 1'b0, '0, after_value);
    if (after_value.rdata != before_value.rdata) fail("write refused by a slave changed data");

    // bad control values
    access (A_CTRL, 1'b1, 32'h0b, result);
    access (A_THRESHOLD, 1'b1, 17, result);
    for (int k = 0; k < 4; k++) begin
      access (A_CTRL, 1'b1, (k == 0) ? 32'h06 : (k == 1) ? 32'h18 : (k == 2) ? 32'h1f : 32'h07,
              result);
      if (!result.error) fail("format 3 accepted");
      access (A_THRESHOLD, 1'b1, (k == 0) ? 0 : (k == 1) ? 65 : (k == 2) ? 127 : 32'h80, result);
      if (!result.error) fail("threshold out of range accepted");
    end
    access (A_CTRL, 1'b1, 32'h1000_0004, result);
    if (result.error) fail("CTRL with unlisted bits refused");

    // unmapped and reserved
    access ('h3_8000, 1'b1, '1, result);
    access ('h3_c000, 1'b0, '0, result);
    access ('h3_fffc, 1'b1, '1, result);
    access ('h0_0058, 1'b0, '0, result);
    access ('h0_002c, 1'b1, '1, result);
    access ('h0_0100, 1'b0, '0, result);
    access ('h0_1000, 1'b1, '1, result);
    access ('h2_0000 + 4 * 128 * CODE_SLOTS, 1'b1, '1, result);
    access ('h2_8000, 1'b0, '0, result);
    access ('h1_0300, 1'b1, '1, result);
    if (NUM_CHANNELS < 64) access ('h1_0000 + NUM_CHANNELS * 'h400, 1'b1, '1, result);
    if (NUM_ARMS != 6) access ('h1_0280, 1'b0, '0, result);
    read_globals();
    verdict("errors", start);
  endtask

  // Pipelined random traffic over the whole map with random slave latency,
  // bursts, BUSY and IDLE transfers and status events.
  task automatic test_random(int count);
    int start;
    start = errors;
    events_on = 1'b1;
    max_latency = 6;
    for (int k = 0; k < count; k++) begin
      logic [31:0] addr;
      logic [ 2:0] size;
      addr = random_addr();
      size = ($urandom_range(15) == 0) ? 3'($urandom_range(2)) : 3'b010;
      if ($urandom_range(15) == 0) addr[1:0] = 2'($urandom_range(3));
      case ($urandom_range(
          9
      ))
        0: begin
          // incrementing burst with a BUSY beat
          for (int beat = 0; beat < 4; beat++) begin
            void'(push(
                addr + 4 * beat, 1'b0, '0, 3'b010, beat == 0 ? HTRANS_NONSEQ : HTRANS_SEQ, 3'b011, 0
            ));
            if (beat == 1) void'(push(addr + 8, 1'b0, '0, 3'b010, HTRANS_BUSY, 3'b011, 0));
          end
        end
        1: void'(push(addr, 1'b0, '0, 3'b010, HTRANS_IDLE, 3'b000, $urandom_range(2)));
        default: begin
          void'(push(
              addr,
              $urandom_range(
                  1
              ),
              random_data(
                  addr
              ),
              size,
              HTRANS_NONSEQ,
              3'b000,
              ($urandom_range(
                  1
              ) == 0) ? 0 : $urandom_range(
                  4)
          ));
        end
      endcase
    end
    drain();
    events_on = 1'b0;
    read_globals();
    verdict("random", start);
  endtask

  // Reset while a transfer waits on a slow slave, with transfers offered in
  // reset, and an access in the first cycle after reset.
  task automatic test_reset();
    int       start;
    longint   first_id;
    outcome_t result;
    start = errors;
    max_latency = 0;
    access (A_IRQ_MASK, 1'b1, 32'h5, result);
    access ('h1_0008, 1'b1, 32'h7777_0000, result);
    max_latency = 30;
    repeat (3) @(posedge clk);
    for (int round = 0; round < 4; round++) begin
      void'(push((round % 2) ? 32'h2_0040 : 32'h1_0010, round >= 2, 32'h0bad_0bad));
      repeat (4 + round) @(posedge clk);
      reset_junk = 1'b1;
      reset_left = 3;
      wait (reset_left == 0);
      // this address phase goes out in the first cycle after reset
      max_latency = 0;
      case (round)
        0: first_id = push(A_IRQ_MASK, 1'b0, '0);
        1: first_id = push('h1_0008, 1'b0, '0);
        2: first_id = push('h3_4010, 1'b1, 32'h0123_4567);
        default: first_id = push(A_THRESHOLD, 1'b1, 32'd9);
      endcase
      drain();
      if (!outcome.exists(first_id) || outcome[first_id].error) begin
        fail("first access after reset refused");
      end else if (round == 0 && outcome[first_id].rdata != 32'd0) begin
        fail("IRQ_MASK not reset");
      end else if (round == 1 && outcome[first_id].rdata != 32'h7777_0000) begin
        fail("first read after reset returned wrong data");
      end
      if (round == 3) begin
        access (A_THRESHOLD, 1'b0, '0, result);
        if (result.rdata != 32'd9) fail("first write after reset not taken");
      end
      access ('h1_0008, 1'b0, '0, result);
      if (result.error || result.rdata != 32'h7777_0000) fail("row word changed across reset");
      access ('h1_0004, 1'b0, '0, result);
      if (result.error || result.rdata == 32'hffff_ffff) fail("write offered in reset was taken");
      read_globals();
      max_latency = 30;
    end
    verdict("reset", start);
  endtask

  // RUN is refused while the FIFO handshake runs, and ADC_STATUS shows it.
  task automatic test_capture_ready();
    int       start;
    outcome_t result;
    start = errors;
    max_latency = 0;
    access (A_CTRL, 1'b1, 32'h0, result);
    @(negedge clk);
    csr.capture_ready = 1'b0;
    access (A_ADC_STATUS, 1'b0, '0, result);
    if (result.error || result.rdata != 32'd0) fail("ADC_STATUS not clear while not ready");
    access (A_CTRL, 1'b1, 32'h1, result);
    if (!result.error) fail("RUN accepted while not ready");
    access (A_CTRL, 1'b1, 32'h13, result);
    if (!result.error) fail("RUN with formats accepted while not ready");
    access (A_CTRL, 1'b0, '0, result);
    if (result.rdata != 32'd0) fail("refused RUN changed CTRL");
    access (A_CTRL, 1'b1, 32'h12, result);
    if (result.error) fail("format write without RUN refused while not ready");
    @(negedge clk);
    csr.capture_ready = 1'b1;
    access (A_ADC_STATUS, 1'b0, '0, result);
    if (result.error || result.rdata != 32'd1) fail("ADC_STATUS not set while ready");
    access (A_CTRL, 1'b1, 32'h1, result);
    if (result.error) fail("RUN refused while ready");

    // a RUN taken before the ready bit falls stays set and waits for it
    @(negedge clk);
    csr.capture_ready = 1'b0;
    @(negedge clk);
    if (csr.run !== 1'b0) fail("capture run still set with the ready bit clear");
    access (A_CTRL, 1'b0, '0, result);
    if (result.rdata != 32'd1) fail("RUN cleared by the ready bit");
    @(negedge clk);
    csr.capture_ready = 1'b1;
    @(negedge clk);
    if (csr.run !== 1'b1) fail("capture run not set one edge after the ready bit");
    access (A_CTRL, 1'b1, 32'h0, result);
    read_globals();
    verdict("capture_ready", start);
  endtask

  // Wait states of each access kind against the stated bounds.
  task automatic test_waits();
    int start;
    start = errors;
    for (int lat = 0; lat <= 4; lat++) begin
      max_latency = lat;
      repeat (10) begin
        void'(push('h1_0000 + 4 * $urandom_range(14), $urandom_range(1), $urandom()));
        void'(push('h2_0000 + 4 * $urandom_range(14), $urandom_range(1), $urandom()));
        void'(push('h1_0200, 1'b0, '0));
        void'(push(A_IRQ_STATUS, 1'b0, '0));
        void'(push(A_IRQ_MASK, 1'b1, $urandom()));
        void'(push(A_THRESHOLD, 1'b1, 1 + $urandom_range(63)));
        void'(push('h3_0000 + 4 * $urandom_range('hfff), $urandom_range(1), $urandom()));
        void'(push('h3_4000 + 4 * $urandom_range('hfff), $urandom_range(1), $urandom()));
      end
      drain();
    end
    verdict("waits", start);
  endtask

  // A write-one-to-clear of IRQ_STATUS or BAND_STATUS whose data phase meets
  // the event of the bits it clears leaves them set, for a read in that data
  // phase and for the reads after it. A WORST_LAG clear that meets a new lag
  // sample sends its clear in that cycle, and a read in its data phase
  // returns the new lag. The register itself is in the scheduler.
  task automatic test_w1c_meet();
    int     start;
    int     regs_met[3];
    longint writes  [$];
    longint reads   [$];
    start       = errors;
    max_latency = 0;
    meet_irq    = 0;
    meet_band   = 0;
    meet_lag    = 0;
    regs_met    = '{A_IRQ_STATUS, A_BAND_STATUS, A_WORST_LAG};
    meet_on     = 1'b1;
    repeat (300) begin
      int offset;
      offset = regs_met[$urandom_range(2)];
      writes.push_back(push(offset, 1'b1, 32'($urandom_range(1, 15)), .gap($urandom_range(2))));
      reads.push_back(push(offset, 1'b0, '0));
      if ($urandom_range(1) == 0) void'(push(offset, 1'b0, '0, .gap($urandom_range(1))));
    end
    drain();
    meet_on = 1'b0;

    foreach (writes[k]) begin
      logic [31:0] value;
      value = outcome[reads[k]].rdata;
      if (!meet_bits.exists(writes[k])) begin
        fail("write without events in its data phase");
      end else if (meet_lag_value.exists(writes[k])) begin
        if (value !== 32'(meet_lag_value[writes[k]])) fail("WORST_LAG read is not the new lag");
      end else if ((value[3:0] & meet_bits[writes[k]]) !== meet_bits[writes[k]]) begin
        fail($sformatf(
             "bits %b set with their clear read back as %b", meet_bits[writes[k]], value[3:0]));
      end
    end
    $display(
        "   clears meeting their event: IRQ_STATUS %0d bits, BAND_STATUS %0d bits, WORST_LAG %0d",
        meet_irq, meet_band, meet_lag);
    if (meet_irq == 0 || meet_band == 0 || meet_lag == 0) fail("a register saw no meeting");
    meet_bits.delete();
    meet_lag_value.delete();
    read_globals();
    verdict("w1c_meet", start);
  endtask

  // Accesses that a target used to answer in the cycle of the request now
  // take one cycle more. With targets that answer in the cycle after the
  // request, each kind must meet its bound of the wait-state table.
  task automatic test_bounds();
    int     start;
    longint ids   [$];
    int     bound [$];
    string  what  [$];
    start = errors;
    max_latency = 0;

    // each slave draws its next latency at an answer, so one access each
    // first
    void'(push(A_READY_FIRST, 1'b0, '0));
    void'(push('h3_0000, 1'b0, '0));
    drain();

    repeat (20) begin
      ids.push_back(push(A_THRESHOLD, 1'b1, 1 + $urandom_range(63), .gap($urandom_range(1))));
      bound.push_back(BOUND_GLOBAL_WRITE);
      what.push_back("global register write");
      ids.push_back(push(A_READY_FIRST + 4 * $urandom_range(3), 1'b0, '0, .gap($urandom_range(1))));
      bound.push_back(BOUND_READY_READ);
      what.push_back("ready register read");
      ids.push_back(
          push(A_READY_FIRST + 4 * $urandom_range(3), 1'b1, $urandom(), .gap($urandom_range(1))));
      bound.push_back(BOUND_READY_WRITE);
      what.push_back("ready register write");
      ids.push_back(push('h3_0000 + 4 * $urandom_range(3), 1'b0, '0, .gap($urandom_range(1))));
      bound.push_back(BOUND_MEAS_READ);
      what.push_back("measurement register read");
      ids.push_back(push('h3_0000 + 4 * $urandom_range(3), 1'b1, $urandom(), .gap($urandom_range(1))
                    ));
      bound.push_back(BOUND_MEAS_WRITE);
      what.push_back("measurement register write");
    end
    drain();
    foreach (ids[k]) begin
      if (!outcome.exists(ids[k])) fail({what[k], ": no outcome"});
      else if (outcome[ids[k]].waits > bound[k]) begin
        fail($sformatf("%s: %0d wait states, bound %0d", what[k], outcome[ids[k]].waits, bound[k]));
      end
    end
    verdict("bounds", start);
  endtask

  // A read whose address phase is the last cycle of a write's data phase
  // returns the written value, for every target.
  task automatic test_write_read();
    int            start;
    longint        reads [$];
    logic   [31:0] values[$];
    start = errors;
    for (int lat = 0; lat <= 3; lat++) begin
      max_latency = lat;
      repeat (20) begin
        logic [31:0] addr;
        logic [31:0] value;
        case ($urandom_range(
            6
        ))
          0: addr = 'h1_0000 + $urandom_range(NUM_CHANNELS - 1) * 'h400 + 4 * $urandom_range(13);
          1: addr = A_READY_FIRST + 4 * $urandom_range(3);
          2: addr = 'h2_0000 + 64 * $urandom_range(100) + 4 * $urandom_range(13);
          3: addr = 'h3_0000 + 64 * $urandom_range(100) + 4 * $urandom_range(13);
          4: addr = 'h3_4000 + 64 * $urandom_range(100) + 4 * $urandom_range(13);
          5: addr = A_THRESHOLD;
          default: addr = A_CTRL;
        endcase
        value = $urandom();
        if (addr == A_THRESHOLD) value = 1 + $urandom_range(63);
        if (addr == A_CTRL) value = {27'd0, 2'($urandom_range(2)), 2'($urandom_range(2)), 1'b0};
        if (addr == A_CTRL && NUM_BANDS == 1) value[4:3] = 2'd0;
        void'(push(addr, 1'b1, value, .gap($urandom_range(2))));
        reads.push_back(push(addr, 1'b0, '0));
        values.push_back(value);
      end
      drain();
    end
    foreach (reads[k]) begin
      if (outcome[reads[k]].error || outcome[reads[k]].rdata !== values[k]) begin
        fail($sformatf(
             "read after write returned %h, written %h", outcome[reads[k]].rdata, values[k]));
      end
    end
    verdict("write_read", start);
  endtask

  // Accesses to two different targets back to back, in both directions,
  // with slave errors among them. Each target sees only its own access.
  task automatic test_back_to_back();
    int          start;
    logic [31:0] pool  [6];
    start = errors;
    for (int lat = 0; lat <= 3; lat++) begin
      max_latency = lat;
      repeat (60) begin
        int first;
        int second;
        first   = $urandom_range(5);
        second  = (first + 1 + $urandom_range(4)) % 6;
        pool[0] = 'h1_0000 + 4 * $urandom_range(15);
        pool[1] = A_READY_FIRST + 4 * $urandom_range(3);
        pool[2] = 'h2_0000 + 4 * $urandom_range(15);
        pool[3] = 'h3_0000 + 4 * $urandom_range(15);
        pool[4] = 'h3_4000 + 4 * $urandom_range(15);
        pool[5] = A_THRESHOLD;
        void'(push(pool[first], $urandom_range(1), 1 + $urandom_range(63)));
        void'(push(pool[second], $urandom_range(1), 1 + $urandom_range(63)));
      end
      drain();
    end
    read_globals();
    verdict("back_to_back", start);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors               = 0;
    passed               = 0;
    failed               = 0;
    next_id              = 0;
    cycle                = 0;
    gap_left             = 0;
    events_on            = 1'b0;
    meet_on              = 1'b0;
    reset_junk           = 1'b0;
    max_latency          = 0;
    address_valid        = 1'b0;
    data_valid           = 1'b0;
    hready_prev          = 1'b1;
    hresp_prev           = 1'b0;
    max_waits            = '{default: 0};
    protocol_seen        = '{default: 0};
    csr.head             = '0;
    csr.active           = '0;
    csr.worst_lag        = '0;
    csr.worst_lag_sample = '0;
    csr.capture_ready    = 1'b1;
    drive_idle();
    HWDATA     = '0;
    rst_n      = 1'b0;
    reset_left = 4;
    wait (reset_left == 0);

    test_globals();
    test_errors();
    test_capture_ready();
    test_waits();
    test_bounds();
    test_write_read();
    test_back_to_back();
    test_w1c_meet();
    test_random(3000);
    test_reset();

    $display(
        "longest wait: global %0d, checked write %0d, channel %0d, results %0d, code %0d, meas %0d, acq %0d",
        max_waits[T_GLOBAL], max_waits[T_CHECKED], max_waits[T_CHAN], max_waits[T_RESULTS],
        max_waits[T_CODE], max_waits[T_MEAS], max_waits[T_ACQ]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_host failed");
    $finish;
  end

endmodule
