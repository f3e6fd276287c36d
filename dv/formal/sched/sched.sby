# =============================================================================
# sched.sby : scheduler block order, visit bound, retire and reach
# =============================================================================
[tasks]
blocks_prove
bound_prove
bound_late_prove
retire_prove
reach_cover
forward_small_cover
forward_large_cover

[options]
blocks_prove: mode prove
blocks_prove: depth 6
bound_prove: mode prove
bound_prove: depth 8
bound_late_prove: mode prove
bound_late_prove: depth 8
retire_prove: mode prove
retire_prove: depth 6
reach_cover: mode cover
reach_cover: depth 24
forward_small_cover: mode cover
forward_small_cover: depth 50
forward_large_cover: mode cover
forward_large_cover: depth 50

[engines]
blocks_prove: smtbmc bitwuzla
bound_prove: abc pdr
bound_late_prove: abc pdr
retire_prove: smtbmc bitwuzla
reach_cover: smtbmc yices
forward_small_cover: smtbmc yices
forward_large_cover: smtbmc yices

[script]
# The builds' write-back buffer of four entries and end pipeline of two
# waiting reports. Both bound tasks take the facts of blocks_prove as
# assumptions (ASSUME_BLOCKS). The forward covers give the selection tree the
# register stages of the small build (16 leaves) and the large build (64).
blocks_prove: read_slang -U SYNTHESIS -G WB_DEPTH=4 -D PROVE_BLOCKS --top wb_sched_formal -f files.f
bound_prove: read_slang -U SYNTHESIS -G WB_DEPTH=4 -D PROVE_BOUND -D PROMPT_END -D PROVE_BLOCKS -D ASSUME_BLOCKS --top wb_sched_formal -f files.f
bound_late_prove: read_slang -U SYNTHESIS -G WB_DEPTH=4 -D PROVE_BOUND -D PROVE_BLOCKS -D ASSUME_BLOCKS --top wb_sched_formal -f files.f
retire_prove: read_slang -U SYNTHESIS -G WB_DEPTH=4 -D PROVE_BLOCKS -D PROVE_RETIRE --top wb_sched_formal -f files.f
reach_cover: read_slang -U SYNTHESIS -G WB_DEPTH=4 -D COVER_SCHED --top wb_sched_formal -f files.f
forward_small_cover: read_slang -U SYNTHESIS -G WB_DEPTH=4 -G SELECT_WIDTH=16 -D COVER_FORWARD -D FORWARD_PLAIN --top wb_sched_formal -f files.f
forward_large_cover: read_slang -U SYNTHESIS -G WB_DEPTH=4 -G SELECT_WIDTH=64 -D COVER_FORWARD -D FORWARD_PLAIN --top wb_sched_formal -f files.f
prep -top wb_sched_formal
memory_map
opt_clean
techmap -map +/techmap.v t:$dff t:$sdff t:$dffe t:$sdffe t:$sdffce
splitcells
opt_clean -purge

[files]
files.f
../../../rtl/pkg/wb_pkg.sv
../../../rtl/if/wb_visit_if.sv
../../../rtl/if/wb_bank_if.sv
../../../rtl/common/wb_ram_1r1w.sv
../../../rtl/common/wb_port_reg.sv
../../../rtl/sched/wb_sched_status.sv
../../../rtl/sched/wb_sched_select.sv
../../../rtl/sched/wb_sched_visit.sv
wb_sched_formal.sv
