.PHONY: gate

# GATE-LEVEL CHECKS
# Netlists are never committed. By default they are taken from make synth in this BUILD_DIR.
GATE_RANK_NETLIST ?= $(abspath $(BUILD_DIR))/synth/results/asap7/rank/base/1_2_yosys.v
GATE_HOST_NETLIST ?= $(abspath $(BUILD_DIR))/synth/results/asap7/host/base/1_2_yosys.v
GATE_DIR := $(abspath $(BUILD_DIR))/gate

# The cell models are read where the platform keeps them. dff.v repeats some flops of the SEQ
# file for simulators without UDP support, so it is left out.
GATE_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
GATE_RAMS := $(call flist,$(RAM_ASAP7_MODELS_F))

# RESET FROM X, ICARUS
# A port width that does not match the netlist is only a warning in Icarus, so the build fails
# on any port warning.
gate_icarus = mkdir -p $(GATE_DIR) && \
	test -f $(2) || { echo "no netlist $(2)"; exit 1; } && \
	iverilog -g2012 -s $(1) -o $(GATE_DIR)/$(1).vvp dv/gate/$(1).sv $(2) $(GATE_RAMS) $(GATE_CELLS) \
		> $(GATE_DIR)/$(1).build.log 2>&1 || { cat $(GATE_DIR)/$(1).build.log; exit 1; } && \
	! grep -i "port.*expects\|padding\|pruning\|unknown module" $(GATE_DIR)/$(1).build.log && \
	vvp -n $(GATE_DIR)/$(1).vvp

TESTS_OUTSIDE_CI += gate_rank_reset
gate_rank_reset_CMD := $(call gate_icarus,cnmp_tb_gate_rank_reset,$(GATE_RANK_NETLIST))

TESTS_OUTSIDE_CI += gate_host_reset
gate_host_reset_CMD := $(call gate_icarus,cnmp_tb_gate_host_reset,$(GATE_HOST_NETLIST))

# TOP-LEVEL TESTS, VERILATOR
# The rank testbench takes the rank netlist in place of the RTL top, with only the checkers
# bound to its ports. The system testbench takes the host netlist with its two rank engines
# at RTL. Modules kept in the host netlist share names with RTL modules of the rank, so the
# netlist's own modules are renamed apart in a copy under GATE_DIR, and dv/gate/cnmp_host_top.sv
# stands in for the top with the channels that the testbench does not build held idle.
GATE_RANK_TB := $(BUILD_DIR)/sim/gate_rank/Vcnmp_tb_rank
GATE_SYS_TB := $(BUILD_DIR)/sim/gate_system/Vcnmp_tb_system
GATE_HOST_RENAMED := $(GATE_DIR)/host_netlist.v
GATE_SIM_FLAGS := -Wno-SPECIFYIGN -Wno-TIMESCALEMOD --timescale 1ns/1ps

$(GATE_RANK_TB): $(GATE_RANK_NETLIST) $(RANK_TB_DEPS) $(GATE_RAMS) $(MODEL_DPI)
	$(call verilate,cnmp_tb_rank,$(GATE_SIM_FLAGS) rtl/common/cnmp_pkg.sv $(GATE_RANK_NETLIST) \
		$(GATE_RAMS) $(GATE_CELLS) +incdir+$(RANK_TB_DIR) $(RANK_TB_SRCS) $(MODEL_DPI),gate_rank)

$(GATE_HOST_RENAMED): $(GATE_HOST_NETLIST)
	mkdir -p $(@D) && awk -f dv/gate/cnmp_gate_rename.awk $< $< > $@

$(GATE_SYS_TB): $(GATE_HOST_RENAMED) dv/gate/cnmp_host_top.sv $(RANK_SRCS) $(SYS_TB_DEPS) $(GATE_RAMS)
	$(call verilate,cnmp_tb_system,$(GATE_SIM_FLAGS) -f $(COMMON_F) -f $(RAM_MODEL_F) -f $(RANK_F) \
		-f $(CHK_F) -f $(RANK_CHK_F) dv/gate/cnmp_host_top.sv $(GATE_HOST_RENAMED) $(GATE_RAMS) \
		$(GATE_CELLS) +incdir+$(SYS_TB_DIR) $(SYS_TB_SRCS) $(MODEL_DPI),gate_system)

TESTS_OUTSIDE_CI += gate_rank_smoke
gate_rank_smoke_DEPS := $(GATE_RANK_TB)
gate_rank_smoke_CMD := $(GATE_RANK_TB) +test=rank_smoke +seed=11 +verilator+rand+reset+2 +verilator+seed+11 \
	+verilator+quiet

TESTS_OUTSIDE_CI += gate_sys_smoke
gate_sys_smoke_DEPS := $(GATE_SYS_TB)
gate_sys_smoke_CMD := timeout 3000 $(GATE_SYS_TB) +test=sys_smoke +seed=41 +verilator+rand+reset+2 \
	+verilator+seed+41 +verilator+quiet

GATE_CHECKS := gate_rank_reset gate_host_reset gate_rank_smoke gate_sys_smoke

gate:
	$(file >$(call manifest,results,gate),$(foreach t,$(GATE_CHECKS),$(call test_line,$(t))))
	@$(call run_checks,results,$(call manifest,results,gate),$(GATE_CHECKS))
