// =============================================================================
// chk.f : bound checkers, simulation only
// =============================================================================
rtl/chk/wb_chk_reset.sv
rtl/chk/wb_async_fifo_chk.sv
rtl/chk/wb_code_ram_chk.sv
rtl/chk/wb_dump_chk.sv
rtl/chk/wb_dump_stream_chk.sv
rtl/chk/wb_engine_chk.sv
rtl/chk/wb_host_chk.sv
rtl/chk/wb_ingest_chk.sv
rtl/chk/wb_loop_chk.sv
rtl/chk/wb_meas_chk.sv
rtl/chk/wb_sched_chk.sv
rtl/chk/wb_sched_env_chk.sv
rtl/chk/wb_dump_bind.sv
rtl/chk/wb_engine_bind.sv
rtl/chk/wb_host_bind.sv
rtl/chk/wb_ingest_bind.sv
rtl/chk/wb_loop_bind.sv
rtl/chk/wb_meas_bind.sv
rtl/chk/wb_sched_bind.sv
rtl/chk/wb_sched_env_bind.sv
rtl/chk/wb_acq_chk.sv
rtl/chk/wb_acq_bind.sv
