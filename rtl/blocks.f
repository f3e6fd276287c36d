// =============================================================================
// blocks.f : flat-port wrappers of the hardened blocks, large build
// =============================================================================
-f rtl/large.f
rtl/blocks/wb_acq_block.sv
rtl/blocks/wb_acq_front_block.sv
rtl/blocks/wb_code_ram_block.sv
rtl/blocks/wb_dump_block.sv
rtl/blocks/wb_engine_block.sv
rtl/blocks/wb_host_block.sv
rtl/blocks/wb_ingest_block.sv
rtl/blocks/wb_loop_block.sv
rtl/blocks/wb_meas_block.sv
rtl/blocks/wb_sched_banks_block.sv
rtl/blocks/wb_sched_block.sv
rtl/blocks/wb_sched_core_block.sv
