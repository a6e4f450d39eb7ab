.PHONY: synth

# SYNTHESIS AND TIMING
SYNTH_DIR := $(abspath $(BUILD_DIR)/synth)
SYNTH_CORES ?= 2
# Flow runs of one bottom-up top that run at once
SYNTH_JOBS ?= 6

# A block that is too large to synthesize whole is run unit by unit, for example
# SYNTH_HOST_UNITS="cnmp_host_desc_fetch cnmp_host_splitter cnmp_host_chan_port".
SYNTH_RANK_UNITS ?=
SYNTH_HOST_UNITS ?=
SYNTH_DESIGNS := $(or $(SYNTH_RANK_UNITS:cnmp_%=%),rank) $(or $(SYNTH_HOST_UNITS:cnmp_%=%),host)

# BOTTOM-UP TOPS
# A top with parts is built bottom-up. Each part is synthesized alone in a flow run of its own,
# the top is synthesized with the parts as black boxes (nickname <top>_boxed), and the stitched
# netlist is read back into the flow and timed whole, so every path between parts is timed as in
# a whole run. The host does not finish as one Yosys run on this machine. A part is synthesized
# at its default parameters, so it is instantiated without overrides, and never inside another
# part. An empty list synthesizes the top in one run. Parts are listed longest first, as make
# starts them in order.
SYNTH_RANK_PARTS ?=
SYNTH_HOST_PARTS ?= cnmp_host_mg_det cnmp_host_regs cnmp_host_chan_port cnmp_host_mg_in \
	cnmp_host_splitter cnmp_host_desc_fetch cnmp_host_mg_slots cnmp_host_mg_trace \
	cnmp_host_mg_writer cnmp_host_mg_add
SYNTH_BOTTOM_UP := $(if $(SYNTH_RANK_PARTS),rank) $(if $(SYNTH_HOST_PARTS),host)
synth_parts = $(if $(filter host,$(1)),$(SYNTH_HOST_PARTS),$(SYNTH_RANK_PARTS))

# A unit or part takes the configuration of the top it is listed under, so that a shared part
# (cnmp_fp32_add) can be run alone too.
synth_block = $(if $(filter $(1:_boxed=),host $(SYNTH_HOST_UNITS:cnmp_%=%) $(SYNTH_HOST_PARTS:cnmp_%=%)),host,rank)
# The flow's keep pass has no size for a black box and stops, so the boxed top, which holds
# only the logic between the parts, is synthesized flat.
synth_design = $(if $(filter %_boxed,$(1)),DESIGN_NICKNAME=$(1) SYNTH_HIERARCHICAL=0 \
	SYNTH_BLACKBOXES="$(call synth_parts,$(1:_boxed=))", \
	$(if $(filter-out host rank,$(1)),SYNTH_UNIT=cnmp_$(1)))
synth_flow = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/$(call synth_block,$(1))/config.mk WORK_HOME=$(SYNTH_DIR) \
	NUM_CORES=$(SYNTH_CORES) $(call synth_design,$(1))
synth_results = $(SYNTH_DIR)/results/asap7/$(1)/base
synth_summary = $(SYNTH_DIR)/reports/asap7/$(1)/base/synth_summary.txt
synth_stitched = $(SYNTH_DIR)/stitched/$(1).v
# Setup is reported at the slow corner only, so the timing run reads that corner alone. With
# both corners the whole host took 20.1 GB.
synth_timing = $(call synth_flow,$(1)) CORNERS=WC run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl \
	RUN_LOG_NAME_STEM=synth_sta

# The netlist of a part or boxed top. The flow rebuilds it only when a source has changed.
synth-netlist-%:
	$(call synth_flow,$*) $(call synth_results,$*)/1_2_yosys.v

$(addprefix synth-,$(filter-out $(SYNTH_BOTTOM_UP),$(SYNTH_DESIGNS))): synth-%:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }
	rm -f $(call synth_summary,$*)
	$(call synth_flow,$*) synth
	$(call synth_timing,$*)
	@test -s $(call synth_summary,$*) || { echo "no timing summary for $*"; exit 1; }

# The stitched netlist takes the place of synthesis in the flow, whose later steps then see it
# whole. The stitching fails unless every instantiated module is defined exactly once.
$(addprefix synth-,$(filter $(SYNTH_BOTTOM_UP),$(SYNTH_DESIGNS))): synth-%:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }
	rm -f $(call synth_summary,$*) $(call synth_stitched,$*)
	$(MAKE) --no-print-directory -j$(SYNTH_JOBS) -k \
		$(addprefix synth-netlist-,$*_boxed $(patsubst cnmp_%,%,$(call synth_parts,$*)))
	mkdir -p $(dir $(call synth_stitched,$*)) && \
	libs=$$($(call synth_flow,$*) print-LIB_FILES | sed -n 's/^LIB_FILES: //p') && \
	python3 syn/cnmp_stitch.py --top cnmp_$*_top --liberty $$libs \
		--report $(SYNTH_DIR)/stitched/$*_modules.txt $(call synth_stitched,$*) \
		$(call synth_results,$*_boxed)/1_2_yosys.v \
		$(foreach p,$(call synth_parts,$*),$(call synth_results,$(p:cnmp_%=%))/1_2_yosys.v)
	$(call synth_flow,$*) SYNTH_NETLIST_FILES=$(call synth_stitched,$*) synth
	$(call synth_timing,$*) SYNTH_PARTS="$(call synth_parts,$*)"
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
