# =============================================================================
# elab.tcl : elaborate one build and check its structure
# =============================================================================
yosys -import

set filelist $::env(WB_FILELIST)

read_slang -D SYNTHESIS --top wb_gnss_top -f $filelist syn/wb_macros_bb.sv
hierarchy -check -top wb_gnss_top
proc
opt_clean

# latches, then loops, undriven and multiply driven nets
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
check -assert
