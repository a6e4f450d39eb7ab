include $(dir $(lastword $(MAKEFILE_LIST)))../asap7/flow.mk

# A unit is synthesized alone when SYNTH_UNIT names its module (cnmp_host_merge).
export DESIGN_NAME = $(or $(SYNTH_UNIT),cnmp_host_top)
export DESIGN_NICKNAME = $(or $(SYNTH_UNIT:cnmp_%=%),host)

export VERILOG_FILES = $(call repo_flist,rtl/common.f) $(call repo_flist,syn/asap7/ram.f) \
	$(call repo_flist,rtl/host.f)
export SDC_FILE = $(REPO_ROOT)/syn/host/constraint.sdc
