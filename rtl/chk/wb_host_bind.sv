// =============================================================================
// wb_host_bind.sv : checker attachment for the host unit
// =============================================================================
bind wb_host wb_host_chk #(
    .NUM_BANDS(NUM_BANDS),
    .UNITS    (6)
) u_host_chk (
    .clk            (clk),
    .unit_rst_n     (rst_n),
    .HSEL           (HSEL),
    .HTRANS         (HTRANS),
    .HWRITE         (HWRITE),
    .HREADY         (HREADY),
    .HREADYOUT      (HREADYOUT),
    .HRESP          (HRESP),
    .HRDATA         (HRDATA),
    .look_addr      (look_addr),
    .look_fast      (u_ahb.look_fast),
    .fast_we        (u_regs.fast_we_q),
    .fast_addr      (u_regs.fast_addr_q),
    .fast_wdata     (fast_wdata),
    .unit_req       ({acq.req, meas.req, code.req, results.req, chan.req, checked.req}),
    .unit_we        ({acq.we, meas.we, code.we, results.we, chan.we, checked.we}),
    .unit_addr      ({acq.addr, meas.addr, code.addr, results.addr, chan.addr, checked.addr}),
    .unit_wdata     ({acq.wdata, meas.wdata, code.wdata, results.wdata, chan.wdata, checked.wdata}),
    .unit_done      ({acq.done, meas.done, code.done, results.done, chan.done, checked.done}),
    .ctrl_run       (u_regs.run_q),
    .run            (csr.run),
    .capture_ready  (csr.capture_ready),
    .fmt            (u_regs.fmt_q[NUM_BANDS-1:0]),
    .fmt_port       (csr.fmt),
    .threshold      (u_regs.threshold_q),
    .threshold_port (csr.threshold),
    .if_word        (u_regs.if_word_q[NUM_BANDS-1:0]),
    .if_word_port   (csr.if_word),
    .worst_lag_write(u_regs.write_worst_lag),
    .worst_lag_clr  (csr.worst_lag_clr)
);
