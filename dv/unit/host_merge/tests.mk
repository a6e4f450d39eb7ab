HOST_MERGE_TB := dv/unit/host_merge
HOST_MERGE_BIN := $(BUILD_DIR)/sim/tb_host_merge/Vtb_host_merge
# The merge's own sources, in the order of the host list
HOST_MERGE_RTL := $(filter rtl/host/cnmp_host_mg_% rtl/host/cnmp_host_merge.sv,$(call flist,$(HOST_F)))
HOST_MERGE_CHK := $(filter rtl/common/%,$(CHK_SRCS)) rtl/host/chk/cnmp_host_merge_chk.sv \
	rtl/host/chk/cnmp_host_mg_det_chk.sv rtl/host/chk/cnmp_host_mg_cpl_chk.sv \
	rtl/host/chk/cnmp_host_mg_add_chk.sv rtl/host/chk/cnmp_host_mg_in_chk.sv \
	rtl/host/chk/cnmp_host_mg_bind.sv rtl/host/chk/cnmp_host_cover.sv \
	$(HOST_MERGE_TB)/tb_host_merge_cover_bind.sv
HOST_MERGE_TB_SRCS := dv/model/cnmp_model_pkg.sv $(HOST_MERGE_TB)/tb_host_merge.sv
HOST_MERGE_DEPS := $(HOST_MERGE_TB_SRCS) $(wildcard $(HOST_MERGE_TB)/*.svh) $(MODEL_DPI)

# The models and the test program are initial blocks, which Verilator splits into coroutines
# and plain functions. A file that holds only those is compiled at -O0, file by file, because
# -O1 takes many minutes on them and gains little.
host_merge_initial_rules = awk 'FNR == 1 { initial_only(); file = FILENAME; defs = 0; initials = 0 } \
	/^[A-Za-z_][^;]*$$/ && /\(/ { defs++ } \
	/^[A-Za-z_][A-Za-z0-9_]* [A-Za-z0-9_:]*(___eval_initial__|__VnoInFunc_)[^;]*$$/ { initials++ } \
	function initial_only() { if (defs > 0 && defs == initials) { sub(/\.cpp$$/, ".o", file); \
	print file ": $$(VK_PCH_H).slow.gch"; \
	print file ": override private OPT_FAST = $$(OPT_SLOW)"; \
	print file ": private VK_PCH_I_FAST = $$(VK_PCH_I_SLOW)" } } \
	END { initial_only() }'
HOST_MERGE_SIM_DIR := $(BUILD_DIR)/sim/tb_host_merge

# The merge alone, with the common checkers and its own, against the reference model.
$(HOST_MERGE_BIN): $(COMMON_SRCS) $(HOST_MERGE_RTL) $(HOST_MERGE_CHK) $(HOST_MERGE_DEPS)
	mkdir -p $(HOST_MERGE_SIM_DIR) && verilator $(SIM_FLAGS) $(COVERAGE_FLAGS) --output-groups 0 --top-module tb_host_merge \
		-Mdir $(HOST_MERGE_SIM_DIR) -f $(COMMON_F) -f $(RAM_MODEL_F) $(HOST_MERGE_RTL) \
		$(HOST_MERGE_CHK) +incdir+$(HOST_MERGE_TB) $(HOST_MERGE_TB_SRCS) $(MODEL_DPI)
	cd $(HOST_MERGE_SIM_DIR) && $(host_merge_initial_rules) $$(ls Vtb_host_merge*.cpp | grep -v Slow) \
		> Vtb_host_merge_initial.mk
	+$(MAKE) -s --no-print-directory -C $(HOST_MERGE_SIM_DIR) -f Vtb_host_merge.mk \
		-f Vtb_host_merge_initial.mk $(SIM_CXX_FLAGS)

# Each seed is its own run from random initial state, and every run ends on its cycle
# watchdog if it stalls.
host_merge_run = $(foreach s,$(2),$(HOST_MERGE_BIN) +scenario=$(1) +seed=$(s) +verilator+seed+$(s) \
	+verilator+rand+reset+2 +verilator+quiet &&) true

define host_merge_test
TESTS += host_merge_$(1)
host_merge_$(1)_DEPS := $(HOST_MERGE_BIN)
host_merge_$(1)_CMD := $(call host_merge_run,$(2),$(3))
endef

$(eval $(call host_merge_test,basic,basic,11 12))
$(eval $(call host_merge_test,sources,sources,13))
$(eval $(call host_merge_test,stale,stale,14))
$(eval $(call host_merge_test,repeat,repeat,15))
$(eval $(call host_merge_test,flagged,flagged,16))
$(eval $(call host_merge_test,stop,stop,17))
$(eval $(call host_merge_test,axi_err,axi_err,18))
$(eval $(call host_merge_test,teardown,teardown,19))
$(eval $(call host_merge_test,cq,cq,20))
$(eval $(call host_merge_test,random_a,random,21))
$(eval $(call host_merge_test,random_b,random,22))
$(eval $(call host_merge_test,random_c,random,23))
$(eval $(call host_merge_test,rate,rate,24))
$(eval $(call host_merge_test,det_rate,det_rate,25))
$(eval $(call host_merge_test,det_window,det_window,26))
$(eval $(call host_merge_test,det_park,det_park,27))
$(eval $(call host_merge_test,det_repeat,det_repeat,28))
