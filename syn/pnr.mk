.PHONY: pnr

# LAYOUT
# Each unit of the list is laid out alone by the stock flow from the configuration and
# constraints of its top, through detailed route, and is then checked by syn/pnr_check.tcl.
# The lists run smallest first by the cell counts of flat unit synthesis. The host parts
# after cnmp_host_sp_sel have not been synthesized alone, so they follow in order of source
# size. Units of over about 65,000 cells are left off and timed only by make synth, as
# none takes its sizes as parameters (cnmp_host_sp_map 76,933, cnmp_host_mg_in 72,374 with
# its port buffers, cnmp_host_sp_slots 122,023, cnmp_host_mg_det 157,766). The ring state
# (cnmp_host_df_rings, 57,339 with its next descriptors on macros) comes last.
# cnmp_fp32_add is also the merge's adder lane, of which cnmp_host_mg_add holds 64.
PNR_DIR := $(abspath $(BUILD_DIR)/pnr)
PNR_CORES ?= 2
PNR_RANK_UNITS ?= cnmp_rank_window cnmp_rank_unpack cnmp_fp32_add cnmp_fp_dequant cnmp_fp32_mul \
	cnmp_rank_slots cnmp_rank_rd_step cnmp_rank_sched cnmp_rank_addr_gen cnmp_rank_rd_slots \
	cnmp_rank_mailbox cnmp_rank_regs cnmp_rank_dram_sched
PNR_HOST_UNITS ?= cnmp_host_mg_abort cnmp_host_sp_queue cnmp_host_sp_sel \
	cnmp_host_mg_cpl cnmp_host_df_pf cnmp_host_df_axi cnmp_host_df_items \
	cnmp_host_sp_pack cnmp_host_df_rings
PNR_UNITS := $(PNR_RANK_UNITS) $(PNR_HOST_UNITS)

# The ports of these units do not fit on the edge of a die sized at 40% utilization (about 10
# pin sites per micron of edge on M4 and M5 two tracks apart). Most of these port bits are
# register state or wide buses that the unit takes from its neighbours (5,248 bits of table
# descriptors into cnmp_rank_addr_gen, 7,344 bits of prefetched items into cnmp_host_sp_sel).
# A die sized for the pins at that density ran out of memory in detailed route on
# cnmp_rank_addr_gen (177 microns of edge, 13.9 GB), so the units with the most
# port bits place them on M4 to M7 one track apart (about 36 sites per micron) and are sized
# for them with a fifth to spare, by utilization or by the edge of a square die in microns.
PNR_UTILIZATION_cnmp_rank_slots := 25
PNR_UTILIZATION_cnmp_rank_rd_step := 25
PNR_UTILIZATION_cnmp_rank_addr_gen := 30
PNR_DENSE_PINS := cnmp_rank_addr_gen cnmp_rank_regs cnmp_host_sp_sel cnmp_host_df_axi \
	cnmp_host_df_pf cnmp_host_sp_pack cnmp_host_df_items
PNR_UTILIZATION_cnmp_host_sp_sel := 18
PNR_DIE_cnmp_host_df_pf := 105
PNR_DIE_cnmp_host_sp_pack := 117
PNR_DIE_cnmp_host_df_items := 160
pnr_die = DIE_AREA="0 0 $(1) $(1)" CORE_AREA="1 1 $(shell echo $$(($(1) - 1))) $(shell echo $$(($(1) - 1)))"
pnr_utilization = $(if $(PNR_DIE_$(1)),CORE_UTILIZATION= $(call pnr_die,$(PNR_DIE_$(1))), \
	$(if $(PNR_UTILIZATION_$(1)),CORE_UTILIZATION=$(PNR_UTILIZATION_$(1)))) \
	$(if $(filter $(1),$(PNR_DENSE_PINS)),IO_PLACER_H="M4 M6" IO_PLACER_V="M5 M7" \
	PLACE_PINS_ARGS="-min_distance 1 -min_distance_in_tracks")

# A unit of the list is small enough for one ABC call, and a flat netlist lets the resizer
# work across the unit's own submodules.
pnr_block = $(if $(filter $(1),$(PNR_HOST_UNITS)),host,rank)
pnr_flow = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/$(call pnr_block,$(1))/config.mk WORK_HOME=$(PNR_DIR) \
	NUM_CORES=$(PNR_CORES) SYNTH_UNIT=$(1) SYNTH_HIERARCHICAL=0 $(call pnr_utilization,$(1))
pnr_reports = $(PNR_DIR)/reports/asap7/$(1:cnmp_%=%)/base
pnr_log = $(PNR_DIR)/$(1).log

# The verdict needs every line of the summary, each in its expected form.
PNR_VERDICT := awk 'BEGIN { need = "design period cells macros unrouted drc constraint \
	setup_WC hold_WC setup_BC hold_BC"; fail = "" } \
	/^design [A-Za-z0-9_]+$$/ { seen["design"] = 1; next } \
	/^clock period [0-9]+ ps$$/ { seen["period"] = 1; if ($$3 != 1876) fail = fail " period"; next } \
	/^standard cells [0-9]+$$/ { seen["cells"] = 1; next } \
	/^macros [0-9]+$$/ { seen["macros"] = 1; next } \
	/^unrouted nets [0-9]+$$/ { seen["unrouted"] = 1; if ($$3 > 0) fail = fail " unrouted"; next } \
	/^router drc violations [0-9]+$$/ { seen["drc"] = 1; if ($$4 > 0) fail = fail " drc"; next } \
	/^constraint check (clean|failed)$$/ { seen["constraint"] = 1; if ($$3 != "clean") fail = fail " constraints"; next } \
	/^worst (setup|hold) slack (WC|BC) -?[0-9.]+ ps$$/ { seen[$$2 "_" $$4] = 1; \
		if ($$5 < 0) fail = fail " " $$2 "_" $$4; next } \
	{ fail = fail " unparsed"; } \
	END { n = split(need, keys, " "); for (i = 1; i <= n; i++) if (!(keys[i] in seen)) fail = fail " no_" keys[i]; \
		if (fail != "") { print "misses:" fail; exit 1 } }'

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }
	@mkdir -p $(PNR_DIR) && rm -f $(call pnr_reports,$*)/pnr_summary.txt
	@start=$$(date +%s); \
	{ $(call pnr_flow,$*) route && \
	  $(call pnr_flow,$*) run RUN_SCRIPT=$(CURDIR)/syn/pnr_check.tcl RUN_LOG_NAME_STEM=pnr_check; } \
		> $(call pnr_log,$*) 2>&1; \
	echo "run time $$(( $$(date +%s) - start )) s" > $(PNR_DIR)/$*.time; \
	summary=$(call pnr_reports,$*)/pnr_summary.txt; \
	if [ -f $$summary ] && verdict=$$($(PNR_VERDICT) $$summary); then echo "PASS $*"; \
	else echo "FAIL $* $${verdict:-no summary, see $(call pnr_log,$*)}"; status=1; fi; \
	[ -f $$summary ] && sed 's/^/    /' $$summary; sed 's/^/    /' $(PNR_DIR)/$*.time; exit $${status:-0}

# The units run one after another, each on PNR_CORES cores.
pnr:
	@passed=0; failed=0; for unit in $(PNR_UNITS); do \
		if $(MAKE) --no-print-directory pnr-$$unit; then passed=$$((passed + 1)); \
		else failed=$$((failed + 1)); fi; \
	done; echo "$$passed passed, $$failed failed"; [ $$failed -eq 0 ]
