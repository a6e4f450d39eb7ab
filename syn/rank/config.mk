include $(dir $(lastword $(MAKEFILE_LIST)))../asap7/flow.mk

# A unit is synthesized alone when SYNTH_UNIT names its module (cnmp_rank_reduce).
export DESIGN_NAME = $(or $(SYNTH_UNIT),cnmp_rank_top)
export DESIGN_NICKNAME = $(or $(SYNTH_UNIT:cnmp_%=%),rank)

export VERILOG_FILES = $(call repo_flist,rtl/common.f) $(call repo_flist,syn/asap7/ram.f) \
	$(call repo_flist,rtl/rank.f)
export SDC_FILE = $(REPO_ROOT)/syn/rank/constraint.sdc
