# =============================================================================
# config.mk : layout flow settings for one engine unit on ASAP7
# =============================================================================

# The unit, its top and its sources come from the make command line.
export PLATFORM            = asap7
export DESIGN_NICKNAME     = $(SF_UNIT)
export DESIGN_NAME         = $(SF_TOP)
export VERILOG_FILES       = $(SF_SOURCES)
export SDC_FILE            = $(SF_ROOT)/syn/orfs/constraint.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND     = slang
# The SAT-based resource sharing of the coarse step does not finish on the
# rank prefixes of thread select, so that unit is synthesized without it.
# The flow's hierarchical mode runs its first coarse step without these
# arguments, so the unit is flattened below its own module instead.
SF_NOSHARE_UNITS         ?= sf_thread_sel
ifneq ($(filter $(SF_UNIT),$(SF_NOSHARE_UNITS)),)
export SYNTH_ARGS             = -noabc -noshare
override export SYNTH_HIERARCHICAL = 0
else
export SYNTH_ARGS             = -noabc
endif
export SYNTH_CANONICALIZE_TCL = $(SF_ROOT)/syn/sf_dedup.tcl
export ADDER_MAP_FILE        :=

# Every array is built from flops, so an array that Yosys infers as a memory
# is mapped to flops as well and must not stop the flow at its 4,096-bit limit.
export SYNTH_MEMORY_MAX_BITS = 1000000

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
# A small unit with wide interfaces is bound by its ports, not its cells, so
# its utilization is lowered until the die edge holds every pin.
SF_UTILIZATION            ?= 40
export CORE_UTILIZATION    = $(SF_UTILIZATION)
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.55
export MACRO_PLACE_HALO    = 2 2

# Empty sites beside every cell, for a unit whose detailed routing stalls on
# pin access in dense rows
ifneq ($(SF_CELL_PAD),)
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = $(SF_CELL_PAD)
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = $(SF_CELL_PAD)
endif
export GDS_ALLOW_EMPTY     = fake.*

# Global routing capacity of the lower layers
export FASTROUTE_TCL       = $(SF_ROOT)/syn/orfs/fastroute.tcl

# Hold buffers allowed in the clock tree step, as a percentage of the cells.
# The flow's own cap of 20% applies when it is not set.
ifneq ($(SF_HOLD_BUFFER_PERCENT),)
export SF_HOLD_BUFFER_PERCENT
export PRE_CTS_TCL         = $(SF_ROOT)/syn/orfs/hold.tcl
endif

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(SF_ROOT)/syn/orfs/corners.tcl
