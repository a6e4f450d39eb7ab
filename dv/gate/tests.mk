.PHONY: gate

# GATE-LEVEL CHECKS
# Netlists are never committed. By default they are taken from make synth in this BUILD_DIR.
GATE_RANK_NETLIST ?= $(abspath $(BUILD_DIR))/synth/results/asap7/rank/base/1_2_yosys.v
GATE_HOST_NETLIST ?= $(abspath $(BUILD_DIR))/synth/results/asap7/host/base/1_2_yosys.v
GATE_DIR := $(abspath $(BUILD_DIR))/gate

# An Icarus build of a whole netlist takes longer than the limit of a test, so the gate-level
# checks have a limit of their own.
GATE_TIMEOUT ?= 7200
run-results/gate_%: TEST_TIMEOUT = $(GATE_TIMEOUT)

# The cell models are read where the platform keeps them. dff.v repeats some flops of the SEQ
# file for simulators without UDP support, so it is left out. Verilator takes the platform's
# combinational cells with the flops and latches of dv/gate/cnmp_gate_seq_cells.v.
GATE_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
GATE_VL_CELLS := $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) dv/gate/cnmp_gate_seq_cells.v
GATE_RAMS := $(call flist,$(RAM_ASAP7_MODELS_F))

# RESET FROM X, ICARUS
# Icarus gives every cell instance a scope of its own, at about 11.6 kB a cell, which is some
# 14 GB on the rank. The copy that it reads therefore has each combinational cell as assigns
# built from the gate primitives of its platform model, which give the same 0, 1, X and Z
# results. Flops, latches and clock gates stay instances of the platform's UDP models.
# A port width that does not match the netlist is only a warning in Icarus, so the build fails
# on any port warning.
gate_icarus = mkdir -p $(GATE_DIR) && \
	test -f $(2) || { echo "no netlist $(2)"; exit 1; } && \
	{ python3 dv/gate/cnmp_gate_inline.py $(2) $(GATE_DIR)/$(1)_netlist.v $(GATE_CELLS) && \
		iverilog -g2012 -s $(1) -o $(GATE_DIR)/$(1).vvp dv/gate/$(1).sv $(GATE_DIR)/$(1)_netlist.v \
		$(GATE_RAMS) $(GATE_CELLS); } > $(GATE_DIR)/$(1).build.log 2>&1 || \
		{ cat $(GATE_DIR)/$(1).build.log; exit 1; } && \
	! grep -i "port.*expects\|padding\|pruning\|unknown module" $(GATE_DIR)/$(1).build.log && \
	vvp -n $(GATE_DIR)/$(1).vvp

TESTS_OUTSIDE_CI += gate_rank_reset
gate_rank_reset_CMD := $(call gate_icarus,cnmp_tb_gate_rank_reset,$(GATE_RANK_NETLIST))

TESTS_OUTSIDE_CI += gate_host_reset
gate_host_reset_CMD := $(call gate_icarus,cnmp_tb_gate_host_reset,$(GATE_HOST_NETLIST))

# TOP-LEVEL TESTS, VERILATOR
# The rank testbench takes the rank netlist in place of the RTL top, with only the checkers
# bound to its ports. The system testbench takes the host netlist with its two rank engines
# at RTL, and dv/gate/cnmp_host_top.sv stands in for the top with the channels that the
# testbench does not build held idle.
GATE_RANK_TB := $(BUILD_DIR)/sim/gate_rank/Vcnmp_tb_rank
GATE_SYS_TB := $(BUILD_DIR)/sim/gate_system/Vcnmp_tb_system
GATE_SIM_FLAGS := -Wno-SPECIFYIGN -Wno-TIMESCALEMOD -Wno-UNOPTFLAT --timescale 1ns/1ps

# A whole netlist flattened into one model needs more memory than the machine has, at about
# 17 kB a cell. The copy that Verilator reads therefore shares modules that the netlist repeats
# under other names (lanes, adders), and every module of 2,000 cells or more is verilated as a
# hierarchical block of its own, once however many times it is instantiated.
GATE_RANK_SHARED := $(GATE_DIR)/rank_netlist
GATE_HOST_SHARED := $(GATE_DIR)/host_netlist
GATE_BLOCK_JOBS ?= 2

# Verilator's first pass over a whole netlist (7.2 GB on the rank) stays resident while it
# verilates the blocks at about 4 GB each, which is more than the machine can spare. The first
# pass is therefore run with MAKE=true, so that it only writes the makefile of the blocks, and
# the recipe runs that makefile after the pass has ended.
define gate_verilate
mkdir -p $(sim_dir) && MAKE=true verilator $(SIM_FLAGS) $(COVERAGE_FLAGS) --top-module $(1) -Mdir $(sim_dir) $(2)
$(MAKE) -s --no-print-directory -C $(sim_dir) -f V$(1)_hier.mk -j$(GATE_BLOCK_JOBS) hier_verilation
cd $(sim_dir) && $(initial_only_rules) $$(ls V$(1)*.cpp | grep -v Slow) > V$(1)_initial.mk
+$(MAKE) -s --no-print-directory -C $(sim_dir) -f V$(1).mk -f V$(1)_initial.mk $(SIM_CXX_FLAGS)
endef

# Coverage is measured on the RTL only.
$(GATE_RANK_TB) $(GATE_SYS_TB): COVERAGE_FLAGS :=
# The compile of a large netlist block takes gigabytes (0.47 GB for a block of 22,000 cells),
# so the netlist builds compile GATE_BLOCK_JOBS files at a time whatever the size of the pool.
$(GATE_RANK_TB) $(GATE_SYS_TB): SIM_CXX_FLAGS += -j$(GATE_BLOCK_JOBS)

$(GATE_RANK_SHARED)/cnmp_rank_top.v: $(GATE_RANK_NETLIST) dv/gate/cnmp_gate_share.py
	rm -rf $(@D) && python3 dv/gate/cnmp_gate_share.py $< $(@D) $(GATE_DIR)/rank_blocks.vlt --top cnmp_rank_top

$(GATE_RANK_TB): $(GATE_RANK_SHARED)/cnmp_rank_top.v $(RANK_TB_DEPS) $(GATE_RAMS) $(GATE_VL_CELLS) $(MODEL_DPI)
	$(call gate_verilate,cnmp_tb_rank,$(GATE_SIM_FLAGS) --hierarchical --build-jobs $(GATE_BLOCK_JOBS) \
		$(GATE_DIR)/rank_blocks.vlt -y $(GATE_RANK_SHARED) rtl/common/cnmp_pkg.sv $(GATE_RAMS) \
		$(GATE_VL_CELLS) +incdir+$(RANK_TB_DIR) $(RANK_TB_SRCS) $(MODEL_DPI),gate_rank)

# Modules kept in the host netlist share names with RTL modules of the rank, so the host's
# copy names its top cnmp_host_top_gate, and every other module has _gate and a number.
$(GATE_HOST_SHARED)/cnmp_host_top_gate.v: $(GATE_HOST_NETLIST) dv/gate/cnmp_gate_share.py
	rm -rf $(@D) && python3 dv/gate/cnmp_gate_share.py $< $(@D) $(GATE_DIR)/host_blocks.vlt \
		--top cnmp_host_top --top-name cnmp_host_top_gate

$(GATE_SYS_TB): $(GATE_HOST_SHARED)/cnmp_host_top_gate.v dv/gate/cnmp_host_top.sv $(RANK_SRCS) $(SYS_TB_DEPS) \
		$(GATE_RAMS) $(GATE_VL_CELLS) $(MODEL_DPI)
	$(call gate_verilate,cnmp_tb_system,$(GATE_SIM_FLAGS) --hierarchical --build-jobs $(GATE_BLOCK_JOBS) \
		$(GATE_DIR)/host_blocks.vlt -y $(GATE_HOST_SHARED) -f $(COMMON_F) -f $(RAM_MODEL_F) -f $(RANK_F) \
		-f $(CHK_F) -f $(RANK_CHK_F) dv/gate/cnmp_host_top.sv $(GATE_RAMS) $(GATE_VL_CELLS) \
		+incdir+$(SYS_TB_DIR) $(SYS_TB_SRCS) $(MODEL_DPI),gate_system)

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
