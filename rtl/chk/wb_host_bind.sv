// =============================================================================
// wb_host_bind.sv : checker attachment for the host unit
// =============================================================================
bind wb_host wb_host_chk u_host_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .HREADY      (HREADY),
    .HREADYOUT   (HREADYOUT),
    .HRESP       (HRESP),
    .HRDATA      (HRDATA),
    .fast_we     (fast_we),
    .bus_req     (bus.req),
    .bus_we      (bus.we),
    .bus_addr    (bus.addr),
    .bus_wdata   (bus.wdata),
    .bus_done    (bus.done),
    .chan_req    (chan.req),
    .chan_done   (chan.done),
    .results_req (results.req),
    .results_done(results.done),
    .code_req    (code.req),
    .code_done   (code.done)
);
