# FORMAL
# Each proof is one task of an sby file in dv/formal, listed as proof:file:task. A task in mode
# prove is complete (k-induction or abc pdr), one in mode bmc is bounded at its depth, and one
# in mode cover shows that its harness reaches the events named by its cover statements within
# its depth. The check name says which, from the task's own mode and depth lines. SymbiYosys
# exits nonzero on FAIL, UNKNOWN and ERROR, and on a cover left unreached. A proof past
# FORMAL_TIMEOUT is stopped and fails. The limit is wall time and leaves room for a loaded
# machine, as no proof takes more than a few minutes of CPU time.
FORMAL_TIMEOUT ?= 900
FORMAL_PROOFS := \
	host_mg_slots_ownership:host_mg_slots:ownership \
	host_mg_slots_reach:host_mg_slots:reach \
	rank_dram_sched_rules:rank_dram_sched:rules \
	rank_dram_sched_reach:rank_dram_sched:reach \
	rank_rr_release_order:rank_rr_release:order \
	rank_rr_release_reach:rank_rr_release:reach \
	rank_mailbox_order:rank_mailbox:order \
	rank_mailbox_entries:rank_mailbox:entries \
	rank_mailbox_flags:rank_mailbox:flags \
	rank_sched_first_pick:rank_sched:first_pick \
	rank_sched_deficit:rank_sched:deficit \
	rank_sched_credits:rank_sched:credits \
	host_cp_poll_credits:host_cp_poll:credits \
	host_cp_poll_reach:host_cp_poll:reach

formal_field = $(word $(2),$(subst :, ,$(1)))
formal_sby = dv/formal/$(call formal_field,$(1),2).sby
formal_option = $(shell awk -v key='$(call formal_field,$(1),3):' '$$1 == key && $$2 == "$(2)" {print $$3}' $(call formal_sby,$(1)))
formal_kind = $(if $(filter prove,$(call formal_option,$(1),mode)),complete,$(if $(filter cover,$(call formal_option,$(1),mode)),cover,bounded)$(call formal_option,$(1),depth))
formal_name = formal-$(call formal_field,$(1),1)-$(call formal_kind,$(1))
formal_dir = $(BUILD_DIR)/formal/$(call formal_field,$(1),1)
formal_cmd = sby -f -d $(call formal_dir,$(1)) $(call formal_sby,$(1)) $(call formal_field,$(1),3) && \
	echo "FORMAL PASSED $(call formal_kind,$(1))"

FORMAL_LINES = $(foreach p,$(FORMAL_PROOFS),$(call manifest_line,$(call formal_name,$(p)),FORMAL PASSED,,$(call formal_cmd,$(p))))
FORMAL_NAMES = $(foreach p,$(FORMAL_PROOFS),$(call formal_name,$(p)))

run-formal/%:
	@TEST_TIMEOUT=$(FORMAL_TIMEOUT) bash dv/scripts/run_tests.sh $(BUILD_DIR)/formal $(RUN_MANIFEST) $*

.PHONY: formal
formal:
	$(file >$(call manifest,formal,formal),$(FORMAL_LINES))
	@$(call run_checks,formal,$(call manifest,formal,formal),$(FORMAL_NAMES))
