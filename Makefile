SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DELETE_ON_ERROR:
.DEFAULT_GOAL := help

export TMPDIR := /tmp

# Every output goes under BUILD_DIR, so that separate builds can run side by side.
BUILD_DIR ?= build

NPROC := $(shell nproc)

# Optional machine settings, never committed (for example JOBS on a shared machine).
-include local.mk

# USER KNOBS
TOPS ?= cnmp_rank_top cnmp_host_top
JOBS ?= $(NPROC)
TEST_TIMEOUT ?= 600
# Elaboration of the flattened host takes several minutes on a loaded machine.
ELAB_TIMEOUT ?= 2400
TESTS_FILTER ?=

# Builds, tests, lint and elaboration take their jobs from one pool. A -j given to make
# sets its size, otherwise it holds one job per core.
JOBS_GIVEN := $(patsubst -j%,%,$(filter -j%,$(MAKEFLAGS)))
JOBS_FLAG := $(if $(JOBS_GIVEN),,-j$(JOBS))
POOL := $(or $(JOBS_GIVEN),$(JOBS))

# FILE LISTS
COMMON_F := rtl/common.f
RAM_MODEL_F := rtl/ram_model.f
CHK_F := rtl/chk.f
RANK_CHK_F := rtl/rank_chk.f
HOST_CHK_F := rtl/host_chk.f
RANK_F := rtl/rank.f
HOST_F := rtl/host.f
RAM_ASAP7_F := syn/asap7/ram.f
RAM_ASAP7_MODELS_F := syn/asap7/ram_models.f
LINT_WAIVERS := rtl/lint/verilator.vlt

# Source files named in a list, for prerequisites. Options and comments are dropped.
flist = $(filter-out -% +%,$(shell sed -e 's://.*$$::' $(1) 2>/dev/null))

# Each top reads rtl/<name>.f, where cnmp_<name>_top is the top, unless <top>_F is set.
top_f = $(or $($(1)_F),rtl/$(patsubst cnmp_%_top,%,$(1)).f)

COMMON_SRCS := $(call flist,$(COMMON_F)) $(call flist,$(RAM_MODEL_F))
CHK_SRCS := $(call flist,$(CHK_F))
RANK_SRCS := $(COMMON_SRCS) $(call flist,$(RANK_F)) $(CHK_SRCS) $(call flist,$(RANK_CHK_F))
HOST_SRCS := $(COMMON_SRCS) $(call flist,$(HOST_F)) $(CHK_SRCS) $(call flist,$(HOST_CHK_F))
RAM_ASAP7_SRCS := $(call flist,$(RAM_ASAP7_F)) $(call flist,$(RAM_ASAP7_MODELS_F))

# Checkers of the tops can depend on their packages, so library tests take only the common ones.
COMMON_CHK_SRCS := $(filter rtl/common/chk/%,$(CHK_SRCS))

LIB_SIM := -f $(COMMON_F) -f $(RAM_MODEL_F) $(COMMON_CHK_SRCS)
RANK_SIM := -f $(COMMON_F) -f $(RAM_MODEL_F) -f $(RANK_F) -f $(CHK_F) -f $(RANK_CHK_F)
HOST_SIM := -f $(COMMON_F) -f $(RAM_MODEL_F) -f $(HOST_F) -f $(CHK_F) -f $(HOST_CHK_F)
LIB_SRCS := $(COMMON_SRCS) $(COMMON_CHK_SRCS)

# VERILATOR BUILDS
# The generated C++ is compiled by a sub-make that joins the job pool, one unit per generated
# file, so that a compiler cache can reuse every file that a change leaves alone. It is
# compiled at -O1, which builds twice as fast as the default -Os and runs faster too. The
# initialization code runs once, so it is compiled at -O0. Functions are split at 2,000
# statements, because gcc takes a sixth longer on the larger ones that Verilator writes by
# default.
SIM_FLAGS := --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 --verilate-jobs 1 --output-groups 0 --output-split-cfuncs 2000
SIM_CXX_FLAGS := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# COMPILER CACHE
# Verilator's makefiles put OBJCACHE in front of every compile. The cache lives in the build
# folder, so that an empty HOME works, and a mutant copy names the cache of the build that
# made it. Paths under the tree are hashed relative to it, so copies share entries. The
# generated headers are newer than the compile that reads them, so their times are ignored.
SIM_CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR := $(SIM_CCACHE_DIR)
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_MAXSIZE := 20G
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# The third argument names the build folder when it is not the top.
sim_dir = $(BUILD_DIR)/sim/$(or $(3),$(1))

# A test program is an initial block with every task it calls inlined, one coroutine of up
# to 70,000 lines, and -O1 takes six times as long as -O0 on it. A file that holds nothing
# but initial blocks is therefore compiled like the initialization code, with its header.
# Verilator also splits an initial block into plain functions beside its coroutines, so every
# function named after an initial block counts.
# The awk script writes the make rules for each such file.
initial_only_rules = awk 'FNR == 1 { initial_only(); file = FILENAME; defs = 0; initials = 0 } \
	/^[A-Za-z_][^;]*$$/ && /\(/ { defs++ } \
	/^[A-Za-z_][^;]*$$/ && /\(/ && /___eval_initial__/ { initials++ } \
	function initial_only() { if (defs > 0 && defs == initials) { sub(/\.cpp$$/, ".o", file); \
	print file ": $$(VK_PCH_H).slow.gch"; \
	print file ": override private OPT_FAST = $$(OPT_SLOW)"; \
	print file ": private VK_PCH_I_FAST = $$(VK_PCH_I_SLOW)" } } \
	END { initial_only() }'

define verilate
mkdir -p $(sim_dir) && verilator $(SIM_FLAGS) $(COVERAGE_FLAGS) --top-module $(1) -Mdir $(sim_dir) $(2)
cd $(sim_dir) && $(initial_only_rules) $$(ls V$(1)*.cpp | grep -v Slow) > V$(1)_initial.mk
+$(MAKE) -s --no-print-directory -C $(sim_dir) -f V$(1).mk -f V$(1)_initial.mk $(SIM_CXX_FLAGS)
endef

# The model's DPI file does the FP32 arithmetic, so it is compiled on its own at -O2 with
# contraction off, to keep one rounding per operation. The testbenches link its object.
MODEL_DPI := $(abspath $(BUILD_DIR))/sim/dpi/cnmp_model_dpi.o

$(MODEL_DPI): dv/model/cnmp_model_dpi.c
	mkdir -p $(@D) && $(OBJCACHE) $(CXX) -O2 -ffp-contract=off -c -o $@ $<

# TESTS
TESTS :=
# Tests outside make test, run only by name with make test-<name>
TESTS_OUTSIDE_CI :=
KNOWN_FAIL :=
include $(sort $(wildcard dv/*/tests*.mk dv/*/*/tests*.mk))

# A TESTS_FILTER word with % is a make pattern, any other word matches as a substring.
match_word = $(if $(findstring %,$(2)),$(filter $(2),$(1)),$(findstring $(2),$(1)))
match_test = $(strip $(foreach p,$(TESTS_FILTER),$(call match_word,$(1),$(p))))
SELECTED := $(if $(strip $(TESTS_FILTER)),$(foreach t,$(TESTS),$(if $(call match_test,$(t)),$(t))),$(TESTS))

# The tests that take longest, longest first (CPU seconds of make test on 8 cores). Make starts
# the tests whose binary is ready in the order of its goals, so these start ahead of the rest.
LONG_TESTS := sys_long_bag sys_det_long_spread rank_fairness_sliding sys_err_gen_wrap \
	sys_det_one_tenant_2000 rank_bus_busy rank_bus_busy_long sys_reg_rank_indirect rank_fairness \
	sys_example sys_det_slow_reader host_chan_det_backpressure sys_err_stale_reuse sys_formats
SELECTED_ORDER := $(foreach t,$(LONG_TESTS),$(filter $(t),$(SELECTED))) $(filter-out $(LONG_TESTS),$(SELECTED))

tab := $(shell printf '\t')
ensure_dir = $(shell mkdir -p $(1))$(1)

# Manifests are named by the make process, so concurrent runs do not read each other's.
RUN_ID := $(shell echo $$PPID)
define newline


endef

# Manifest line: name, known flag, pass marker, prerequisites, command (- for none).
manifest_line = $(1)$(tab)$(if $(filter $(1),$(KNOWN_FAIL)),1,0)$(tab)$(or $(2),-)$(tab)$(or $(strip $(3)),-)$(tab)$(strip $(4))$(newline)
test_line = $(call manifest_line,$(1),TEST PASSED,$($(1)_DEPS),$($(1)_CMD))

RUN_CHECKS = TEST_TIMEOUT=$(TEST_TIMEOUT) bash dv/scripts/run_tests.sh

# CHECK RUNS
# Each check is a target of its own, so a test starts as soon as its binary is built. Its
# manifest line holds the command as make expanded it. Status files are cleared first,
# because a test whose binary fails to build never runs.
manifest = $(call ensure_dir,$(BUILD_DIR)/$(1))/$(2).$(RUN_ID).manifest
run_checks = rm -f $(patsubst %,$(BUILD_DIR)/$(1)/%.status,$(3)) && \
	$(if $(5),$(MAKE) --no-print-directory -k $(JOBS_FLAG) $(5);) \
	$(MAKE) --no-print-directory -k $(JOBS_FLAG) RUN_MANIFEST=$(2) $(4) $(addprefix run-$(1)/,$(3)) || \
	echo "build of some prerequisites failed"; \
	$(RUN_CHECKS) --summary $(BUILD_DIR)/$(1) $(2)

.SECONDEXPANSION:
run-results/%: $$($$*_DEPS)
	@$(RUN_CHECKS) $(BUILD_DIR)/results $(RUN_MANIFEST) $*

run-lint/%:
	@$(RUN_CHECKS) $(BUILD_DIR)/lint $(RUN_MANIFEST) $*

run-elab/%:
	@TEST_TIMEOUT=$(ELAB_TIMEOUT) bash dv/scripts/run_tests.sh $(BUILD_DIR)/elab $(RUN_MANIFEST) $*

.PHONY: help test build-tests lint elab model clean

help:
	@echo "make lint | test | elab | model | clean"
	@echo "make test-<name>, make test TESTS_FILTER=<pattern>"
	@echo "tests: $(TESTS)"
	@echo "run by name only: $(TESTS_OUTSIDE_CI)"

# The largest testbenches are started first, as they take longest to build. GNU make puts
# off a goal whose prerequisite is still being made until it has started every other goal,
# so the object that these testbenches share is built on its own before them.
LARGE_BINS := $(SYS_TB_ALL) $(SYS_TB) $(RANK_TB) $(HOST_CHAN_BIN)
SELECTED_DEPS := $(sort $(foreach t,$(SELECTED),$($(t)_DEPS)))
SELECTED_LARGE := $(filter $(SELECTED_DEPS),$(LARGE_BINS))

build-tests: $(SELECTED_DEPS)

test:
	$(file >$(call manifest,results,tests),$(foreach t,$(SELECTED),$(call test_line,$(t))))
	@$(call run_checks,results,$(call manifest,results,tests),$(SELECTED_ORDER),$(SELECTED_LARGE),$(if $(SELECTED_LARGE),$(MODEL_DPI)))

test-%:
	$(if $(filter $*,$(TESTS) $(TESTS_OUTSIDE_CI)),,$(error no test named $*))
	$(file >$(call manifest,results,test-$*),$(call test_line,$*))
	@$(call run_checks,results,$(call manifest,results,test-$*),$*)

# LINT
VERILATOR_LINT = verilator --lint-only -Wall $(LINT_WAIVERS)
# A width cast in parameterized code is useless only for some parameter values, so slang's
# useless-cast warning is off.
SLANG_LINT = slang -q -Wextra -Wno-useless-cast -Werror --error-limit 0

lint_files = -f $(COMMON_F) -f $(RAM_MODEL_F) -f $(call top_f,$(1)) -f $(CHK_F) -f $(patsubst %.f,%_chk.f,$(call top_f,$(1)))

# The macro tiling is linted once per RAM size the design instantiates.
RAM_ASAP7_SIZES := 1rw:512:256 1r1w:512:128 1r1w:640:128 1r1w:80:2048 1r1w:512:256 1r1w:573:16 1r1w:362:16 \
	1rw:32:64 1r1w:16:8
ram_module = cnmp_ram_$(word 1,$(subst :, ,$(1)))
ram_params = -GWIDTH=$(word 2,$(subst :, ,$(1))) -GDEPTH=$(word 3,$(subst :, ,$(1)))
ram_verilator_lint = $(foreach s,$(RAM_ASAP7_SIZES),$(VERILATOR_LINT) --top-module $(call ram_module,$(s)) \
	$(call ram_params,$(s)) -f $(RAM_ASAP7_F) -f $(RAM_ASAP7_MODELS_F) &&) true
ram_slang_lint = $(foreach s,$(RAM_ASAP7_SIZES),$(SLANG_LINT) --top $(call ram_module,$(s)) \
	$(call ram_params,$(s)) -f $(RAM_ASAP7_F) -f $(RAM_ASAP7_MODELS_F) &&) true

LINT_LINES = $(foreach t,$(TOPS), \
	$(call manifest_line,lint-verilator-$(t),,,$(VERILATOR_LINT) --top-module $(t) $(call lint_files,$(t))) \
	$(call manifest_line,lint-slang-$(t),,,$(SLANG_LINT) --top $(t) $(call lint_files,$(t)))) \
	$(call manifest_line,lint-verilator-ram-asap7,,,$(ram_verilator_lint)) \
	$(call manifest_line,lint-slang-ram-asap7,,,$(ram_slang_lint))

LINT_NAMES = $(foreach t,$(TOPS),lint-verilator-$(t) lint-slang-$(t)) lint-verilator-ram-asap7 lint-slang-ram-asap7

lint:
	$(file >$(call manifest,lint,lint),$(LINT_LINES))
	@$(call run_checks,lint,$(call manifest,lint,lint),$(LINT_NAMES))

# ELABORATION
elab_cmd = mkdir -p $(BUILD_DIR)/elab/$(1) && ELAB_TOP=$(1) ELAB_REPORTS=$(BUILD_DIR)/elab/$(1) \
	ELAB_LISTS="$(COMMON_F) $(RAM_MODEL_F) $(call top_f,$(1))" \
	yosys -q -l $(BUILD_DIR)/elab/$(1)/yosys.log -c syn/elab.tcl

# The host is started first, as it takes longest.
ELAB_ORDER = $(filter %host_top,$(TOPS)) $(filter-out %host_top,$(TOPS))

ELAB_LINES = $(foreach t,$(TOPS),$(call manifest_line,elab-$(t),ELAB PASSED,,$(call elab_cmd,$(t))))

elab:
	$(file >$(call manifest,elab,elab),$(ELAB_LINES))
	@$(call run_checks,elab,$(call manifest,elab,elab),$(addprefix elab-,$(ELAB_ORDER)))

# PROTOCOL MODELS
model:
	$(MAKE) -C dv/protocol

# PLANTED BUGS
# Deliberate test bugs, each applied to its own copy of the design under build/planted and
# run against the test that must catch it. It is not part of CI.
.PHONY: planted
planted:
	bash dv/planted/run_planted.sh

# MUTANTS
# One-line faults drawn at random, each applied to its own copy of the design under
# BUILD_DIR/mutants/copies and run against the test named in its row of the table. A mutant
# passes when that test fails on a check, when eqy proves it equivalent or when its row waives
# it. Each copy builds only its one testbench, alone in one job of the pool, with the flags of
# make test and its compiler cache. The testbench of make test is built first, so that a copy
# compiles only the few generated files that its fault changes, and it compiles them at -O0.
# A fault that changes a generated header compiles the whole copy at -O0 (dv/mutants/objcache.sh).
MUTANT_TABLE := dv/mutants/mutants.tsv
# Units whose rows are left out of the run and counted as still to come
MUTANT_UNITS_LATER ?=
MUTANT_TIMEOUT ?= 3600
MUTANT_CXX_FLAGS ?= $(SIM_CXX_FLAGS)

# Rows as id:unit:test
MUTANT_ROWS := $(shell awk -F'\t' '$$1 !~ /^(\#|id$$)/ && NF >= 8 {print $$1 ":" $$2 ":" $$8}' $(MUTANT_TABLE))
mutant_field = $(word $(2),$(subst :, ,$(1)))
MUTANT_RUN := $(foreach r,$(MUTANT_ROWS),$(if $(filter $(call mutant_field,$(r),2),$(MUTANT_UNITS_LATER)),,$(r)))
# Mutants on the largest testbenches start first, as they take longest to build.
mutant_large = $(filter $(LARGE_BINS),$($(call mutant_field,$(1),3)_DEPS))
MUTANT_IDS := $(foreach r,$(MUTANT_RUN),$(if $(call mutant_large,$(r)),$(call mutant_field,$(r),1))) \
	$(foreach r,$(MUTANT_RUN),$(if $(call mutant_large,$(r)),,$(call mutant_field,$(r),1)))
MUTANT_NAMES := $(addprefix mutant-,$(MUTANT_IDS))

mutant_cmd = MUTANT_CXX_FLAGS="$(MUTANT_CXX_FLAGS)" MUTANT_TEST_TIMEOUT=$(TEST_TIMEOUT) \
	MUTANT_CCACHE_DIR=$(SIM_CCACHE_DIR) MUTANT_PARENT_SIM=$(abspath $(BUILD_DIR))/sim \
	bash dv/mutants/run_mutant.sh $(1) $(BUILD_DIR)/mutants/copies
MUTANT_LINES = $(foreach m,$(MUTANT_IDS),$(call manifest_line,mutant-$(m),,,$(call mutant_cmd,$(m))))
MUTANT_MANIFEST = $(call manifest,mutants,mutants)

$(foreach r,$(MUTANT_RUN),$(eval run-mutants/mutant-$(call mutant_field,$(r),1): | $($(call mutant_field,$(r),3)_DEPS)))

run-mutants/%:
	@TEST_TIMEOUT=$(MUTANT_TIMEOUT) bash dv/scripts/run_tests.sh $(BUILD_DIR)/mutants $(RUN_MANIFEST) $*

# The verdict counts go just above the closing line of passes and failures.
.PHONY: mutants
mutants:
	$(file >$(MUTANT_MANIFEST),$(MUTANT_LINES))
	@rm -f $(foreach n,$(MUTANT_NAMES),$(BUILD_DIR)/mutants/$(n).status $(BUILD_DIR)/mutants/$(n).log) && \
	$(MAKE) --no-print-directory -k $(JOBS_FLAG) RUN_MANIFEST=$(MUTANT_MANIFEST) \
		$(addprefix run-mutants/,$(MUTANT_NAMES)) || echo "build of some prerequisites failed"; \
	bash dv/mutants/run_mutant.sh --counts $(BUILD_DIR)/mutants "$(MUTANT_UNITS_LATER)"; \
	$(RUN_CHECKS) --summary $(BUILD_DIR)/mutants $(MUTANT_MANIFEST)

clean:
	rm -rf $(BUILD_DIR)
include syn/synth.mk
include syn/pnr.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk
