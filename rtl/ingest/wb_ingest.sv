// =============================================================================
// wb_ingest.sv : sample ingest, ADC capture to per-band rings
// =============================================================================
module wb_ingest
  import wb_pkg::*;
#(
    parameter int NUM_BANDS = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic                adc_clk,
    input logic                adc_rst_n,
    input logic [SAMPLE_W-1:0] adc_l1,
    // The small build has no second band input.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [SAMPLE_W-1:0] adc_l5,
    /* verilator lint_on UNUSEDSIGNAL */

    wb_csr_if.ingest     csr,
    wb_ring_rd_if.ingest ring,
    wb_snap_if.ingest    snap
);

  localparam int FIFO_DEPTH = 8;

  logic    [NUM_BANDS-1:0][     SAMPLE_W-1:0] adc_in;

  logic                                       rd_ptr_rst_n;
  logic                                       rd_live;
  logic                                       rd_peer_reset;
  logic                                       rd_peer_live;
  logic                                       wr_ptr_rst_n;
  logic                                       wr_live;

  logic                                       fifo_wr_en;
  logic    [NUM_BANDS-1:0][      BLOCK_W-1:0] fifo_wr_data;
  logic    [NUM_BANDS-1:0]                    fifo_full;
  logic    [NUM_BANDS-1:0][      BLOCK_W-1:0] fifo_rd_data;
  logic    [NUM_BANDS-1:0]                    fifo_empty;
  logic                                       overflow_req;
  logic                                       report_clear;

  logic                                       pop;
  logic                                       pop_q;
  logic    [NUM_BANDS-1:0][      BLOCK_W-1:0] raw_q;
  sample_t [NUM_BANDS-1:0][BLOCK_SAMPLES-1:0] conv;
  logic    [BLK_IDX_W-1:0]                    head;
  logic    [BLK_IDX_W-1:0]                    head_next;
  logic    [BLK_IDX_W-1:0]                    ring_head;
  logic    [BLK_IDX_W-1:0]                    csr_head;
  logic                                       captured;

  logic                                       overflow_req_sync;
  logic                                       overflow_ack;
  logic                                       overflow_event;
  logic                                       gap_event;

  logic                                       ring_rd_en;
  sample_t [NUM_BANDS-1:0][BLOCK_SAMPLES-1:0] ring_rd_data;

  // ---------------------------------------------------------------------------
  // Band inputs
  // ---------------------------------------------------------------------------
  assign adc_in[0] = adc_l1;
  if (NUM_BANDS > 1) begin : g_l5_in
    assign adc_in[1] = adc_l5;
  end

  // ---------------------------------------------------------------------------
  // Reset handshake and ADC domain
  // ---------------------------------------------------------------------------
  wb_rst_sync u_rst_sync (
      .rd_clk       (clk),
      .rd_rst_n     (rst_n),
      .rd_ptr_rst_n (rd_ptr_rst_n),
      .rd_live      (rd_live),
      .rd_peer_reset(rd_peer_reset),
      .rd_peer_live (rd_peer_live),
      .rd_peer_ready(csr.capture_ready),
      .wr_clk       (adc_clk),
      .wr_rst_n     (adc_rst_n),
      .wr_ptr_rst_n (wr_ptr_rst_n),
      .wr_live      (wr_live)
  );


  wb_adc_capture #(
      .NUM_BANDS(NUM_BANDS)
  ) u_capture (
      .adc_clk     (adc_clk),
      .adc_rst_n   (adc_rst_n),
      .adc_in      (adc_in),
      .run         (csr.run),
      .fifo_live   (wr_live),
      .report_clear(report_clear),
      .fifo_full   (fifo_full),
      .fifo_wr_en  (fifo_wr_en),
      .fifo_wr_data(fifo_wr_data),
      .overflow_req(overflow_req),
      .overflow_ack(overflow_ack)
  );

  // ---------------------------------------------------------------------------
  // Band FIFOs
  // ---------------------------------------------------------------------------
  // Both FIFOs pop together, so block k holds the same ADC cycles in every band.
  assign pop = rd_live && !(|fifo_empty);

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_fifo
    wb_async_fifo #(
        .WIDTH(BLOCK_W),
        .DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .wr_clk  (adc_clk),
        .wr_rst_n(wr_ptr_rst_n),
        .wr_en   (fifo_wr_en),
        .wr_data (fifo_wr_data[band]),
        .wr_full (fifo_full[band]),
        .rd_clk  (clk),
        .rd_rst_n(rd_ptr_rst_n),
        .rd_live (rd_live),
        .rd_en   (pop),
        .rd_data (fifo_rd_data[band]),
        .rd_empty(fifo_empty[band])
    );
  end

  // ---------------------------------------------------------------------------
  // Pop, convert and count
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) pop_q <= 1'b0;
    else pop_q <= pop;
  end

  always_ff @(posedge clk) begin
    if (pop) raw_q <= fifo_rd_data;
  end

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_fmt
    wb_sample_fmt u_fmt (
        .fmt    (csr.fmt[band]),
        .raw    (raw_q[band]),
        .samples(conv[band])
    );
  end

  // The head leaves the block to the engine and to the registers from copies
  // of its own, so the counter stays off the block boundary.
  assign head_next = head + BLK_IDX_W'(pop_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head     <= '0;
      captured <= 1'b0;
    end else begin
      head     <= head_next;
      captured <= captured || pop_q;
    end
  end

  wb_port_reg #(
      .WIDTH(BLK_IDX_W),
      .HAS_ENABLE(1'b0)
  ) u_ring_head (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (head_next),
      .q    (ring_head)
  );

  wb_port_reg #(
      .WIDTH(BLK_IDX_W),
      .HAS_ENABLE(1'b0)
  ) u_csr_head (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (1'b1),
      .d    (head_next),
      .q    (csr_head)
  );

  // ---------------------------------------------------------------------------
  // Snapshot stream
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) snap.valid <= 1'b0;
    else snap.valid <= pop_q;
  end

  always_ff @(posedge clk) begin
    if (pop_q) begin
      snap.blk  <= head;
      snap.data <= conv;
    end
  end

  // ---------------------------------------------------------------------------
  // Rings
  // ---------------------------------------------------------------------------
  // A read during core reset is ignored and returns zero.
  assign ring_rd_en = ring.rd_en && rst_n;

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_ring
    wb_sample_ring u_ring (
        .clk      (clk),
        .rst_n    (rst_n),
        .head_addr(head[RING_ADDR_W-1:0]),
        .wr_en    (pop_q),
        .wr_data  (conv[band]),
        .rd_en    (ring_rd_en && (ring.rd_band == band_e'(band))),
        .rd_addr  (ring.rd_addr),
        .rd_data  (ring_rd_data[band])
    );

    assign ring.head[band] = ring_head;
    assign csr.head[band]  = csr_head;
  end

  always_comb begin
    ring.rd_data = '0;
    for (int band = 0; band < NUM_BANDS; band++) begin
      ring.rd_data = ring.rd_data | ring_rd_data[band];
    end
  end

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------
  wb_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_overflow (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (overflow_req),
      .q    (overflow_req_sync)
  );

  // Reports survive an ADC reset and its FIFO clear, because BAND_STATUS does.
  // A core reset clears the status, so from then until CAPTURE_READY is set
  // the capture side clears its report and requests still in flight are
  // acknowledged without an event.
  always_ff @(posedge clk) begin
    if (!rst_n) report_clear <= 1'b1;
    else if (rd_peer_live) report_clear <= 1'b0;
  end

  assign overflow_event = !report_clear && overflow_req_sync && !overflow_ack;
  assign gap_event      = rd_peer_reset && captured && csr.run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_ack    <= 1'b0;
      csr.ev_overflow <= '0;
      csr.ev_gap      <= '0;
    end else begin
      overflow_ack    <= overflow_req_sync;
      csr.ev_overflow <= {NUM_BANDS{overflow_event}};
      csr.ev_gap      <= {NUM_BANDS{gap_event}};
    end
  end

endmodule
