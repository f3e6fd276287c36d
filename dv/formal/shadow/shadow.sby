# =============================================================================
# shadow.sby : a shadow commit applies at exactly one dump
# =============================================================================
[tasks]
shadow_prove
shadow_cover

[options]
shadow_prove: mode prove
shadow_prove: depth 6
shadow_cover: mode cover
shadow_cover: depth 40

[engines]
shadow_prove: smtbmc bitwuzla
shadow_cover: smtbmc yices

[script]
shadow_prove: read_slang -U SYNTHESIS -G WB_DEPTH=4 -D PROVE_BLOCKS -D PROVE_SHADOW --top wb_sched_formal -f files.f
shadow_cover: read_slang -U SYNTHESIS -G WB_DEPTH=4 -D PROVE_SHADOW -D COVER_SHADOW --top wb_sched_formal -f files.f
prep -top wb_sched_formal
memory_map
opt_clean
techmap -map +/techmap.v t:$dff t:$sdff t:$dffe t:$sdffe t:$sdffce
splitcells
opt_clean -purge

[files]
../sched/files.f
../../../rtl/pkg/wb_pkg.sv
../../../rtl/if/wb_visit_if.sv
../../../rtl/if/wb_bank_if.sv
../../../rtl/common/wb_ram_1r1w.sv
../../../rtl/common/wb_port_reg.sv
../../../rtl/sched/wb_sched_status.sv
../../../rtl/sched/wb_sched_select.sv
../../../rtl/sched/wb_sched_visit.sv
../sched/wb_sched_formal.sv
