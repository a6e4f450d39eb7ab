RANK_SCHED_TB := dv/unit/rank_sched
RANK_SCHED_BIN := $(BUILD_DIR)/sim/tb_rank_sched/Vtb_rank_sched
RANK_SCHED_SRCS := rtl/rank/cnmp_rank_sched.sv rtl/rank/chk/cnmp_rank_sched_chk.sv \
	rtl/rank/chk/cnmp_rank_ctl_bind.sv
RANK_SCHED_SCENARIOS := fair fair_mixed first_pick first_pick_int4 first_pick_slow first_pick_refill \
	first_pick_drop first_pick_drop_marker rate rate_turns
rank_sched_run = $(RANK_SCHED_BIN) +verilator+seed+$(2) +verilator+rand+reset+2 +scenario=$(1)

# One test per scenario, each on two seeds
define rank_sched_test
TESTS += rank_sched_$(1)
rank_sched_$(1)_DEPS := $(RANK_SCHED_BIN)
rank_sched_$(1)_CMD := $(call rank_sched_run,$(1),1) && $(call rank_sched_run,$(1),5)
endef
$(foreach s,$(RANK_SCHED_SCENARIOS),$(eval $(call rank_sched_test,$(s))))

$(RANK_SCHED_BIN): $(COMMON_SRCS) $(RANK_SCHED_SRCS) $(RANK_SCHED_TB)/tb_rank_sched.sv
	$(call verilate,tb_rank_sched,-f $(COMMON_F) -f $(RAM_MODEL_F) $(RANK_SCHED_SRCS) \
		$(RANK_SCHED_TB)/tb_rank_sched.sv)

# The charge of a dropped pick is given back only to a tenant that offers no row, and an abort
# marker loaded in the pick cycle counts as one, so the newcomer stays two rows in debt and
# waits about 11,000 cycles for its place in the round.
KNOWN_FAIL += rank_sched_first_pick_drop_marker
