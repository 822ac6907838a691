// =============================================================================
// sf_tb.vlt : lint waivers for RTL seen by the testbenches
// =============================================================================
`verilator_config

// -----------------------------------------------------------------------------
// Checkers under rtl/chk, waived line by line until the designers fix them
// -----------------------------------------------------------------------------
// The queue entry index is one bit wider than the 16-entry vectors it selects.
lint_off -rule WIDTHTRUNC  -file "*rtl/chk/sf_iq_reissue_prop_chk.sv"  -lines 75
lint_off -rule WIDTHTRUNC  -file "*rtl/chk/sf_iq_reissue_prop_chk.sv"  -lines 106
lint_off -rule WIDTHTRUNC  -file "*rtl/chk/sf_iq_reissue_prop_chk.sv"  -lines 107
lint_off -rule WIDTHTRUNC  -file "*rtl/chk/sf_iq_reissue_prop_chk.sv"  -lines 109
lint_off -rule WIDTHTRUNC  -file "*rtl/chk/sf_iq_reissue_prop_chk.sv"  -lines 110
lint_off -rule WIDTHTRUNC  -file "*rtl/chk/sf_iq_reissue_prop_chk.sv"  -lines 111
