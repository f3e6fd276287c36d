# =============================================================================
# chan_regs.sby : head age of the enable and commit checks
# =============================================================================
[tasks]
margin_prove
margin_cover
stored_bmc
drain_prove
drain_cover

[options]
margin_prove: mode prove
margin_prove: depth 4
margin_cover: mode cover
margin_cover: depth 30
stored_bmc: mode bmc
stored_bmc: depth 48
drain_prove: mode prove
drain_prove: depth 4
drain_cover: mode cover
drain_cover: depth 30

[engines]
margin_prove: smtbmc bitwuzla
margin_cover: smtbmc yices
stored_bmc: smtbmc bitwuzla
drain_prove: smtbmc bitwuzla
drain_cover: smtbmc yices

[script]
margin_prove: read_slang -U SYNTHESIS --top wb_chan_regs_formal -f files.f
margin_cover: read_slang -U SYNTHESIS -D COVER_CHAN_REGS --top wb_chan_regs_formal -f files.f
stored_bmc: read_slang -U SYNTHESIS -D PROVE_STORED --top wb_chan_regs_formal -f files.f
drain_prove: read_slang -U SYNTHESIS -D PROVE_STORED -G STEP_MIN=1 --top wb_chan_regs_formal -f files.f
drain_cover: read_slang -U SYNTHESIS -D COVER_CHAN_REGS -G STEP_MIN=1 --top wb_chan_regs_formal -f files.f
prep -top wb_chan_regs_formal

[files]
files.f
../../../rtl/pkg/wb_pkg.sv
../../../rtl/pkg/wb_regs_pkg.sv
../../../rtl/if/wb_reg_if.sv
../../../rtl/if/wb_bank_word_if.sv
../../../rtl/common/wb_blk_diff.sv
../../../rtl/sched/wb_chan_regs.sv
wb_chan_regs_formal.sv
