# =============================================================================
# sf_synth.tcl : Yosys synthesis onto the ASAP7 cells
# =============================================================================

yosys -import

set top        $::env(SYN_TOP)
set out        $::env(SYN_OUT)
set sources    $::env(SYN_SOURCES)
set libs       $::env(SYN_LIBS)
set dff_lib    $::env(SYN_DFF_LIB)
set delay_ps   $::env(SYN_DELAY_PS)
set tie_hi     {TIEHIx1_ASAP7_75t_R H}
set tie_lo     {TIELOx1_ASAP7_75t_R L}
set abc_driver BUFx2_ASAP7_75t_R
set abc_load   3.898

# Same exclusions as the platform, small-drive and scan cells stay out
set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $cell
}
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}

# -----------------------------------------------------------------------------
# Read and elaborate
# -----------------------------------------------------------------------------
read_liberty -overwrite -setattr liberty_cell -lib {*}$libs
read_slang -D SYNTHESIS --ignore-assertions --top $top {*}$sources
setattr -unset init
hierarchy -check -top $top

# -----------------------------------------------------------------------------
# Generic synthesis
# -----------------------------------------------------------------------------
synth -flatten -noabc -top $top -run :fine
tee -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_*
synth -noabc -top $top -run fine:
chformal -remove
delete t:\$print
renames -wire
opt -purge

# -----------------------------------------------------------------------------
# Technology mapping
# -----------------------------------------------------------------------------
dfflibmap -liberty $dff_lib {*}$dont_use
opt
setundef -zero

set constr [open $out/abc.constr w]
puts $constr "set_driving_cell $abc_driver"
puts $constr "set_load $abc_load"
close $constr
abc {*}$lib_args {*}$dont_use -D $delay_ps -constr $out/abc.constr

splitnets
opt_clean -purge
hilomap -singleton -hicell {*}$tie_hi -locell {*}$tie_lo

# -----------------------------------------------------------------------------
# Reports and netlist
# -----------------------------------------------------------------------------
tee -o $out/check.txt check -mapped
tee -o $out/stat.txt stat {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
