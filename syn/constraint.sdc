# =============================================================================
# constraint.sdc : core and ADC clocks of wb_gnss_top
# =============================================================================
# Times are in ps, the unit of the ASAP7 libraries. The flow reads the core
# period from the clk_period line, so keep that name.
set clk_period 1667
set adc_period 22222

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
create_clock -name clk     -period $clk_period [get_ports clk]
create_clock -name adc_clk -period $adc_period [get_ports adc_clk]

# The two clocks only meet in the synchronizers and the Gray-coded FIFO
# pointers, so every path between them is asynchronous.
set_clock_groups -asynchronous -group {clk} -group {adc_clk}

# -----------------------------------------------------------------------------
# Core ports
# -----------------------------------------------------------------------------
set core_inputs [get_ports {rst_n HSEL HADDR* HTRANS* HWRITE HSIZE* HBURST* HPROT* HWDATA* HREADY}]
set core_outputs [all_outputs]

set_input_delay  -clock clk -max 500 $core_inputs
set_input_delay  -clock clk -min 50  $core_inputs
set_output_delay -clock clk -max 500 $core_outputs
set_output_delay -clock clk -min 50  $core_outputs

# -----------------------------------------------------------------------------
# ADC ports
# -----------------------------------------------------------------------------
set adc_inputs [get_ports {adc_rst_n adc_l1* adc_l5*}]

set_input_delay -clock adc_clk -max 5000 $adc_inputs
set_input_delay -clock adc_clk -min 500  $adc_inputs
