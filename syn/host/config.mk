include $(dir $(lastword $(MAKEFILE_LIST)))../asap7/flow.mk

# A unit is synthesized alone when SYNTH_UNIT names its module (cnmp_host_merge).
export DESIGN_NAME = $(or $(SYNTH_UNIT),cnmp_host_top)
export DESIGN_NICKNAME = $(or $(SYNTH_UNIT:cnmp_%=%),host)

export VERILOG_FILES = $(call repo_flist,rtl/common.f) $(call repo_flist,syn/asap7/ram.f) \
	$(call repo_flist,rtl/host.f)
export SDC_FILE = $(REPO_ROOT)/syn/host/constraint.sdc

# The reciprocal table of each MEAN divider (256 x 31 bits) is a constant, and synthesis
# turns its multiplexer into a ROM of 7,936 bits. The limit is raised to let it map to
# logic. Every RAM of the host still sits on macros, and no other array is above 4,096 bits.
export SYNTH_MEMORY_MAX_BITS = 8192
