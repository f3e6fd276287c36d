// =============================================================================
// wb_loop_bind.sv : checker attachment for the loop assist
// =============================================================================
bind wb_loop_assist wb_loop_chk #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_loop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req.req_valid),
    .req_ch(req.req_ch),
    .done_valid(req.done_valid),
    .done_ch(req.done_ch),
    .pop(pop),
    .pop_valid(pop_valid),
    .count(u_queue.count),
    .fetch(state_q == SEQ_FETCH),
    .drop(stopping_now),
    .reading(state_q == SEQ_READ),
    .writing(writing),
    .update_end(update_end),
    .idle(state_q == SEQ_IDLE),
    .hw_mode(u_core.hw_mode),
    .rate_req(rate_port.req),
    .rate_we(rate_port.we),
    .rate_ch(rate_port.ch),
    .rate_wdata(rate_port.wdata),
    .rate_gnt(rate_port.gnt),
    .rate_rvalid(rate_port.rvalid),
    .loop_req(loop_port.req),
    .loop_we(loop_port.we),
    .loop_ch(loop_port.ch),
    .loop_wdata(loop_port.wdata),
    .loop_gnt(loop_port.gnt),
    .loop_rvalid(loop_port.rvalid),
    .rec_req(rec.req),
    .rec_ch(rec.ch),
    .rec_gnt(rec.gnt),
    .rec_rvalid(rec.rvalid),
    .cordic_start(u_core.cordic_start),
    .cordic_busy(u_core.u_cordic.busy_q),
    .cordic_last(u_core.cordic_last),
    .divide_start(u_core.divide_start),
    .divide_busy(u_core.u_cordic.divide_busy_q),
    .accel_check(u_core.u_filter.at(wb_loop_pkg::SAT_ACCEL_STEP) && u_core.u_filter.mode_carr3),
    .freq_check(u_core.u_filter.at(wb_loop_pkg::SAT_FREQ_STEP) && !u_core.u_filter.carr_applied),
    .carr_check(u_core.u_filter.at(wb_loop_pkg::SAT_CARR_STEP) && !u_core.u_filter.carr_applied),
    .code_check((u_core.u_filter.at(
        wb_loop_pkg::SAT_CODE_STEP
    ) && !u_core.u_filter.code_applied && u_core.u_filter.mode_dll2) || (u_core.u_filter.at(
        wb_loop_pkg::SAT_OUT_STEP
    ) && u_core.u_filter.code_applied)),
    .out_check(u_core.u_filter.at(wb_loop_pkg::SAT_OUT_STEP) && !u_core.u_filter.code_applied),
    .sum_fits_48(u_core.u_filter.fits_48),
    .sum_fits_32(u_core.u_filter.fits_32),
    .code_fits(u_core.u_filter.fits_48),
    .accel(u_core.u_filter.accel_q),
    .freq(u_core.u_filter.freq_q),
    .code(u_core.u_filter.code_q),
    .sat(u_core.u_filter.sat_q),
    .core_busy(u_core.busy),
    .sat_load(loop_load)
);
