// =============================================================================
// wb_sched_env_bind.sv : checker attachment for the scheduler's environment
// =============================================================================
bind wb_sched_core wb_sched_env_chk #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .NUM_BANDS   (NUM_BANDS)
) u_env_chk (
    .clk(clk),
    .unit_rst_n(rst_n),
    .head(csr.head),
    .threshold(csr.threshold),
    .own(own),
    .commit(commit),
    .band(band),
    .enable_valid(enable_valid),
    .enable_ch(enable_ch),
    .enable_ok(enable_ok),
    .enable_start(u_regs.start_cap_q),
    .commit_valid(commit_valid),
    .commit_ch(commit_ch),
    .commit_target(u_regs.target),
    .start_valid(visit.start_valid),
    .start_ready(visit.start_ready),
    .start_ch(visit.start_ch),
    .start_nblk(visit.start_nblk),
    .stop_mask(visit.stop_mask),
    .blk_valid(visit.blk_valid),
    .blk_ch(visit.blk_ch),
    .blk_idx(visit.blk_idx),
    .end_valid(visit.end_valid),
    .end_ch(visit.end_ch),
    .end_nblk(visit.end_nblk),
    .end_track_dump(visit.end_track_dump),
    .end_stopped(visit.end_stopped),
    .end_dump_blk(visit.end_dump_blk),
    .bank_req({eng_sec.req, eng_loop.req, eng_shadow.req, eng_dyn.req, eng_rate.req, eng_cfg.req}),
    .bank_we({eng_sec.we, eng_loop.we, eng_shadow.we, eng_dyn.we, eng_rate.we, eng_cfg.we}),
    .bank_gnt({eng_sec.gnt, eng_loop.gnt, eng_shadow.gnt, eng_dyn.gnt, eng_rate.gnt, eng_cfg.gnt}),
    .bank_rvalid({
      eng_sec.rvalid,
      eng_loop.rvalid,
      eng_shadow.rvalid,
      eng_dyn.rvalid,
      eng_rate.rvalid,
      eng_cfg.rvalid
    })
);
