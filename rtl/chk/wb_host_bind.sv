// =============================================================================
// wb_host_bind.sv : checker attachment for the host unit
// =============================================================================
bind wb_host wb_host_chk #(
    .NUM_BANDS(NUM_BANDS)
) u_host_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .HSEL         (HSEL),
    .HTRANS       (HTRANS),
    .HWRITE       (HWRITE),
    .HREADY       (HREADY),
    .HREADYOUT    (HREADYOUT),
    .HRESP        (HRESP),
    .HRDATA       (HRDATA),
    .look_addr    (look_addr),
    .look_fast    (look_fast),
    .fast_we      (fast_we),
    .fast_addr    (fast_addr),
    .fast_wdata   (fast_wdata),
    .bus_req      (bus.req),
    .bus_we       (bus.we),
    .bus_addr     (bus.addr),
    .bus_wdata    (bus.wdata),
    .bus_done     (bus.done),
    .chan_req     (chan.req),
    .chan_done    (chan.done),
    .results_req  (results.req),
    .results_done (results.done),
    .code_req     (code.req),
    .code_done    (code.done),
    .ctrl_run     (u_regs.run_q),
    .run          (csr.run),
    .capture_ready(csr.capture_ready),
    .if_word      (csr.if_word)
);
