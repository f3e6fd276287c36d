// =============================================================================
// design.f : sources shared by every build
// =============================================================================
rtl/pkg/wb_pkg.sv
rtl/pkg/wb_regs_pkg.sv
rtl/engine/wb_engine_pkg.sv
rtl/acq/wb_acq_pkg.sv
rtl/if/wb_bank_if.sv
rtl/if/wb_bank_word_if.sv
rtl/if/wb_coderam_if.sv
rtl/if/wb_csr_if.sv
rtl/if/wb_dump_if.sv
rtl/if/wb_final_if.sv
rtl/if/wb_issue_if.sv
rtl/if/wb_loop_req_if.sv
rtl/if/wb_latch_if.sv
rtl/if/wb_marker_if.sv
rtl/if/wb_meas_if.sv
rtl/if/wb_mix_if.sv
rtl/if/wb_phase_if.sv
rtl/if/wb_psum_if.sv
rtl/if/wb_reg_if.sv
rtl/if/wb_rec_rd_if.sv
rtl/if/wb_replica_if.sv
rtl/if/wb_ring_rd_if.sv
rtl/if/wb_setup_if.sv
rtl/if/wb_snap_if.sv
rtl/if/wb_visit_if.sv
rtl/common/wb_ram_1r1w.sv
rtl/common/wb_ram_sp.sv
rtl/common/wb_regfile_2clk.sv
rtl/common/wb_rst_sync.sv
rtl/common/wb_sync_2ff.sv
rtl/common/wb_add_split.sv
rtl/common/wb_blk_diff.sv
rtl/common/wb_port_reg.sv
rtl/ingest/wb_adc_capture.sv
rtl/ingest/wb_async_fifo.sv
rtl/ingest/wb_ingest.sv
rtl/ingest/wb_sample_fmt.sv
rtl/ingest/wb_sample_ring.sv
rtl/sched/wb_chan_regs.sv
rtl/sched/wb_sched.sv
rtl/sched/wb_sched_core.sv
rtl/sched/wb_sched_select.sv
rtl/sched/wb_sched_status.sv
rtl/sched/wb_sched_visit.sv
rtl/sched/wb_state_access.sv
rtl/sched/wb_state_bank.sv
rtl/sched/wb_state_banks.sv
rtl/engine/wb_accum.sv
rtl/engine/wb_carrier_nco.sv
rtl/engine/wb_code_gen.sv
rtl/engine/wb_code_nco.sv
rtl/engine/wb_code_ram.sv
rtl/engine/wb_code_window.sv
rtl/engine/wb_correlator.sv
rtl/engine/wb_engine.sv
rtl/engine/wb_meas_latch.sv
rtl/engine/wb_mixer.sv
rtl/engine/wb_split_tree.sv
rtl/engine/wb_visit_end.sv
rtl/engine/wb_visit_setup.sv
rtl/dump/wb_dump_results.sv
rtl/dump/wb_dump_stream.sv
rtl/loop/wb_loop_pkg.sv
rtl/loop/wb_loop_queue.sv
rtl/loop/wb_loop_cordic.sv
rtl/loop/wb_loop_mul.sv
rtl/loop/wb_loop_sum.sv
rtl/loop/wb_loop_filter.sv
rtl/loop/wb_loop_core.sv
rtl/loop/wb_loop_assist.sv
rtl/meas/wb_meas.sv
rtl/acq/wb_acq_regs.sv
rtl/acq/wb_acq_capture.sv
rtl/acq/wb_acq_code_fill.sv
rtl/acq/wb_acq_phase.sv
rtl/acq/wb_acq_seq.sv
rtl/acq/wb_acq_lead.sv
rtl/acq/wb_acq_replica.sv
rtl/acq/wb_acq_mix.sv
rtl/acq/wb_acq_corr.sv
rtl/acq/wb_acq_power.sv
rtl/acq/wb_acq_peak.sv
rtl/acq/wb_acq.sv
rtl/host/wb_ahb_slave.sv
rtl/host/wb_host.sv
rtl/host/wb_host_regs.sv
rtl/top/wb_gnss_top.sv
