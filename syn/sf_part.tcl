# =============================================================================
# sf_part.tcl : keep one part of the engine for bottom-up synthesis
# =============================================================================

# Read by the flow after the engine is elaborated. Every unit module gets its
# plain name, and every unit but the one of this part becomes a black box, so
# that each part's netlist links under the same sf_engine. The part "top"
# keeps only the logic of sf_engine itself. A black box is given a nominal
# size, because the flow sizes the hierarchy before it maps.
#
# The flow's size-based keep_hierarchy pass does not descend into a module
# that already carries the mark, so marking the kept unit before it would
# flatten every submodule into the unit for one abc call. Leaving the unit
# unmarked lets a unit whose own body is small be flattened into sf_engine.
# The hook therefore runs the size-based pass itself with the flow's threshold
# and only then marks the unit.
set units $::env(SF_ENGINE_UNITS)
set part  $::env(SF_PART)

foreach unit $units {
  set module "sf_${unit}"
  set elaborated "${module}\$sf_engine.u_${unit}"
  if {[llength [tee -q -s result.string select -list-mod "=${elaborated}"]] != 1} {
    error "sf_part: no module ${elaborated} in the elaborated engine"
  }
  yosys rename $elaborated $module
  yosys chtype -map $elaborated $module
  if {$module ne $part} {
    yosys blackbox $module
    yosys setattr -mod -set gate_cost_equivalent 1 "=$module"
  }
}

if {$part ne "top" && [lsearch -exact $units [string range $part 3 end]] < 0} {
  error "sf_part: '$part' is not a unit of sf_engine"
}

# Submodules of the black boxes are no longer used
yosys hierarchy -top sf_engine

# One module for every set of identical instances
source [file join [file dirname [info script]] sf_dedup.tcl]

# Hierarchy by size, then the unit itself
if {![info exists ::env(SYNTH_MINIMUM_KEEP_SIZE)]} {
  error "sf_part: SYNTH_MINIMUM_KEEP_SIZE is not set"
}
if {$part ne "top"} {
  yosys hierarchy -top sf_engine
  yosys keep_hierarchy -min_cost $::env(SYNTH_MINIMUM_KEEP_SIZE)
  yosys setattr -mod -set keep_hierarchy 1 $part
}
