// =============================================================================
// wb_cov_file.sv : one coverage data file per simulation run
// =============================================================================
// Every run of a coverage build writes its own file, because the unit targets
// run several seeds and builds from the same folder and would overwrite a
// shared one.
module wb_cov_file;
  import "DPI-C" context function void wb_cov_file_open();

  initial wb_cov_file_open();
endmodule

// Testbench tops of the unit and top-level tests. A bind to a module that a
// build does not have is ignored.
bind tb_acq wb_cov_file u_cov_file ();
bind tb_chan_regs wb_cov_file u_cov_file ();
bind tb_code_ram wb_cov_file u_cov_file ();
bind tb_dump wb_cov_file u_cov_file ();
bind tb_engine wb_cov_file u_cov_file ();
bind tb_host wb_cov_file u_cov_file ();
bind tb_ingest wb_cov_file u_cov_file ();
bind tb_loop wb_cov_file u_cov_file ();
bind tb_meas wb_cov_file u_cov_file ();
bind tb_ram wb_cov_file u_cov_file ();
bind tb_sched wb_cov_file u_cov_file ();
bind tb_top wb_cov_file u_cov_file ();
