# =============================================================================
# elab.tcl : elaborate one build and check its structure
# =============================================================================
yosys -import

set filelist $::env(WB_FILELIST)

yosys read_slang -D SYNTHESIS --top wb_gnss_top -f $filelist syn/wb_macros_bb.sv
yosys hierarchy -check -top wb_gnss_top
yosys proc
yosys opt_clean

# latches, then loops, undriven and multiply driven nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
