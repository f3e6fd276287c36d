# =============================================================================
# ingest.sdc : core and ADC clocks of the sample ingest block
# =============================================================================
# Times are in ps. The ADC clock, its inputs and the crossings are those of
# the top's constraints, so the FIFO crossings are timed in the routed block.
set adc_period 3334

# -----------------------------------------------------------------------------
# Clocks and core ports
# -----------------------------------------------------------------------------
source $::env(WB_ROOT)/syn/blocks/block.sdc

create_clock -name adc_clk -period $adc_period [get_ports adc_clk]

# -----------------------------------------------------------------------------
# Crossings
# -----------------------------------------------------------------------------
# The FIFO words and the Gray pointers get one core period without clock
# latency, and hold has no meaning across the crossing.
set_max_delay $clk_period -ignore_clock_latency -from [get_clocks adc_clk] -to [get_clocks clk]
set_max_delay $clk_period -ignore_clock_latency -from [get_clocks clk] -to [get_clocks adc_clk]
set_false_path -hold -from [get_clocks adc_clk] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks adc_clk]

# -----------------------------------------------------------------------------
# ADC ports
# -----------------------------------------------------------------------------
set adc_inputs [get_ports {adc_rst_n adc_l1* adc_l5*}]

set_input_delay -clock adc_clk -max 1000 $adc_inputs
set_input_delay -clock adc_clk -min 100  $adc_inputs
