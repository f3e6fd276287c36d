// =============================================================================
// wb_host_regs.sv : global registers and address decode
// =============================================================================
module wb_host_regs
  import wb_pkg::*;
  import wb_regs_pkg::*;
#(
    parameter int NUM_CHANNELS = 64,
    parameter int NUM_ARMS     = 6,
    parameter int NUM_BANDS    = 2,
    parameter int CODE_SLOTS   = 36
) (
    input logic clk,
    input logic rst_n,

    // address-phase decode
    input  logic [HADDR_W-1:0] look_addr,
    input  logic               look_write,
    output logic               look_fast,
    output logic               look_error,
    output logic [       31:0] look_rdata,

    // zero-wait writes
    input logic               fast_we,
    input logic [HADDR_W-1:0] fast_addr,
    input logic [       31:0] fast_wdata,

    // accesses with wait states
    wb_reg_if.slave  bus,
    wb_reg_if.master chan,
    wb_reg_if.master results,
    wb_reg_if.master code,
    wb_reg_if.master meas,
    wb_reg_if.master acq,

    // control and status
    wb_csr_if.host csr,

    // interrupts
    output logic irq_result,
    output logic irq_meas,
    output logic irq_acq,
    output logic irq_error
);

  localparam bit HAS_DATA = (NUM_ARMS == MAX_ARMS);
  localparam int CODE_WORDS = CODE_SLOTS * SLOT_WORDS;
  localparam int IRQ_W = 4;
  localparam int BAND_STAT_W = 2 * MAX_BANDS;
  localparam int FMT_W = 2;

  localparam int IRQ_BIT_RESULT = 0;
  localparam int IRQ_BIT_MEAS = 1;
  localparam int IRQ_BIT_ACQ = 2;
  localparam int IRQ_BIT_ERROR = 3;

  localparam logic [1:0] REGION_GLOBAL = 2'b00;
  localparam logic [1:0] REGION_CHAN = 2'b01;
  localparam logic [1:0] REGION_CODE = 2'b10;
  localparam logic [1:0] REGION_UNIT = 2'b11;

  localparam logic [2:0] PAGE_SEL_TRACK = 3'b100;
  localparam logic [2:0] PAGE_SEL_DATA = 3'b101;

  localparam logic [31:0] BUILD_VALUE = {
    10'd0, 6'(CODE_SLOTS), 2'd0, 2'(NUM_BANDS), 4'(NUM_ARMS), 8'(NUM_CHANNELS)
  };

  typedef enum logic [2:0] {
    TGT_NONE    = 3'd0,
    TGT_GLOBAL  = 3'd1,
    TGT_CHECKED = 3'd2,
    TGT_CHAN    = 3'd3,
    TGT_RESULTS = 3'd4,
    TGT_CODE    = 3'd5,
    TGT_MEAS    = 3'd6,
    TGT_ACQ     = 3'd7
  } target_e;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  // CTRL and THRESHOLD writes check their data, which arrives after the
  // address phase, so they take the path with wait states.
  function automatic target_e decode(input logic [HADDR_W-1:0] addr, input logic write);
    logic    [       CH_W-1:0] channel;
    logic    [CHAN_PAGE_W-1:0] page;
    logic    [           12:0] code_word;
    target_e                   target;

    channel   = addr[CHAN_PAGE_W+:CH_W];
    page      = addr[CHAN_PAGE_W-1:0];
    code_word = addr[14:2];
    target    = TGT_NONE;

    case (addr[17:16])
      REGION_GLOBAL: begin
        if (addr[15:12] == 4'd0) begin
          case (addr[11:0])
            REG_ID, REG_BUILD, REG_BAND_STATUS, REG_HEAD_L1, REG_HEAD_L5, REG_WORST_LAG,
            REG_IRQ_STATUS, REG_IRQ_MASK, REG_ADC_STATUS, REG_ACTIVE_LO, REG_ACTIVE_HI, REG_IF_L1,
            REG_IF_L5:
            target = TGT_GLOBAL;
            REG_CTRL, REG_THRESHOLD: target = write ? TGT_CHECKED : TGT_GLOBAL;
            REG_TRACK_READY_LO, REG_TRACK_READY_HI, REG_DATA_READY_LO, REG_DATA_READY_HI:
            target = TGT_RESULTS;
            default: target = TGT_NONE;
          endcase
        end
      end

      REGION_CHAN: begin
        if (32'(channel) < NUM_CHANNELS) begin
          if (page < wb_regs_pkg::PAGE_TRACK) target = TGT_CHAN;
          else if (page[9:7] == PAGE_SEL_TRACK) target = TGT_RESULTS;
          else if (page[9:7] == PAGE_SEL_DATA && HAS_DATA) target = TGT_RESULTS;
        end
      end

      REGION_CODE: begin
        if (!addr[15] && 32'(code_word) < CODE_WORDS) target = TGT_CODE;
      end

      // each unit decodes its own region and answers ERROR where it has nothing
      REGION_UNIT: begin
        if (!addr[15]) target = addr[14] ? TGT_ACQ : TGT_MEAS;
      end

      default: target = TGT_NONE;
    endcase

    return target;
  endfunction

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  logic                                   run_q;
  logic                                   run_d;
  logic                                   capture_en_q;
  logic    [   MAX_BANDS-1:0][ FMT_W-1:0] fmt_q;
  logic    [ BAND_STAT_W-1:0]             band_status_q;
  logic    [ BAND_STAT_W-1:0]             band_status_d;
  logic    [    THRESH_W-1:0]             threshold_q;
  logic    [   MAX_BANDS-1:0][FREQ_W-1:0] if_word_q;
  logic    [   MAX_BANDS-1:0][FREQ_W-1:0] if_word_d;
  logic    [       IRQ_W-1:0]             irq_status_q;
  logic    [       IRQ_W-1:0]             irq_status_d;
  logic    [       IRQ_W-1:0]             irq_mask_q;
  logic    [       IRQ_W-1:0]             irq_mask_d;
  logic    [       IRQ_W-1:0]             irq_q;

  logic    [ BAND_STAT_W-1:0]             band_events;
  logic    [       IRQ_W-1:0]             irq_events;
  logic    [   MAX_BANDS-1:0][      31:0] head;
  logic    [MAX_CHANNELS-1:0]             active;

  logic                                   write_band_status;
  logic                                   write_worst_lag;
  logic                                   write_irq_status;
  logic                                   write_irq_mask;
  logic    [   MAX_BANDS-1:0]             write_if;

  target_e                                look_target;
  target_e                                bus_target;
  logic                                   local_write;
  logic                                   local_ok;
  logic                                   ctrl_ok;
  logic                                   ctrl_write;
  logic                                   threshold_ok;

  // ---------------------------------------------------------------------------
  // Status inputs
  // ---------------------------------------------------------------------------
  for (genvar band = 0; band < MAX_BANDS; band++) begin : g_band
    if (band < NUM_BANDS) begin : g_present
      assign band_events[2*band]   = csr.ev_overflow[band];
      assign band_events[2*band+1] = csr.ev_gap[band];
      assign head[band]            = csr.head[band];
      assign csr.fmt[band]         = adc_fmt_e'(fmt_q[band]);
      assign csr.if_word[band]     = if_word_q[band];
    end else begin : g_absent
      assign band_events[2*band]   = 1'b0;
      assign band_events[2*band+1] = 1'b0;
      assign head[band]            = '0;
    end
  end

  assign active = MAX_CHANNELS'(csr.active);

  assign irq_events[IRQ_BIT_RESULT] = csr.ev_result;
  assign irq_events[IRQ_BIT_MEAS] = csr.ev_meas;
  assign irq_events[IRQ_BIT_ACQ] = csr.ev_acq;
  assign irq_events[IRQ_BIT_ERROR] = (|band_events) || csr.ev_overrun || csr.ev_acq_error;

  // ---------------------------------------------------------------------------
  // Zero-wait writes
  // ---------------------------------------------------------------------------
  assign write_band_status = fast_we && (fast_addr == HADDR_W'(REG_BAND_STATUS));
  assign write_worst_lag = fast_we && (fast_addr == HADDR_W'(REG_WORST_LAG));
  assign write_irq_status = fast_we && (fast_addr == HADDR_W'(REG_IRQ_STATUS));
  assign write_irq_mask = fast_we && (fast_addr == HADDR_W'(REG_IRQ_MASK));
  assign write_if[0] = fast_we && (fast_addr == HADDR_W'(REG_IF_L1));
  assign write_if[1] = fast_we && (fast_addr == HADDR_W'(REG_IF_L5)) && (NUM_BANDS > 1);

  // A new event wins over a clear in the same cycle.
  assign band_status_d     = (band_status_q
                              & ~(write_band_status ? fast_wdata[BAND_STAT_W-1:0] : '0))
                             | band_events;
  assign irq_status_d      = (irq_status_q & ~(write_irq_status ? fast_wdata[IRQ_W-1:0] : '0))
                             | irq_events;
  assign irq_mask_d = write_irq_mask ? fast_wdata[IRQ_W-1:0] : irq_mask_q;

  for (genvar band = 0; band < MAX_BANDS; band++) begin : g_if_next
    assign if_word_d[band] = write_if[band] ? fast_wdata : if_word_q[band];
  end

  // ---------------------------------------------------------------------------
  // Checked writes
  // ---------------------------------------------------------------------------
  assign bus_target = decode(bus.addr, bus.we);
  assign local_write = bus.req && (bus_target == TGT_CHECKED);

  // RUN is refused until the FIFO handshake has ended on both sides, so that
  // capture always starts at the latency of the first block.
  assign ctrl_ok           = (bus.wdata[2:1] != 2'b11) && (bus.wdata[4:3] != 2'b11)
                             && (!bus.wdata[0] || csr.capture_ready);
  assign threshold_ok      = (bus.wdata[THRESH_W-1:0] >= THRESH_W'(1))
                             && (bus.wdata[THRESH_W-1:0] <= THRESH_W'(VISIT_MAX));
  assign local_ok = (bus.addr[11:0] == REG_CTRL) ? ctrl_ok : threshold_ok;

  // ---------------------------------------------------------------------------
  // Capture enable
  // ---------------------------------------------------------------------------
  // The enable sent to capture is held low while CAPTURE_READY is clear, so a
  // RUN accepted as an ADC reset begins waits for the handshake and then starts
  // at the usual latency. It is a flop because it feeds a synchronizer.
  assign ctrl_write = local_write && local_ok && (bus.addr[11:0] == REG_CTRL);
  assign run_d = ctrl_write ? bus.wdata[0] : run_q;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q         <= 1'b0;
      capture_en_q  <= 1'b0;
      fmt_q         <= '0;
      band_status_q <= '0;
      threshold_q   <= THRESH_W'(THRESH_RESET);
      irq_status_q  <= '0;
      irq_mask_q    <= '0;
      irq_q         <= '0;
      if_word_q     <= '0;
    end else begin
      band_status_q <= band_status_d;
      irq_status_q  <= irq_status_d;
      irq_mask_q    <= irq_mask_d;
      irq_q         <= irq_status_q & irq_mask_q;
      if_word_q     <= if_word_d;
      capture_en_q  <= run_d && csr.capture_ready;

      if (local_write && local_ok) begin
        if (bus.addr[11:0] == REG_CTRL) begin
          run_q    <= bus.wdata[0];
          fmt_q[0] <= bus.wdata[2:1];
          fmt_q[1] <= (NUM_BANDS > 1) ? bus.wdata[4:3] : 2'b00;
        end else begin
          threshold_q <= bus.wdata[THRESH_W-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Zero-wait reads
  // ---------------------------------------------------------------------------
  // A read whose address phase overlaps the data phase of a zero-wait write
  // returns the state after that write. The write-one-to-clear registers give
  // their next value, the IF words the write data, and WORST_LAG the lag
  // sample that the clear loads.
  assign look_target = decode(look_addr, look_write);
  assign look_fast   = (look_target == TGT_GLOBAL);
  assign look_error  = (look_target == TGT_NONE);

  always_comb begin
    look_rdata = '0;
    case (look_addr[11:0])
      REG_ID:          look_rdata = ID_VALUE;
      REG_BUILD:       look_rdata = BUILD_VALUE;
      REG_CTRL:        look_rdata = 32'({fmt_q[1], fmt_q[0], run_q});
      REG_BAND_STATUS: look_rdata = 32'(band_status_d);
      REG_HEAD_L1:     look_rdata = head[0];
      REG_HEAD_L5:     look_rdata = head[1];
      REG_THRESHOLD:   look_rdata = 32'(threshold_q);
      REG_WORST_LAG:   look_rdata = 32'(write_worst_lag ? csr.worst_lag_sample : csr.worst_lag);
      REG_IRQ_STATUS:  look_rdata = 32'(irq_status_d);
      REG_IRQ_MASK:    look_rdata = 32'(irq_mask_d);
      REG_ADC_STATUS:  look_rdata = 32'(csr.capture_ready);
      REG_ACTIVE_LO:   look_rdata = active[31:0];
      REG_ACTIVE_HI:   look_rdata = active[63:32];
      REG_IF_L1:       look_rdata = if_word_d[0];
      REG_IF_L5:       look_rdata = if_word_d[1];
      default:         look_rdata = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Internal slaves
  // ---------------------------------------------------------------------------
  assign chan.req      = bus.req && (bus_target == TGT_CHAN);
  assign chan.we       = bus.we;
  assign chan.addr     = bus.addr;
  assign chan.wdata    = bus.wdata;

  assign results.req   = bus.req && (bus_target == TGT_RESULTS);
  assign results.we    = bus.we;
  assign results.addr  = bus.addr;
  assign results.wdata = bus.wdata;

  assign code.req      = bus.req && (bus_target == TGT_CODE);
  assign code.we       = bus.we;
  assign code.addr     = bus.addr;
  assign code.wdata    = bus.wdata;

  assign meas.req      = bus.req && (bus_target == TGT_MEAS);
  assign meas.we       = bus.we;
  assign meas.addr     = bus.addr;
  assign meas.wdata    = bus.wdata;

  assign acq.req       = bus.req && (bus_target == TGT_ACQ);
  assign acq.we        = bus.we;
  assign acq.addr      = bus.addr;
  assign acq.wdata     = bus.wdata;

  // The front end sends only checked writes and routed accesses here, so any
  // other target is answered with an error at once.
  always_comb begin
    case (bus_target)
      TGT_CHAN: begin
        bus.done  = chan.done;
        bus.err   = chan.err;
        bus.rdata = chan.rdata;
      end
      TGT_RESULTS: begin
        bus.done  = results.done;
        bus.err   = results.err;
        bus.rdata = results.rdata;
      end
      TGT_CODE: begin
        bus.done  = code.done;
        bus.err   = code.err;
        bus.rdata = code.rdata;
      end
      TGT_MEAS: begin
        bus.done  = meas.done;
        bus.err   = meas.err;
        bus.rdata = meas.rdata;
      end
      TGT_ACQ: begin
        bus.done  = acq.done;
        bus.err   = acq.err;
        bus.rdata = acq.rdata;
      end
      TGT_CHECKED: begin
        bus.done  = bus.req;
        bus.err   = !local_ok;
        bus.rdata = '0;
      end
      default: begin
        bus.done  = bus.req;
        bus.err   = 1'b1;
        bus.rdata = '0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign csr.run           = capture_en_q;
  assign csr.threshold     = threshold_q;
  assign csr.worst_lag_clr = write_worst_lag;

  assign irq_result        = irq_q[IRQ_BIT_RESULT];
  assign irq_meas          = irq_q[IRQ_BIT_MEAS];
  assign irq_acq           = irq_q[IRQ_BIT_ACQ];
  assign irq_error         = irq_q[IRQ_BIT_ERROR];

endmodule
