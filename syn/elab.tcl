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

# core reset distribution
# The design is read again with its hierarchy kept and every net split into
# bits, because the check follows one reset bit from a unit's rst_n back to
# the register that drives it.
yosys design -reset
yosys read_slang -D SYNTHESIS --top wb_gnss_top --keep-hierarchy -f $filelist syn/wb_macros_bb.sv
yosys hierarchy -top wb_gnss_top
yosys opt_clean
yosys splitnets -ports wb_gnss_top
yosys cd wb_gnss_top

proc members {selection} {
  set names [split [string trim [yosys tee -q -s result.string select -list {*}$selection]] "\n"]
  return [lsort [lmap name $names {regsub {^wb_gnss_top/} $name {}}]]
}

# Every unit but the host takes rst_n from a wb_port_reg whose output drives
# nothing else. The host takes the rst_n port.
set units [members {c:* t:$* %d t:wb_port_reg* %d}]
set wrong 0
foreach unit $units {
  yosys select -set net $unit {%x1:+[rst_n]} w:* %i
  set net [members @net]
  if {$unit eq "u_host"} {
    set source [expr {$net eq "rst_n" ? "the rst_n port" : ""}]
  } else {
    yosys select -set register @net {%x1:+[q]} c:* %i t:wb_port_reg* %i
    set register [members @register]
    set source ""
    if {[llength $net] == 1 && [llength $register] == 1
        && [members {@net x:* %i}] eq ""
        && [members {@net %x1 c:* %i}] eq [lsort [concat $register $unit]]
        && [members {@register %x1:+[q] w:* %i}] eq $net} {
      set source "[join $register], alone"
    }
  }
  if {$source eq ""} {
    puts "reset: $unit rst_n from [join $net] ([join [members {@net %x1 c:* %i}]]) FAIL"
    incr wrong
  } else {
    puts "reset: $unit rst_n from $source"
  }
}
if {[lsearch -exact $units u_host] < 0 || [llength $units] < 2} {
  error "no host or no other unit in wb_gnss_top"
}
if {$wrong > 0} {
  error "$wrong units without their own core reset"
}
