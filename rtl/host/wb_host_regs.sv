// =============================================================================
// wb_host_regs.sv : global registers and checked writes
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

    // zero-wait reads and writes
    input  logic [HADDR_W-1:0] look_addr,
    output logic [       31:0] look_rdata,
    input  logic               fast_start,
    input  logic [       31:0] fast_wdata,

    // checked writes
    wb_reg_if.slave checked,

    // control and status
    wb_csr_if.host csr,

    // interrupts
    output logic irq_result,
    output logic irq_meas,
    output logic irq_acq,
    output logic irq_error
);

  localparam int IRQ_W = 4;
  localparam int BAND_STAT_W = 2 * MAX_BANDS;
  localparam int FMT_W = 2;

  localparam int IRQ_BIT_RESULT = 0;
  localparam int IRQ_BIT_MEAS = 1;
  localparam int IRQ_BIT_ACQ = 2;
  localparam int IRQ_BIT_ERROR = 3;

  localparam logic [31:0] BUILD_VALUE = {
    10'd0, 6'(CODE_SLOTS), 2'd0, 2'(NUM_BANDS), 4'(NUM_ARMS), 8'(NUM_CHANNELS)
  };

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  logic                                run_q;
  logic                                run_d;
  logic                                capture_en_q;
  logic [   MAX_BANDS-1:0][ FMT_W-1:0] fmt_q;
  logic [ BAND_STAT_W-1:0]             band_status_q;
  logic [ BAND_STAT_W-1:0]             band_status_d;
  logic [    THRESH_W-1:0]             threshold_q;
  logic [   MAX_BANDS-1:0][FREQ_W-1:0] if_word_q;
  logic [   MAX_BANDS-1:0][FREQ_W-1:0] if_word_d;
  logic [       IRQ_W-1:0]             irq_status_q;
  logic [       IRQ_W-1:0]             irq_status_d;
  logic [       IRQ_W-1:0]             irq_mask_q;
  logic [       IRQ_W-1:0]             irq_mask_d;
  logic [       IRQ_W-1:0]             irq_q;

  // copies that drive the unit ports
  logic [   NUM_BANDS-1:0][ FMT_W-1:0] fmt_port_q;
  logic [    THRESH_W-1:0]             threshold_port_q;
  logic [   NUM_BANDS-1:0][FREQ_W-1:0] if_word_port_q;
  logic                                worst_lag_clr_q;

  logic [ BAND_STAT_W-1:0]             band_events;
  logic [       IRQ_W-1:0]             irq_events;
  logic [   MAX_BANDS-1:0][      31:0] head;
  logic [MAX_CHANNELS-1:0]             active;

  logic                                fast_we_q;
  logic [     HADDR_W-1:0]             fast_addr_q;
  logic                                write_band_status;
  logic                                write_worst_lag;
  logic                                write_irq_status;
  logic                                write_irq_mask;
  logic [   MAX_BANDS-1:0]             write_if;

  logic                                checked_done_q;
  logic                                checked_ok;
  logic                                checked_write;
  logic                                ctrl_ok;
  logic                                ctrl_write;
  logic                                threshold_ok;

  // ---------------------------------------------------------------------------
  // Status inputs
  // ---------------------------------------------------------------------------
  // The units take the core reset through a register, one edge after this
  // unit. In the first cycle after a reset their status and events still come
  // from before it, so they are read as the reset values for that cycle.
  logic                                units_live_q;
  logic                                capture_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) units_live_q <= 1'b0;
    else units_live_q <= 1'b1;
  end

  for (genvar band = 0; band < MAX_BANDS; band++) begin : g_band
    if (band < NUM_BANDS) begin : g_present
      assign band_events[2*band]   = units_live_q && csr.ev_overflow[band];
      assign band_events[2*band+1] = units_live_q && csr.ev_gap[band];
      assign head[band]            = units_live_q ? csr.head[band] : '0;
      assign csr.fmt[band]         = adc_fmt_e'(fmt_port_q[band]);
      assign csr.if_word[band]     = if_word_port_q[band];
    end else begin : g_absent
      assign band_events[2*band]   = 1'b0;
      assign band_events[2*band+1] = 1'b0;
      assign head[band]            = '0;
    end
  end

  assign active = units_live_q ? MAX_CHANNELS'(csr.active) : '0;
  assign capture_ready = units_live_q && csr.capture_ready;

  assign irq_events[IRQ_BIT_RESULT] = units_live_q && csr.ev_result;
  assign irq_events[IRQ_BIT_MEAS] = units_live_q && csr.ev_meas;
  assign irq_events[IRQ_BIT_ACQ] = units_live_q && csr.ev_acq;
  assign irq_events[IRQ_BIT_ERROR] = (|band_events)
                                     || (units_live_q && (csr.ev_overrun || csr.ev_acq_error));

  // ---------------------------------------------------------------------------
  // Zero-wait writes
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fast_we_q <= 1'b0;
    end else begin
      fast_we_q <= fast_start;
    end
    if (fast_start) fast_addr_q <= look_addr;
  end

  assign write_band_status = fast_we_q && (fast_addr_q == HADDR_W'(REG_BAND_STATUS));
  assign write_worst_lag = fast_we_q && (fast_addr_q == HADDR_W'(REG_WORST_LAG));
  assign write_irq_status = fast_we_q && (fast_addr_q == HADDR_W'(REG_IRQ_STATUS));
  assign write_irq_mask = fast_we_q && (fast_addr_q == HADDR_W'(REG_IRQ_MASK));
  assign write_if[0] = fast_we_q && (fast_addr_q == HADDR_W'(REG_IF_L1));
  assign write_if[1] = fast_we_q && (fast_addr_q == HADDR_W'(REG_IF_L5)) && (NUM_BANDS > 1);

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
  // The request comes from a register of the front end, and the answer is
  // given from a register one cycle later. The data is checked in that
  // cycle, the last wait state, and the write takes effect at its end.
  assign ctrl_ok           = (checked.wdata[2:1] != 2'b11) && (checked.wdata[4:3] != 2'b11)
                             && (!checked.wdata[0] || capture_ready);
  assign threshold_ok      = (checked.wdata[THRESH_W-1:0] >= THRESH_W'(1))
                             && (checked.wdata[THRESH_W-1:0] <= THRESH_W'(VISIT_MAX));
  assign checked_ok = (checked.addr[11:0] == REG_CTRL) ? ctrl_ok : threshold_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked_done_q <= 1'b0;
    end else begin
      checked_done_q <= checked.req && !checked_done_q;
    end
  end

  assign checked_write = checked_done_q && checked.we && checked_ok;
  assign ctrl_write = checked_write && (checked.addr[11:0] == REG_CTRL);

  assign checked.done = checked_done_q;
  assign checked.err = !checked_ok;
  assign checked.rdata = '0;

  // ---------------------------------------------------------------------------
  // Capture enable
  // ---------------------------------------------------------------------------
  // The enable sent to capture is held low while CAPTURE_READY is clear, so a
  // RUN accepted as an ADC reset begins waits for the handshake and then starts
  // at the usual latency. It is a flop because it feeds a synchronizer.
  assign run_d = ctrl_write ? checked.wdata[0] : run_q;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q           <= 1'b0;
      capture_en_q    <= 1'b0;
      fmt_q           <= '0;
      band_status_q   <= '0;
      threshold_q     <= THRESH_W'(THRESH_RESET);
      irq_status_q    <= '0;
      irq_mask_q      <= '0;
      irq_q           <= '0;
      if_word_q       <= '0;
      worst_lag_clr_q <= 1'b0;
    end else begin
      band_status_q   <= band_status_d;
      irq_status_q    <= irq_status_d;
      irq_mask_q      <= irq_mask_d;
      irq_q           <= irq_status_q & irq_mask_q;
      if_word_q       <= if_word_d;
      run_q           <= run_d;
      capture_en_q    <= run_d && capture_ready;
      worst_lag_clr_q <= fast_start && (look_addr == HADDR_W'(REG_WORST_LAG));

      if (ctrl_write) begin
        fmt_q[0] <= checked.wdata[2:1];
        fmt_q[1] <= (NUM_BANDS > 1) ? checked.wdata[4:3] : 2'b00;
      end else if (checked_write) begin
        threshold_q <= checked.wdata[THRESH_W-1:0];
      end
    end
  end

  // Port copies
  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_port_band
    wb_port_reg #(
        .WIDTH(FMT_W)
    ) u_fmt (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (ctrl_write),
        .d    (checked.wdata[2*band+1+:FMT_W]),
        .q    (fmt_port_q[band])
    );

    wb_port_reg #(
        .WIDTH(FREQ_W),
        .HAS_ENABLE(1'b0)
    ) u_if_word (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (1'b1),
        .d    (if_word_d[band]),
        .q    (if_word_port_q[band])
    );
  end

  wb_port_reg #(
      .WIDTH      (THRESH_W),
      .RESET_VALUE(THRESH_W'(THRESH_RESET))
  ) u_threshold (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (checked_write && !ctrl_write),
      .d    (checked.wdata[THRESH_W-1:0]),
      .q    (threshold_port_q)
  );

  // ---------------------------------------------------------------------------
  // Zero-wait reads
  // ---------------------------------------------------------------------------
  // A read whose address phase overlaps the data phase of a zero-wait write
  // returns the state after that write. The write-one-to-clear registers give
  // their next value, the IF words the write data, and WORST_LAG the lag
  // sample that the clear loads.
  always_comb begin
    look_rdata = '0;
    case (look_addr[11:0])
      REG_ID: look_rdata = ID_VALUE;
      REG_BUILD: look_rdata = BUILD_VALUE;
      REG_CTRL: look_rdata = 32'({fmt_q[1], fmt_q[0], run_q});
      REG_BAND_STATUS: look_rdata = 32'(band_status_d);
      REG_HEAD_L1: look_rdata = head[0];
      REG_HEAD_L5: look_rdata = head[1];
      REG_THRESHOLD: look_rdata = 32'(threshold_q);
      REG_WORST_LAG:
      look_rdata = units_live_q ? 32'(write_worst_lag ? csr.worst_lag_sample : csr.worst_lag) : '0;
      REG_IRQ_STATUS: look_rdata = 32'(irq_status_d);
      REG_IRQ_MASK: look_rdata = 32'(irq_mask_d);
      REG_ADC_STATUS: look_rdata = 32'(capture_ready);
      REG_ACTIVE_LO: look_rdata = active[31:0];
      REG_ACTIVE_HI: look_rdata = active[63:32];
      REG_IF_L1: look_rdata = if_word_d[0];
      REG_IF_L5: look_rdata = if_word_d[1];
      default: look_rdata = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign csr.run           = capture_en_q;
  assign csr.threshold     = threshold_port_q;
  assign csr.worst_lag_clr = worst_lag_clr_q;

  assign irq_result        = irq_q[IRQ_BIT_RESULT];
  assign irq_meas          = irq_q[IRQ_BIT_MEAS];
  assign irq_acq           = irq_q[IRQ_BIT_ACQ];
  assign irq_error         = irq_q[IRQ_BIT_ERROR];

endmodule
