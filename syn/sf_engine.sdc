# =============================================================================
# sf_engine.sdc : 400 MHz core clock for the whole engine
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
# Every port but the clock
# -----------------------------------------------------------------------------
# The reset keeps its delays like any other input. Before placement its net is
# unbuffered, so the timing report leaves it out of the path groups instead of
# declaring a false path here.
set inputs  [all_inputs -no_clocks]
set outputs [all_outputs]

set input_max  [expr {$clk_period * $io_max_fraction}]
set input_min  [expr {$clk_period * $io_min_fraction}]
set output_max [expr {$clk_period * $io_max_fraction}]
set output_min [expr {$clk_period * $io_min_fraction}]

set_input_delay  -clock core_clk -max $input_max  $inputs
set_input_delay  -clock core_clk -min $input_min  $inputs
set_output_delay -clock core_clk -max $output_max $outputs
set_output_delay -clock core_clk -min $output_min $outputs

set_driving_cell -lib_cell $driver_cell -pin Y $inputs
set_load $output_load $outputs
