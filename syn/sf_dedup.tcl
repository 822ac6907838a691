# =============================================================================
# sf_dedup.tcl : one module for every set of identical instances
# =============================================================================

# The front end gives every instance a module of its own, so hierarchical
# synthesis would map each bank or read port again. Bodies that differ only in
# their names are merged into one module before synthesis.
set merge_in  $::env(RESULTS_DIR)/1_1_yosys_instances.rtlil
set merge_out $::env(RESULTS_DIR)/1_1_yosys_merged.rtlil

yosys write_rtlil $merge_in
puts [exec python3 $::env(SF_ROOT)/syn/sf_dedup.py $merge_in $merge_out $::env(DESIGN_NAME)]
yosys design -reset
yosys read_rtlil $merge_out
yosys hierarchy -check -top $::env(DESIGN_NAME)
file delete $merge_in $merge_out
