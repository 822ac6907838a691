// =============================================================================
// sf_cov.vlt : line and branch coverage kept to the RTL
// =============================================================================

`verilator_config

// Testbenches, checkers, interfaces and the simulator library. Cover
// properties keep their counts under coverage_off.
coverage_off -file "*dv/*"
coverage_off -file "*rtl/chk/*"
coverage_off -file "*rtl/if/*"
coverage_off -file "*verilated_std*"

// The coverage build keeps the head read rows of the free list as one
// variable and reports them as a loop. Each row depends on registers only.
lint_off -rule UNOPTFLAT -file "*rtl/units/sf_freelist_file.sv" -match "*read_row*"

// The same happens to the per-thread exception flags of the retire head in
// the reorder buffer. Retire drives each bit and recovery reads it, and the
// synthesis loop check finds no loop through them.
lint_off -rule UNOPTFLAT -file "*rtl/units/sf_rob.sv" -match "*head_exc*"
