// =============================================================================
// blocks_small.f : flat-port scheduler wrappers, small build
// =============================================================================
-f rtl/small.f
rtl/blocks/wb_sched_banks_block.sv
rtl/blocks/wb_sched_block.sv
rtl/blocks/wb_sched_core_block.sv
