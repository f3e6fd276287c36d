// =============================================================================
// wb_meas_bind.sv : checker attachment for the measurement unit
// =============================================================================
bind wb_meas wb_meas_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_meas_chk (
    .clk           (clk),
    .unit_rst_n    (rst_n),
    .arm_accept    (arm_accept),
    .armed         (armed_q),
    .done          (done_q),
    .settled       (settled),
    .armed_cnt     (armed_cnt_q),
    .written       (written_q),
    .pending       (pending_q),
    .scan_busy     (scan_busy),
    .ev_meas       (csr.ev_meas),
    .row_write     (wr_en),
    .row_valid     ({wr_data[1].valid, wr_data[0].valid}),
    .row           ({wb_pkg::CH_W'({wr_addr[1], 1'b1}), wb_pkg::CH_W'({wr_addr[0], 1'b0})}),
    .rec_count     (scan_count + 2'(single_write)),
    .row_read      (rd_en),
    .read_row      ({wb_pkg::CH_W'({rd_addr[1], 1'b1}), wb_pkg::CH_W'({rd_addr[0], 1'b0})}),
    .host_turn     (host_turn),
    .host_read     (host_read),
    .arm_blk       (arm_blk_q),
    .arm_sample    (arm_sample_q),
    .port_blk      (meas.blk),
    .port_sample   (meas.sample),
    .code_valid    (meas.code_valid),
    .code_ch       (meas.code_ch),
    .rec_valid     (meas.rec_valid),
    .rec_ch        (meas.rec_ch),
    .rec_code_valid(meas.rec_code_valid),
    .active        (meas.active),
    .req           (regs.req),
    .we            (regs.we),
    .addr          (regs.addr),
    .wdata         (regs.wdata),
    .done_bus      (regs.done)
);
