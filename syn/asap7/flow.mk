export PLATFORM = asap7

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../..)

# Sources named in a file list, with options and comments dropped
repo_flist = $(if $(1),$(addprefix $(REPO_ROOT)/,$(filter-out -% +%,$(shell sed -e 's://.*$$::' \
	$(REPO_ROOT)/$(1)))))

# FRONT END
export SYNTH_HDL_FRONTEND = slang
# The SAT-based sharing pass does not finish in reasonable time on the rank engine, so it
# is skipped at some cost in area. A hierarchical run still runs it once, because the flow's
# first coarse pass takes no SYNTH_ARGS.
export SYNTH_ARGS = -noabc -noshare
export SYNTH_MEMORY_MAX_BITS = 4096

# HIERARCHY
# A flat run maps a top in one ABC call, which did not finish in 40 minutes on the
# reduction datapath alone. Modules above about 1,000 NAND2 equivalents are kept, and each
# kept module is mapped once.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 1000
# By default the slang front end gives every instance a module of its own, so 32 lanes
# still cost 32 ABC calls. Instance caching lets instances with equal parameters share one
# module, which is mapped once.
export SYNTH_SLANG_ARGS = --disable-instance-caching=false

# The stock adder map places half and full adders of a size the platform marks dont-use,
# so it is left empty and ABC maps the adders.
export ADDER_MAP_FILE :=

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
include $(REPO_ROOT)/syn/asap7/ram/macros.mk
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# LAYOUT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
# Hold is repaired on estimated parasitics, so a small margin covers the change once the
# routed nets are extracted.
export HOLD_SLACK_MARGIN ?= 20
export PRE_CTS_TCL = $(REPO_ROOT)/syn/asap7/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(REPO_ROOT)/syn/asap7/hold_repair.tcl
