# =============================================================================
# constraint.sdc : core and ADC clocks of wb_gnss_top
# =============================================================================
# Times are in ps, the unit of the ASAP7 libraries. The flow reads the core
# period from the clk_period line, so keep that name.
set clk_period 1667

# The ADC clock is timed at the fastest the specification allows, half the
# core clock, which also covers the nominal 45 MHz.
set adc_period 3334

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
create_clock -name clk     -period $clk_period [get_ports clk]
create_clock -name adc_clk -period $adc_period [get_ports adc_clk]

# Crossings
# The clocks have no phase relation. A FIFO word is written in the ADC domain
# and read in the core domain no earlier than two core cycles after its write
# pointer starts through the synchronizer, and a Gray pointer bit must reach
# its first synchronizer flop before the next pointer change. One core period
# without clock latency bounds both, and hold has no meaning across the
# crossing.
set_max_delay $clk_period -ignore_clock_latency -from [get_clocks adc_clk] -to [get_clocks clk]
set_max_delay $clk_period -ignore_clock_latency -from [get_clocks clk] -to [get_clocks adc_clk]
set_false_path -hold -from [get_clocks adc_clk] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks adc_clk]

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

set_input_delay -clock adc_clk -max 1000 $adc_inputs
set_input_delay -clock adc_clk -min 100  $adc_inputs
