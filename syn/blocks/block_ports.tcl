# =============================================================================
# block_ports.tcl : port delays of a hardened block
# =============================================================================
# Times are in ps. Every port is timed against the clock at the flops of the
# neighbouring block. The top balances every flop of the chip to one insertion
# delay, so the neighbour's flops see the clock when this block's own flops
# do. Once the block has its tree, each delay is given from the clock pin of
# one of its own flops (-reference_pin), which carries that arrival at every
# corner; with an ideal clock the delays are given from the clock port.

# A path between two blocks gets 733 ps inside the driving block, 200 ps of
# top-level wire and 734 ps inside the receiving block, so each port sees the
# other side's share as its external delay.
set ::wb_wire_budget  200
set ::wb_block_budget 733
set ::wb_hold_delay   50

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

# An agreed budget: a port of `names` that is an input of this block gets
# input_max, and one that is an output gets output_max.
proc wb_port_budget {names input_max output_max reference} {
  foreach port [wb_ports_named $names] {
    if {[get_property $port direction] eq "input"} {
      wb_port_delay set_input_delay -max $input_max $port $reference
    } else {
      wb_port_delay set_output_delay -max $output_max $port $reference
    }
  }
}

proc wb_block_ports {{reference ""}} {
  global wb_wire_budget wb_block_budget wb_hold_delay
  set period     [get_property [get_clocks clk] period]
  set port_delay [expr {$wb_wire_budget + $wb_block_budget}]

  set inputs  [wb_core_ports [delete_from_list [all_inputs] [get_ports clk]]]
  set outputs [wb_core_ports [all_outputs]]
  wb_port_delay set_input_delay  -max $port_delay    $inputs  $reference
  wb_port_delay set_input_delay  -min $wb_hold_delay $inputs  $reference
  wb_port_delay set_output_delay -max $port_delay    $outputs $reference
  wb_port_delay set_output_delay -min $wb_hold_delay $outputs $reference

  # ---------------------------------------------------------------------------
  # Agreed budgets (layout document, section 3)
  # ---------------------------------------------------------------------------
  # Register-driven ports: the far side launches straight from a register,
  # 100 ps clock to output, and the top adds 200 ps of wire.
  #   visit_stop_mask  : the scheduler's stopping register
  #   visit_start_rate : the scheduler's visit context register (ctx_rate_q)
  #   meas_sample      : the measurement unit's arm_sample_q
  wb_port_budget {visit_stop_mask visit_start_rate meas_sample} \
    300 [expr {$period - 100}] $reference

  # The replica stream's tap registers and the mixer's output stage fan out
  # to the 16 correlators, and the sequencer's data stage and frequency
  # multiple registers feed the mixer, so their side gets 200 ps from the
  # clock to the port.
  wb_port_budget {taps mix_valid mix_flags mix_ctx mix_i mix_q \
    data_valid data_block data_first data_flags data_ctx stream_mult} \
    400 [expr {$period - 200}] $reference

  # The loop assist's requests leave its request registers, and its grants
  # end in its grant registers through one gate, so the bank and record
  # arbiters between them keep the rest of the cycle. A flop's own clock to
  # output is over 100 ps at WC, so the requests get 200 ps. The record
  # channel leaves its queue entry register (entry_q) with the request.
  #   loop_rate_req, loop_row_req, rec_req, rec_ch : 200 ps clock to output
  #   loop_rate_gnt, loop_row_gnt, rec_gnt         : 150 ps to the grant registers
  wb_port_budget {loop_rate_req loop_row_req rec_req rec_ch} \
    400 [expr {$period - 200}] $reference
  wb_port_budget {loop_rate_gnt loop_row_gnt rec_gnt} \
    [expr {$period - 150}] 350 $reference

  # The host's write data, address and write enable leave its AHB registers
  # (wdata_q, addr_q, we_q), which fan out to every unit, so its side gets
  # 200 ps from the clock. The host block names one output per unit
  # (regs_<unit>_wdata and so on) and every receiving block names its inputs
  # regs_wdata, regs_addr and regs_we.
  set host_ports {}
  foreach field {wdata addr we} {
    lappend host_ports regs_$field
    foreach unit {chan results code meas acq} {
      lappend host_ports regs_${unit}_$field
    }
  }
  wb_port_budget $host_ports \
    400 [expr {$period - 200}] $reference

  # The IF words leave the host's IF word registers (if_word_q) and feed the
  # loop assist's carrier sum and multiplier operands, about 800 ps of logic
  # after placement, so the host keeps 200 ps from the clock.
  wb_port_budget {csr_if_word} 400 [expr {$period - 200}] $reference

  # Inputs of the measurement unit that come straight from registers of
  # other units and feed its start compare, its record RAM write ports and
  # its counts, about 760 to 960 ps of logic, so the far side keeps 200 ps
  # from the clock.
  #   meas_rec_*         : the engine's measurement latch output registers
  #   meas_pos           : the scheduler's position registers (pos_q)
  #   csr_head           : the ingest's head register
  wb_port_budget {meas_rec_valid meas_rec_ch meas_rec_code_valid \
    meas_rec_chip meas_rec_frac meas_rec_sec_idx meas_rec_prim_cnt meas_rec_cycles \
    meas_rec_phase meas_pos csr_head} \
    400 [expr {$period - 200}] $reference

  # The register bus completes an access in the cycle of its request. The
  # host's request leaves its request register (req_q) through the target
  # decode of its address register, 300 ps from the clock, and the answer
  # ends in its state and read data registers (state_q, hrdata_q) through
  # the target select, 150 ps. The top adds 200 ps of wire each way.
  set request_ports {regs_req}
  set answer_ports {regs_done regs_err regs_rdata}
  foreach unit {chan results code meas acq} {
    lappend request_ports regs_${unit}_req
    lappend answer_ports regs_${unit}_done regs_${unit}_err regs_${unit}_rdata
  }
  wb_port_budget $request_ports \
    500 [expr {$period - 300}] $reference
  wb_port_budget $answer_ports \
    [expr {$period - 150}] 350 $reference

  # The engine's dump records leave its dump registers in the accumulator
  # (wb_accum), so its side gets 200 ps from the clock. The dump unit keeps
  # the rest for the record write and the collision check of a host read,
  # which ends in the loop assist's grant.
  wb_port_budget {dump_ch_valid dump_ch dump_track_valid dump_track_hdr \
    dump_track_vals dump_data_valid dump_data_hdr dump_data_vals} \
    400 [expr {$period - 200}] $reference

  # The sample ring read and the code RAM port reach a RAM macro through the
  # top's select logic: 200 ps of wire, 150 ps of select and 50 ps of setup.
  # The block that holds the macro keeps the select and the setup.
  wb_port_budget {ring_rd_en ring_rd_band ring_rd_addr \
    code_req code_we code_addr code_wdata} \
    [expr {$period - 200}] 400 $reference
}

# Ports of the chip itself, which only the host block carries, keep the top's
# own delays of syn/constraint.sdc from the clock port, as the top gives them.
# They are set after wb_block_ports, each time it runs.
set ::wb_chip_inputs    {HSEL HADDR HTRANS HWRITE HSIZE HBURST HPROT HWDATA HREADY}
set ::wb_chip_outputs   {HREADYOUT HRESP HRDATA irq_result irq_meas irq_acq irq_error}
set ::wb_chip_max_delay 500
set ::wb_chip_min_delay 50

proc wb_chip_ports {} {
  global wb_chip_inputs wb_chip_outputs wb_chip_max_delay wb_chip_min_delay
  set inputs  [wb_ports_named $wb_chip_inputs]
  set outputs [wb_ports_named $wb_chip_outputs]
  wb_port_delay set_input_delay  -max $wb_chip_max_delay $inputs  ""
  wb_port_delay set_input_delay  -min $wb_chip_min_delay $inputs  ""
  wb_port_delay set_output_delay -max $wb_chip_max_delay $outputs ""
  wb_port_delay set_output_delay -min $wb_chip_min_delay $outputs ""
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
