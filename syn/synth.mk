.PHONY: synth

# SYNTHESIS AND TIMING
SYNTH_DIR := $(abspath $(BUILD_DIR)/synth)
SYNTH_CORES ?= 2

# A block that is too large to synthesize whole is run unit by unit, for example
# SYNTH_HOST_UNITS="cnmp_host_desc_fetch cnmp_host_splitter cnmp_host_chan_port".
SYNTH_RANK_UNITS ?=
SYNTH_HOST_UNITS ?=
SYNTH_DESIGNS := $(or $(SYNTH_RANK_UNITS:cnmp_%=%),rank) $(or $(SYNTH_HOST_UNITS:cnmp_%=%),host)

# A unit takes the configuration of the top it is listed under, so that a shared part
# (cnmp_fp32_add) can be run alone too.
synth_block = $(if $(filter $(1),host $(SYNTH_HOST_UNITS:cnmp_%=%)),host,rank)
synth_flow = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/$(call synth_block,$(1))/config.mk WORK_HOME=$(SYNTH_DIR) \
	NUM_CORES=$(SYNTH_CORES) $(if $(findstring _,$(1)),SYNTH_UNIT=cnmp_$(1))
synth_summary = $(SYNTH_DIR)/reports/asap7/$(1)/base/synth_summary.txt

$(addprefix synth-,$(SYNTH_DESIGNS)): synth-%:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }
	rm -f $(call synth_summary,$*)
	$(call synth_flow,$*) synth
	$(call synth_flow,$*) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=synth_sta
	@test -s $(call synth_summary,$*) || { echo "no timing summary for $*"; exit 1; }

# The run fails on negative setup slack, after every design is reported.
synth: $(addprefix synth-,$(SYNTH_DESIGNS))
	@status=0; for design in $(SYNTH_DESIGNS); do \
		summary=$(SYNTH_DIR)/reports/asap7/$$design/base/synth_summary.txt; \
		cat $$summary && echo; \
		slack=$$(sed -n 's/^worst setup slack \(-*[0-9.]*\) ps$$/\1/p' $$summary); \
		if [ -z "$$slack" ]; then echo "SYNTH FAILED $$design: no slack in $$summary"; status=1; \
		elif awk "BEGIN { exit !($$slack < 0) }"; then echo "SYNTH FAILED $$design: slack $$slack ps"; status=1; \
		else echo "SYNTH PASSED $$design: slack $$slack ps"; fi; \
	done; exit $$status
