# =============================================================================
# block_ports.tcl : port delays of a hardened block
# =============================================================================
# Times are in ps. Every port is timed against the clock at the flops of the
# neighbouring block. The top balances every flop of the chip to one insertion
# delay, so the neighbour's flops see the clock when this block's own flops
# do: `insertion` is the mean clock arrival at this block's flops, 0 with an
# ideal clock and the block's own tree once it has one.

# A path between two blocks gets 733 ps inside the driving block, 200 ps of
# top-level wire and 734 ps inside the receiving block, so each port sees the
# other side's share as its external delay.
set wb_wire_budget  200
set wb_block_budget 733
set wb_hold_delay   50

# Ports whose bus or bit name is one of `names`. A bus pattern such as
# name[*] fails when the block has no such bus, so names are compared here.
proc wb_ports_named {names} {
  set ports {}
  foreach port [concat [all_inputs] [all_outputs]] {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} base
    if {[lsearch -exact $names $base] >= 0} {
      lappend ports $port
    }
  }
  return $ports
}

proc wb_block_ports {insertion} {
  global wb_wire_budget wb_block_budget wb_hold_delay
  set period     [get_property [get_clocks clk] period]
  set port_delay [expr {$wb_wire_budget + $wb_block_budget}]

  set inputs  [delete_from_list [all_inputs] [get_ports clk]]
  set outputs [all_outputs]
  set_input_delay  -clock clk -max [expr {$port_delay + $insertion}] $inputs
  set_input_delay  -clock clk -min [expr {$wb_hold_delay + $insertion}] $inputs
  set_output_delay -clock clk -max [expr {$port_delay - $insertion}] $outputs
  set_output_delay -clock clk -min [expr {$wb_hold_delay - $insertion}] $outputs

  # ---------------------------------------------------------------------------
  # Agreed budgets (layout document, section 3)
  # ---------------------------------------------------------------------------
  # Register-driven ports: the far side launches straight from a register,
  # 100 ps clock to output, and the top adds 200 ps of wire.
  #   visit_stop_mask  : the scheduler's stopping register
  #   visit_start_rate : the scheduler's visit context register (ctx_rate_q)
  #   meas_sample      : the measurement unit's arm_sample_q
  foreach port [wb_ports_named {visit_stop_mask visit_start_rate meas_sample}] {
    if {[get_property $port direction] eq "input"} {
      set_input_delay -clock clk -max [expr {300 + $insertion}] $port
    } else {
      # this block is the far side: the port leaves within 100 ps of the clock
      set_output_delay -clock clk -max [expr {$period - 100 - $insertion}] $port
    }
  }

  # The sample ring read and the code RAM port reach a RAM macro through the
  # top's select logic: 200 ps of wire, 150 ps of select and 50 ps of setup.
  set macro_outputs [wb_ports_named {ring_rd_en ring_rd_band ring_rd_addr \
    code_req code_we code_addr code_wdata}]
  if {[llength $macro_outputs] > 0} {
    set_output_delay -clock clk -max [expr {400 - $insertion}] $macro_outputs
  }
}

# Mean clock arrival at the flops of the block, from the propagated clock.
proc wb_clock_insertion {} {
  set sum 0.0
  set count 0
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set arrival [get_property $pin arrival_max_rise]
    if {$arrival ne "" && $arrival ne "INF" && $arrival ne "-INF"} {
      set sum [expr {$sum + $arrival}]
      incr count
    }
  }
  if {$count == 0} {
    error "wb_clock_insertion: no clocked register pin"
  }
  return [format "%.1f" [expr {$sum / $count}]]
}
