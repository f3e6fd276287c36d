# =============================================================================
# block_ports.tcl : port delays of a hardened block
# =============================================================================
# Times are in ps. Every port is timed against the clock at the flops of the
# neighbouring block. The top balances every flop of the chip to one insertion
# delay, so the neighbour's flops see the clock when this block's own flops
# do. Once the block has its tree, each delay is given from the clock pin of
# one of its own flops (-reference_pin), which carries that arrival at every
# corner; with an ideal clock the delays are given from the clock port.

# Every signal between two blocks leaves a register of its sender through at
# most a port buffer, so the sender's side of a crossing is 200 ps from the
# clock, the top adds 200 ps of wire and the receiver keeps the rest of the
# cycle. The exceptions are the crossings of wb_crossings, each written once
# with its sender's side, which sets the output delay of the sending block and
# the input delay of the receiving block from the same figure.
set ::wb_wire_budget   200
set ::wb_sender_budget 200
set ::wb_hold_delay    50

# Name of the block being timed: the sign-off timing links WB_TOP and the
# flow names its design DESIGN_NAME.
proc wb_block_name {} {
  if {[info exists ::env(WB_TOP)]} {
    return $::env(WB_TOP)
  }
  return $::env(DESIGN_NAME)
}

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

# Ports named adc_* belong to the ADC clock and are constrained against it by
# the block's own SDC, so the core budget leaves them alone.
proc wb_core_ports {ports} {
  set core {}
  foreach port $ports {
    if {![string match adc_* [get_full_name $port]]} {
      lappend core $port
    }
  }
  return $core
}

proc wb_port_delay {command limit delay ports reference} {
  if {[llength $ports] == 0} {
    return
  }
  set reference_args {}
  if {$reference ne ""} {
    set reference_args [list -reference_pin $reference]
  }
  $command -clock clk $limit $delay {*}$reference_args $ports
}

# ---------------------------------------------------------------------------
# Agreed crossings
# ---------------------------------------------------------------------------
# One row per crossing: the sender's side in ps from the clock, the sending
# block (a glob on its top module), its output ports, the receiving block and
# its input ports. The layout results list the same rows.
set ::wb_crossings {
  {300  wb_meas_block       {meas_pending}
                            wb_engine_block {meas_pending}}
  {300  wb_sched*block      {visit_stop_mask}
                            wb_engine_block {visit_stop_mask}}
  {300  wb_sched*block      {csr_active}
                            wb_host_block {csr_active}}
  {300  wb_sched*block      {meas_active meas_overrun meas_pos}
                            wb_meas_block {meas_active meas_overrun meas_pos}}
  {300  wb_sched*block      {loop_stopping}
                            wb_loop_block {loop_stopping}}
  {1317 wb_sched*block      {loop_rate_gnt loop_row_gnt}
                            wb_loop_block {loop_rate_gnt loop_row_gnt}}
  {1317 wb_dump_block       {rec_gnt}
                            wb_loop_block {rec_gnt}}
  {1067 wb_engine_block     {ring_rd_en ring_rd_band ring_rd_addr}
                            wb_ingest_block {ring_rd_en ring_rd_band ring_rd_addr}}
  {1067 wb_engine_block     {code_req code_addr}
                            wb_code_ram_block {code_req code_addr}}
  {1000 wb_acq*block        {code_req code_addr}
                            wb_code_ram_block {acq_req acq_addr}}
  {400  wb_ingest_block     {ring_rd_data}
                            wb_engine_block {ring_rd_data}}
  {400  wb_code_ram_block   {code_rdata}
                            wb_engine_block {code_rdata}}
  {400  wb_code_ram_block   {acq_rdata}
                            wb_acq*block {code_rdata}}
  {400  wb_code_ram_block   {regs_rdata}
                            wb_host_block {regs_code_rdata}}
  {400  wb_acq_front_block  {samples}
                            wb_acq_mix {samples}}
  {400  wb_sched*block      {visit_start_cfg visit_start_dyn visit_start_acc visit_start_sec}
                            wb_engine_block {visit_start_cfg visit_start_dyn visit_start_acc
                              visit_start_sec}}
  {400  wb_sched*block      {loop_rate_rdata loop_row_rdata}
                            wb_loop_block {loop_rate_rdata loop_row_rdata}}
  {400  wb_dump_block       {rec_rdata}
                            wb_loop_block {rec_rdata}}
  {400  wb_dump_block       {regs_rdata}
                            wb_host_block {regs_results_rdata}}
  {1067 wb_sched_core_block {bank_cfg_req bank_rate_req bank_dyn_req bank_shadow_req
                              bank_loop_req bank_sec_req}
                            wb_sched_banks_block {bank_cfg_req bank_rate_req bank_dyn_req
                              bank_shadow_req bank_loop_req bank_sec_req}}
  {1167 wb_sched_core_block {bank_cfg_we bank_cfg_ch bank_cfg_wdata
                              bank_rate_we bank_rate_ch bank_rate_wdata
                              bank_dyn_we bank_dyn_ch bank_dyn_wdata
                              bank_shadow_we bank_shadow_ch bank_shadow_wdata
                              bank_loop_we bank_loop_ch bank_loop_wdata
                              bank_sec_we bank_sec_ch bank_sec_wdata}
                            wb_sched_banks_block {bank_cfg_we bank_cfg_ch bank_cfg_wdata
                              bank_rate_we bank_rate_ch bank_rate_wdata
                              bank_dyn_we bank_dyn_ch bank_dyn_wdata
                              bank_shadow_we bank_shadow_ch bank_shadow_wdata
                              bank_loop_we bank_loop_ch bank_loop_wdata
                              bank_sec_we bank_sec_ch bank_sec_wdata}}
  {400  wb_sched_banks_block {bank_cfg_rdata bank_rate_rdata bank_dyn_rdata
                              bank_shadow_rdata bank_loop_rdata bank_sec_rdata}
                            wb_sched_core_block {bank_cfg_rdata bank_rate_rdata
                              bank_dyn_rdata bank_shadow_rdata bank_loop_rdata
                              bank_sec_rdata}}
}

# ---------------------------------------------------------------------------
# Agreed paths through a block
# ---------------------------------------------------------------------------
# Every output of a block leaves a register through buffers only, and that
# register drives nothing else. The sender's ports of wb_crossings are the
# exceptions. No input reaches an output without a register in between,
# except between the ports of one row below: the block (a glob on its top
# module), its inputs and its outputs.
set ::wb_port_paths {
  {wb_engine_block {visit_stop_mask}
                   {ring_rd_en ring_rd_band ring_rd_addr code_req code_addr}}
  {wb_sched*block  {loop_rate_req loop_rate_we loop_rate_ch loop_row_req loop_row_we loop_row_ch}
                   {loop_rate_gnt loop_row_gnt}}
  {wb_dump_block   {rec_req rec_ch}
                   {rec_gnt}}
}

proc wb_block_ports {{reference ""}} {
  global wb_wire_budget wb_sender_budget wb_hold_delay wb_crossings
  set period [get_property [get_clocks clk] period]
  set block  [wb_block_name]

  set inputs  [wb_core_ports [delete_from_list [all_inputs] [get_ports clk]]]
  set outputs [wb_core_ports [all_outputs]]
  wb_port_delay set_input_delay  -max [expr {$wb_sender_budget + $wb_wire_budget}] \
    $inputs $reference
  wb_port_delay set_input_delay  -min $wb_hold_delay $inputs  $reference
  wb_port_delay set_output_delay -max [expr {$period - $wb_sender_budget}] \
    $outputs $reference
  wb_port_delay set_output_delay -min $wb_hold_delay $outputs $reference

  foreach crossing $wb_crossings {
    lassign $crossing side sender sender_ports receiver receiver_ports
    if {[string match $sender $block]} {
      foreach port [wb_ports_named $sender_ports] {
        if {[get_property $port direction] eq "output"} {
          wb_port_delay set_output_delay -max [expr {$period - $side}] $port $reference
        }
      }
    }
    if {[string match $receiver $block]} {
      foreach port [wb_ports_named $receiver_ports] {
        if {[get_property $port direction] eq "input"} {
          wb_port_delay set_input_delay -max [expr {$side + $wb_wire_budget}] $port $reference
        }
      }
    }
  }
}

# Ports of the chip itself, which only the host block carries, keep the top's
# own delays of syn/constraint.sdc from the clock port, as the top gives them.
# They are set after wb_block_ports, each time it runs. The host block takes
# rst_n from its pin, which also feeds the top's reset registers of the other
# units, so there its arrival adds the top-level wire to the pin's delay. Every
# other block takes rst_n from one of those registers at the general budget.
set ::wb_chip_reset_block wb_host_block
set ::wb_chip_inputs    {HSEL HADDR HTRANS HWRITE HSIZE HBURST HPROT HWDATA HREADY}
set ::wb_chip_outputs   {HREADYOUT HRESP HRDATA irq_result irq_meas irq_acq irq_error}
set ::wb_chip_reset     {rst_n}
set ::wb_chip_max_delay 500
set ::wb_chip_min_delay 50

proc wb_chip_ports {} {
  global wb_chip_inputs wb_chip_outputs wb_chip_reset wb_chip_max_delay wb_chip_min_delay
  global wb_wire_budget wb_chip_reset_block
  set inputs  [wb_ports_named $wb_chip_inputs]
  set outputs [wb_ports_named $wb_chip_outputs]
  set reset   {}
  if {[string match $wb_chip_reset_block [wb_block_name]]} {
    set reset [wb_ports_named $wb_chip_reset]
  }
  wb_port_delay set_input_delay  -max $wb_chip_max_delay $inputs  ""
  wb_port_delay set_input_delay  -min $wb_chip_min_delay $inputs  ""
  wb_port_delay set_output_delay -max $wb_chip_max_delay $outputs ""
  wb_port_delay set_output_delay -min $wb_chip_min_delay $outputs ""
  wb_port_delay set_input_delay  -max [expr {$wb_chip_max_delay + $wb_wire_budget}] $reset ""
  wb_port_delay set_input_delay  -min $wb_chip_min_delay $reset ""
}

# Mean core clock arrival at the flops of the block, and the flop clock pin
# whose arrival is nearest to it, from the propagated clock.
proc wb_clock_insertion {} {
  set arrivals {}
  foreach pin [all_registers -clock clk -edge_triggered -clock_pins] {
    set arrival [get_property $pin arrival_max_rise]
    if {[string is double -strict $arrival]} {
      lappend arrivals [list $pin $arrival]
    }
  }
  if {[llength $arrivals] == 0} {
    error "wb_clock_insertion: no clocked register pin"
  }
  set sum 0.0
  foreach entry $arrivals {
    set sum [expr {$sum + [lindex $entry 1]}]
  }
  set mean [expr {$sum / [llength $arrivals]}]
  set nearest [lindex $arrivals 0]
  foreach entry $arrivals {
    if {abs([lindex $entry 1] - $mean) < abs([lindex $nearest 1] - $mean)} {
      set nearest $entry
    }
  }
  return [list [format "%.1f" $mean] [lindex $nearest 0]]
}
