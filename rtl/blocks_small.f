// =============================================================================
// blocks_small.f : flat-port scheduler wrapper, small build
// =============================================================================
-f rtl/small.f
rtl/blocks/wb_sched_block.sv
