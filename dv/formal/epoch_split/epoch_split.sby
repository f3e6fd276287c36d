# =============================================================================
# epoch_split.sby : pre-epoch and post-epoch sums add up to the block
# =============================================================================
[tasks]
prove_smt
prove_pdr

[options]
mode prove
prove_smt: depth 1

[engines]
prove_smt: smtbmc yices
prove_pdr: abc pdr

[script]
read_slang wb_pkg.sv wb_split_tree.sv wb_split_tree_formal.sv --top wb_split_tree_formal
prep -top wb_split_tree_formal

[files]
../../../rtl/pkg/wb_pkg.sv
../../../rtl/engine/wb_split_tree.sv
wb_split_tree_formal.sv
