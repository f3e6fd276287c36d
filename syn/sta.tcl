# =============================================================================
# sta.tcl : timing of a synthesized or routed netlist
# =============================================================================
set out $::env(WB_OUT)
file mkdir $out

foreach lib $::env(WB_LIBS) {
  read_liberty $lib
}
read_verilog $::env(WB_NETLIST)
if {[info exists ::env(WB_TOP)]} {
  link_design $::env(WB_TOP)
} else {
  link_design wb_gnss_top
}
read_sdc $::env(WB_SDC)

# a routed netlist brings its clock tree and extracted parasitics
if {[info exists ::env(WB_SPEF)]} {
  set_propagated_clock [all_clocks]
  read_spef $::env(WB_SPEF)
}

# mean insertion delay of a hardened block's own tree, whose flop clock pin
# the block's port delays are given from (syn/blocks/block_ports.tcl)
set clock_insertion none
if {[info exists ::env(WB_BLOCK_PORTS)]} {
  source $::env(WB_ROOT)/syn/blocks/block_ports.tcl
  lassign [wb_clock_insertion] clock_insertion reference
  # the port delays of the budget file, so a block is signed off against the
  # budgets as they stand and not only as its run applied them
  wb_block_ports $reference
  wb_chip_ports
}

# paths with less slack than this before placement are listed one by one
set near_margin_ps 250

# -----------------------------------------------------------------------------
# Path helpers
# -----------------------------------------------------------------------------
# Logic depth counts the cells between launch and capture, so the launching
# register or macro output is not counted.
proc logic_depth {path_end} {
  set points [get_property $path_end points]
  set depth 0
  foreach point $points {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output" && ![get_property $pin is_port]} {
      incr depth
    }
  }
  if {![get_property [get_property [lindex $points 0] pin] is_port]} {
    incr depth -1
  }
  return $depth
}

proc write_paths {file_name path_ends} {
  set channel [open $file_name w]
  puts $channel "slack_ps\tdepth\tstartpoint\tendpoint"
  foreach path_end $path_ends {
    puts $channel [format "%.1f\t%d\t%s\t%s" \
      [get_property $path_end slack] [logic_depth $path_end] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
  }
  close $channel
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
# A path search frees the path ends of the one before, so every list is used
# up before the next search.
proc core_paths {path_ends} {
  set core {}
  foreach path_end $path_ends {
    set clock [get_property $path_end endpoint_clock]
    if {$clock ne "" && [get_name $clock] eq "clk"} {
      lappend core $path_end
    }
  }
  return $core
}

# Path ends come sorted within their path group only, and a set_max_delay
# crossing forms a group of its own, so the worst is searched for.
proc first_slack {path_ends} {
  if {[llength $path_ends] == 0} {
    return "none"
  }
  set worst [get_property [lindex $path_ends 0] slack]
  foreach path_end $path_ends {
    set slack [get_property $path_end slack]
    if {$slack < $worst} {
      set worst $slack
    }
  }
  return [format "%.1f" $worst]
}

set flops 0
foreach cell [all_registers -edge_triggered] {
  if {![get_property $cell is_memory]} {
    incr flops
  }
}

set path_ends [core_paths [find_timing_paths -path_delay max \
  -group_path_count 2000 -endpoint_path_count 1]]
if {[llength $path_ends] == 0} {
  puts "sta: no constrained paths on clk"
  exit 1
}
set worst [first_slack $path_ends]
write_paths $out/paths.tsv $path_ends

set from_registers [first_slack [core_paths [find_timing_paths -path_delay max \
  -from [all_registers -clock_pins] -group_path_count 1 -endpoint_path_count 1]]]
set from_inputs [first_slack [core_paths [find_timing_paths -path_delay max \
  -from [all_inputs] -group_path_count 1 -endpoint_path_count 1]]]
set to_outputs [first_slack [core_paths [find_timing_paths -path_delay max \
  -to [all_outputs] -group_path_count 1 -endpoint_path_count 1]]]

set failing_count [llength [find_timing_paths -path_delay max -slack_max 0 \
  -group_path_count 200000 -endpoint_path_count 1]]

# every endpoint with less than the margin left, the worst path of each
set near_ends [core_paths [find_timing_paths -path_delay max -slack_max $near_margin_ps \
  -group_path_count 200000 -endpoint_path_count 1]]
write_paths $out/near_paths.tsv $near_ends
set near_count [llength $near_ends]

# the two clock crossings and the ADC domain, where the design has one
proc clock_pair_slack {from to delay} {
  return [first_slack [find_timing_paths -path_delay $delay -from [get_clocks $from] \
    -to [get_clocks $to] -group_path_count 1 -endpoint_path_count 1]]
}
set crossing_in none
set crossing_out none
set adc_domain none
set adc_domain_hold none
if {[llength [get_clocks -quiet adc_clk]] > 0} {
  set crossing_in [clock_pair_slack adc_clk clk max]
  set crossing_out [clock_pair_slack clk adc_clk max]
  set adc_domain [clock_pair_slack adc_clk adc_clk max]
  set adc_domain_hold [clock_pair_slack adc_clk adc_clk min]
}

set channel [open $out/summary.txt w]
puts $channel "clock_period_ps [get_property [get_clocks clk] period]"
puts $channel "clock_count [llength [all_clocks]]"
puts $channel "worst_setup_slack_ps $worst"
puts $channel "worst_setup_slack_all_clocks_ps [format %.1f [worst_slack -max]]"
puts $channel "total_negative_slack_ps [format %.1f [total_negative_slack -max]]"
puts $channel "failing_endpoints $failing_count"
puts $channel "worst_slack_from_registers_ps $from_registers"
puts $channel "worst_slack_from_inputs_ps $from_inputs"
puts $channel "worst_slack_to_outputs_ps $to_outputs"
puts $channel "crossing_into_core_slack_ps $crossing_in"
puts $channel "crossing_out_of_core_slack_ps $crossing_out"
puts $channel "adc_domain_slack_ps $adc_domain"
puts $channel "adc_domain_hold_slack_ps $adc_domain_hold"
puts $channel "worst_hold_slack_ps [format %.1f [worst_slack -min]]"
puts $channel "total_negative_hold_slack_ps [format %.1f [total_negative_slack -min]]"
puts $channel "clock_insertion_ps $clock_insertion"
puts $channel "flip_flops $flops"
puts $channel "latches [llength [all_registers -level_sensitive]]"
puts $channel "near_margin_ps $near_margin_ps"
puts $channel "near_endpoints $near_count"
close $channel

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
report_checks -path_delay max -to [get_clocks clk] -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/worst_paths.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.rpt
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/hold_paths.rpt

# -----------------------------------------------------------------------------
# Port checks
# -----------------------------------------------------------------------------
# ports.tsv lists, by bus, every path from an input to an output and every
# output that is not driven straight from a register, each with whether
# syn/blocks/block_ports.tcl agrees to it.
proc bus_name {object} {
  regsub {\[[0-9]+\]$} [get_full_name $object] {} base
  return $base
}

proc agreed_output {block output} {
  foreach crossing $::wb_crossings {
    lassign $crossing side sender ports
    if {[string match $sender $block] && [lsearch -exact $ports $output] >= 0} {
      return 1
    }
  }
  return 0
}

proc agreed_path {block input output} {
  foreach row $::wb_port_paths {
    lassign $row pattern inputs outputs
    if {[string match $pattern $block] && [lsearch -exact $inputs $input] >= 0
        && [lsearch -exact $outputs $output] >= 0} {
      return 1
    }
  }
  return 0
}

# Cell output pins and input ports that drive the net of a pin
proc net_drivers {pin} {
  set drivers {}
  foreach object [get_fanin -to $pin -flat -pin_levels 1] {
    if {[get_full_name $object] ne [get_full_name $pin]} {
      lappend drivers $object
    }
  }
  return $drivers
}

# Register of the RTL that a flop belongs to, without the bit index and
# the cell type that synthesis appends
proc register_name {cell} {
  regsub {\$_.*$} $cell {} name
  regsub {(\[[0-9]+\])+$} $name {} name
  return $name
}

# Registers and inputs whose paths end at a port, the first few by name
proc fanin_registers {port} {
  set names {}
  foreach start [get_fanin -to [get_ports $port] -flat -startpoints_only -trace_arcs timing] {
    if {[get_property $start is_port]} {
      lappend names [get_full_name $start]
    } else {
      lappend names [register_name [get_full_name [get_cells -of_objects $start]]]
    }
  }
  set names [lsort -unique $names]
  set text [join [lrange $names 0 2] " "]
  if {[llength $names] > 3} {
    append text " and [expr {[llength $names] - 3}] more"
  }
  return $text
}

# What drives an output through buffers and inverters, as a kind and an
# object: register, macro, logic, input, constant or undriven. A flop of the
# library with only a QN output is followed by an inverter, so inverters are
# passed as well as buffers.
proc output_source {port registers} {
  set pin $port
  while {1} {
    set drivers [net_drivers $pin]
    if {[llength $drivers] > 1} {
      return [list logic ""]
    }
    if {[llength $drivers] == 0} {
      # a tie cell has no timing arc to follow
      set net [get_nets -quiet [get_full_name $pin]]
      foreach net_pin [get_pins -quiet -of_objects $net] {
        if {[get_property $net_pin direction] eq "output"} {
          return [list constant ""]
        }
      }
      return [list undriven ""]
    }
    set driver [lindex $drivers 0]
    if {[get_property $driver is_port]} {
      return [list input $driver]
    }
    set cell [get_cells -of_objects $driver]
    if {[dict exists $registers [get_full_name $cell]]} {
      return [list [dict get $registers [get_full_name $cell]] $driver]
    }
    if {![get_property $cell is_buffer] && ![get_property $cell is_inverter]} {
      return [list logic $driver]
    }
    set pin [get_pins -of_objects $cell -filter "direction == input"]
  }
}

proc port_checks {file_name block} {
  set registers [dict create]
  foreach cell [all_registers -cells] {
    dict set registers [get_full_name $cell] \
      [expr {[get_property $cell is_memory] ? "macro" : "register"}]
  }
  set clock_ports {}
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      lappend clock_ports [get_full_name $source]
    }
  }

  # paths from inputs, by pair of buses
  set pairs [dict create]
  foreach output [all_outputs] {
    foreach start [get_fanin -to $output -flat -startpoints_only -trace_arcs timing] {
      if {[get_property $start is_port] && [get_property $start direction] eq "input"
          && [lsearch -exact $clock_ports [get_full_name $start]] < 0} {
        dict lappend pairs "[bus_name $start] [bus_name $output]" [list $start $output]
      }
    }
  }

  # drivers of outputs, and the outputs of each driving register
  set sources [dict create]
  set register_ports [dict create]
  foreach output [all_outputs] {
    lassign [output_source $output $registers] kind driver
    dict set sources [get_full_name $output] [list $kind $driver]
    if {$kind eq "register"} {
      dict lappend register_ports [get_full_name $driver] [get_full_name $output]
    }
  }

  # A register that drives an output may also feed its own next value, but
  # nothing else. The bits of one register of the RTL are taken together.
  foreach output [all_outputs] {
    lassign [dict get $sources [get_full_name $output]] kind driver
    if {$kind ne "register"} {
      continue
    }
    set cell [get_full_name [get_cells -of_objects $driver]]
    set register [register_name $cell]
    set own [dict get $register_ports [get_full_name $driver]]
    foreach end [get_fanout -from $driver -flat -endpoints_only -trace_arcs timing] {
      if {[get_property $end is_port]} {
        set allowed [expr {[lsearch -exact $own [get_full_name $end]] >= 0}]
      } else {
        set allowed [expr {[register_name [get_full_name [get_cells -of_objects $end]]]
                           eq $register}]
      }
      if {!$allowed} {
        dict set sources [get_full_name $output] \
          [list shared $driver "$cell also drives [get_full_name $end]"]
        break
      }
    }
  }

  set channel [open $file_name w]
  dict for {pair bits} $pairs {
    lassign $pair input output
    set delay 0.0
    foreach path_end [find_timing_paths -path_delay max -unconstrained \
                        -from [lsort -unique [lmap bit $bits {lindex $bit 0}]] \
                        -to [lsort -unique [lmap bit $bits {lindex $bit 1}]] \
                        -group_path_count 1 -endpoint_path_count 1] {
      set points [get_property $path_end points]
      set through [expr {[get_property [lindex $points end] arrival]
                         - [get_property [lindex $points 0] arrival]}]
      set delay [expr {max($delay, $through)}]
    }
    puts $channel [format "path\t%s\t%s\t%d\t%.1f\t%d" $input $output [llength $bits] \
      $delay [agreed_path $block $input $output]]
  }
  # one line per bus and kind, with the first bit's driver
  set counts [dict create]
  set details [dict create]
  dict for {output source} $sources {
    lassign $source kind driver detail
    if {$kind ne "register"} {
      regsub {\[[0-9]+\]$} $output {} bus
      dict incr counts "$bus $kind"
      if {![dict exists $details "$bus $kind"]} {
        if {$driver ne "" && $detail eq ""} {
          set detail [get_full_name $driver]
        }
        if {$kind eq "logic"} {
          append detail " from [fanin_registers $output]"
        }
        dict set details "$bus $kind" $detail
      }
    }
  }
  dict for {key bits} $counts {
    lassign $key bus kind
    puts $channel [format "output\t%s\t%d\t%s\t%d\t%s" $bus $bits $kind \
      [agreed_output $block $bus] [dict get $details $key]]
  }
  puts $channel "end [llength [all_outputs]] outputs"
  close $channel
}

if {[info exists ::env(WB_PORT_CHECKS)] && $::env(WB_PORT_CHECKS)} {
  source $::env(WB_ROOT)/syn/blocks/block_ports.tcl
  port_checks $out/ports.tsv [wb_block_name]
}
