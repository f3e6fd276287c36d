// =============================================================================
// wb_ingest_bind.sv : checker attachment for the sample ingest
// =============================================================================
bind wb_async_fifo wb_async_fifo_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .wr_clk      (wr_clk),
    .wr_rst_n    (wr_rst_n),
    .wr_accept   (wr_accept),
    .wr_full     (wr_full),
    .wr_bin      (wr_bin),
    .wr_gray     (wr_gray),
    .rd_gray_sync(rd_gray_sync),
    .rd_clk      (rd_clk),
    .rd_rst_n    (rd_rst_n),
    .rd_live     (rd_live),
    .rd_accept   (rd_accept),
    .rd_empty    (rd_empty),
    .rd_bin      (rd_bin),
    .rd_gray     (rd_gray),
    .wr_gray_sync(wr_gray_sync)
);

bind wb_ingest wb_ingest_chk #(
    .NUM_BANDS(NUM_BANDS)
) u_chk (
    .clk              (clk),
    .unit_rst_n       (rst_n),
    .adc_clk          (adc_clk),
    .adc_rst_n        (adc_rst_n),
    .wr_live          (wr_live),
    .wr_ptr_rst_n     (wr_ptr_rst_n),
    .fifo_wr_en       (fifo_wr_en),
    .fifo_wr_data     (fifo_wr_data),
    .fifo_drop        (u_capture.overflow),
    .overflow_req     (overflow_req),
    .overflow_ack_sync(u_capture.overflow_ack_sync),
    .report_clear_sync(u_capture.report_clear_sync),
    .rd_live          (rd_live),
    .pop              (pop),
    .pop_q            (pop_q),
    .fifo_empty       (fifo_empty),
    .fifo_rd_data     (fifo_rd_data),
    .head             (head),
    .snap_valid       (snap.valid),
    .snap_blk         (snap.blk),
    .ring_rd_en       (ring_rd_en),
    .ring_rd_addr     (ring.rd_addr),
    .ev_gap           (csr.ev_gap),
    .ev_overflow      (csr.ev_overflow),
    .overflow_ack     (overflow_ack)
);
