# =============================================================================
# hold.tcl : larger hold buffer allowance for clock tree repair
# =============================================================================

# The flow caps the buffers of one repair at 20% of the cells. A unit whose
# flops capture its inputs through a mux or two needs a hold buffer on nearly
# every one once the clock tree is built, so the cap is raised for that run.
rename repair_timing_helper sf_repair_timing_helper

proc repair_timing_helper { args } {
  sf_repair_timing_helper -max_buffer_percent $::env(SF_HOLD_BUFFER_PERCENT) {*}$args
}
