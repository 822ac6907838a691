# =============================================================================
# constraint.sdc : 400 MHz core clock for the layout flow
# =============================================================================

set clk_period        2500.0
set io_max_fraction   0.30
set io_min_fraction   0.05
set driver_cell       BUFx2_ASAP7_75t_R
set output_load       3.9

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
create_clock -name core_clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Data ports and reset
# -----------------------------------------------------------------------------
# The reset is a synchronous data input here, because the flow buffers it
# after placement.
set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock core_clk -max [expr {$clk_period * $io_max_fraction}] $data_inputs
set_input_delay  -clock core_clk -min [expr {$clk_period * $io_min_fraction}] $data_inputs
set_output_delay -clock core_clk -max [expr {$clk_period * $io_max_fraction}] [all_outputs]
set_output_delay -clock core_clk -min [expr {$clk_period * $io_min_fraction}] [all_outputs]

set_driving_cell -lib_cell $driver_cell -pin Y $data_inputs
set_load $output_load [all_outputs]
