# =============================================================================
# elab.tcl : elaborate one build and check its structure
# =============================================================================
yosys -import

set filelist $::env(WB_FILELIST)

yosys read_slang -D SYNTHESIS --top wb_gnss_top -f $filelist syn/wb_macros_bb.sv
yosys hierarchy -check -top wb_gnss_top
yosys proc

# undriven nets
# The slang frontend drives a variable that nothing assigns with a constant X
# through a buffer, which check does not report, so those buffers are listed.
set tmp [expr {[info exists ::env(TMPDIR)] ? $::env(TMPDIR) : "/tmp"}]
set rtlil [file join $tmp "wb_elab_[pid].il"]
yosys write_rtlil $rtlil
set handle [open $rtlil]
set module ""
set in_buf 0
set x_input ""
set undriven {}
while {[gets $handle line] >= 0} {
  if {[regexp {^module (\S+)} $line -> name]} {
    set module $name
  } elseif {[regexp {^\s*cell \$buf } $line]} {
    set in_buf 1
    set x_input ""
  } elseif {$in_buf && [regexp {^\s*connect \\A (.*)$} $line -> net]} {
    if {[regexp {[0-9]+'x} $net]} {
      set x_input $net
    }
  } elseif {$in_buf && [regexp {^\s*connect \\Y (.*)$} $line -> net]} {
    if {$x_input ne ""} {
      lappend undriven "$module $net"
    }
  } elseif {[regexp {^\s*end$} $line]} {
    set in_buf 0
  }
}
close $handle
file delete $rtlil
if {[llength $undriven] > 0} {
  foreach item $undriven {
    puts "undriven: $item"
  }
  error "[llength $undriven] undriven nets"
}

yosys opt_clean

# latches, then loops and multiply driven nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
