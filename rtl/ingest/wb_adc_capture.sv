// =============================================================================
// wb_adc_capture.sv : ADC sample capture and block packer
// =============================================================================
module wb_adc_capture
  import wb_pkg::*;
#(
    parameter int NUM_BANDS = 2
) (
    input  logic                               adc_clk,
    input  logic                               adc_rst_n,
    input  logic [NUM_BANDS-1:0][SAMPLE_W-1:0] adc_in,
    input  logic                               run,
    input  logic                               fifo_live,
    input  logic                               report_clear,
    input  logic [NUM_BANDS-1:0]               fifo_full,
    output logic                               fifo_wr_en,
    output logic [NUM_BANDS-1:0][ BLOCK_W-1:0] fifo_wr_data,
    output logic                               overflow_req,
    input  logic                               overflow_ack
);

  localparam int SAMPLE_IDX_W = $clog2(BLOCK_SAMPLES);
  localparam logic [SAMPLE_IDX_W-1:0] LAST_SLOT = SAMPLE_IDX_W'(BLOCK_SAMPLES - 1);

  logic [   NUM_BANDS-1:0][     SAMPLE_W-1:0]               adc_q;
  logic                                                     run_sync;
  logic                                                     active;
  logic [SAMPLE_IDX_W-1:0]                                  slot;
  logic [   NUM_BANDS-1:0][BLOCK_SAMPLES-2:0][SAMPLE_W-1:0] pack;
  logic                                                     block_done;
  logic                                                     overflow;
  logic                                                     overflow_held;
  logic                                                     overflow_ack_sync;
  logic                                                     report_clear_sync;
  logic                                                     report_rst_n;
  logic                                                     overflow_send;

  // ---------------------------------------------------------------------------
  // Input register and run synchronizer
  // ---------------------------------------------------------------------------
  always_ff @(posedge adc_clk) begin
    adc_q <= adc_in;
  end

  wb_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_run (
      .clk  (adc_clk),
      .rst_n(adc_rst_n),
      .d    (run),
      .q    (run_sync)
  );

  // ---------------------------------------------------------------------------
  // Block framing
  // ---------------------------------------------------------------------------
  // Capture starts and stops only on a block boundary. Losing the FIFO to the
  // reset handshake abandons the block in progress.
  assign block_done = active && (slot == LAST_SLOT);

  always_ff @(posedge adc_clk) begin
    if (!adc_rst_n) begin
      active <= 1'b0;
      slot   <= '0;
    end else if (!fifo_live) begin
      active <= 1'b0;
      slot   <= '0;
    end else begin
      if (!active || block_done) active <= run_sync;
      slot <= active ? slot + 1'b1 : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Packer
  // ---------------------------------------------------------------------------
  always_ff @(posedge adc_clk) begin
    for (int band = 0; band < NUM_BANDS; band++) begin
      for (int i = 0; i < BLOCK_SAMPLES - 1; i++) begin
        if (active && (slot == SAMPLE_IDX_W'(i))) pack[band][i] <= adc_q[band];
      end
    end
  end

  always_comb begin
    for (int band = 0; band < NUM_BANDS; band++) begin
      fifo_wr_data[band] = {adc_q[band], pack[band]};
    end
  end

  // ---------------------------------------------------------------------------
  // FIFO write and overflow
  // ---------------------------------------------------------------------------
  // Every band writes or drops the same block, so the bands stay aligned.
  assign fifo_wr_en = block_done && fifo_live && !(|fifo_full);
  assign overflow   = block_done && fifo_live && (|fifo_full);

  // ---------------------------------------------------------------------------
  // Overflow report
  // ---------------------------------------------------------------------------
  // A four-phase request carries the overflow to the core, and drops made
  // while a request is out are held and sent as one more request. The report
  // is cleared only by a core reset, passed over as a level that the core
  // holds until CAPTURE_READY is set. Neither the ADC reset nor the FIFO clear
  // touches it, so a drop held across an ADC reset is still reported.
  wb_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_report_clear (
      .clk  (adc_clk),
      .rst_n(adc_rst_n),
      .d    (report_clear),
      .q    (report_clear_sync)
  );

  assign report_rst_n = !report_clear_sync;

  wb_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_overflow_ack (
      .clk  (adc_clk),
      .rst_n(report_rst_n),
      .d    (overflow_ack),
      .q    (overflow_ack_sync)
  );

  assign overflow_send = !overflow_req && !overflow_ack_sync && (overflow_held || overflow);

  always_ff @(posedge adc_clk) begin
    if (!report_rst_n) begin
      overflow_req  <= 1'b0;
      overflow_held <= 1'b0;
    end else begin
      if (overflow_send) overflow_req <= 1'b1;
      else if (overflow_ack_sync) overflow_req <= 1'b0;

      if (overflow_send) overflow_held <= 1'b0;
      else if (overflow) overflow_held <= 1'b1;
    end
  end

endmodule
