// =============================================================================
// wb_test_forward.svh : a model case with visits forwarded from the write-back
// =============================================================================
class wb_test_forward extends wb_test_base;
  int     visits;
  int     forwards;
  longint first_forward = -1;
  bit     watching;

  function new(wb_tb_env env);
    super.new(env);
  endfunction

  virtual task run();
    if (!env.load_case()) return;
    watching = 1'b1;
    fork
      watch();
    join_none
    env.run_script();
    watching = 1'b0;
    env.scoreboard.check_state(env.master);

    tb_note($sformatf(
            "%0d visits, %0d read from the write-back buffer, the first at cycle %0d",
            visits,
            forwards,
            first_forward
            ));
    if (forwards == 0) tb_error("no visit read its state from the write-back buffer");
  endtask

  // The forward is counted on the issue step that the covergroup cg_forward
  // samples. Records and final state are checked by the scoreboard alone.
  task automatic watch();
`ifdef WB_GATE_LEVEL
    tb_error("the issue step of the scheduler is not visible in a netlist");
`else
    while (watching) begin
      @(posedge $root.tb_top.clk);
      #2;
      if ($root.tb_top.dut.u_sched.u_core.u_visit.issue_go === 1'b1) begin
        visits++;
        if ($root.tb_top.dut.u_sched.u_core.u_visit.issue_fwd_q === 1'b1) begin
          forwards++;
          if (first_forward < 0) first_forward = env.master.cycle;
        end
      end
    end
`endif
  endtask
endclass
