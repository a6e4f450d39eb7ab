SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DELETE_ON_ERROR:
.DEFAULT_GOAL := help

export TMPDIR := /tmp

# Every output goes under BUILD_DIR, so that separate builds can run side by side.
BUILD_DIR ?= build

NPROC := $(shell nproc)

# USER KNOBS
TOPS ?= cnmp_rank_top cnmp_host_top
TEST_TIMEOUT ?= 600
# Elaboration of the flattened host takes several minutes on a loaded machine.
ELAB_TIMEOUT ?= 2400
TEST_JOBS ?= $(NPROC)
BUILD_JOBS ?= $(shell echo $$(( ($(NPROC) + 1) / 2 )))
TESTS_FILTER ?=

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
# Generated C++ is compiled quietly at -O1, which builds twice as fast as the default -Os
# and runs faster too. The initialization code runs once, so it is compiled at -O0.
SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 -j $(NPROC) \
	-MAKEFLAGS "-s OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

verilate = mkdir -p $(BUILD_DIR)/sim/$(1) && verilator $(SIM_FLAGS) --top-module $(1) -Mdir $(BUILD_DIR)/sim/$(1) $(2)

# TESTS
TESTS :=
KNOWN_FAIL :=
include $(sort $(wildcard dv/*/tests.mk dv/*/*/tests.mk))

# A TESTS_FILTER word with % is a make pattern, any other word matches as a substring.
match_word = $(if $(findstring %,$(2)),$(filter $(2),$(1)),$(findstring $(2),$(1)))
match_test = $(strip $(foreach p,$(TESTS_FILTER),$(call match_word,$(1),$(p))))
SELECTED := $(if $(strip $(TESTS_FILTER)),$(foreach t,$(TESTS),$(if $(call match_test,$(t)),$(t))),$(TESTS))

tab := $(shell printf '\t')
ensure_dir = $(shell mkdir -p $(1))$(1)

# Manifests are named by the make process, so concurrent runs do not read each other's.
RUN_ID := $(shell echo $$PPID)
define newline


endef

# Manifest line: name, known flag, pass marker, prerequisites, command (- for none).
manifest_line = $(1)$(tab)$(if $(filter $(1),$(KNOWN_FAIL)),1,0)$(tab)$(or $(2),-)$(tab)$(or $(strip $(3)),-)$(tab)$(strip $(4))$(newline)
test_line = $(call manifest_line,$(1),TEST PASSED,$($(1)_DEPS),$($(1)_CMD))

RUN_CHECKS = TEST_TIMEOUT=$(TEST_TIMEOUT) TEST_JOBS=$(TEST_JOBS) bash dv/scripts/run_tests.sh

.PHONY: help test build-tests lint elab model clean

help:
	@echo "make lint | test | elab | model | clean"
	@echo "make test-<name>, make test TESTS_FILTER=<pattern>"
	@echo "tests: $(TESTS)"

build-tests: $(sort $(foreach t,$(SELECTED),$($(t)_DEPS)))

test:
	$(file >$(call ensure_dir,$(BUILD_DIR)/results)/tests.$(RUN_ID).manifest,$(foreach t,$(SELECTED),$(call test_line,$(t))))
	@$(MAKE) --no-print-directory -k -j$(BUILD_JOBS) build-tests || echo "build of some test prerequisites failed"
	@$(RUN_CHECKS) $(BUILD_DIR)/results $(BUILD_DIR)/results/tests.$(RUN_ID).manifest

test-%:
	$(if $(filter $*,$(TESTS)),,$(error no test named $*))
	$(file >$(call ensure_dir,$(BUILD_DIR)/results)/test-$*.$(RUN_ID).manifest,$(call test_line,$*))
	@$(MAKE) --no-print-directory -k -j$(BUILD_JOBS) $($*_DEPS) || echo "build of $* prerequisites failed"
	@$(RUN_CHECKS) $(BUILD_DIR)/results $(BUILD_DIR)/results/test-$*.$(RUN_ID).manifest

# LINT
VERILATOR_LINT = verilator --lint-only -Wall $(LINT_WAIVERS)
# A width cast in parameterized code is useless only for some parameter values, so slang's
# useless-cast warning is off.
SLANG_LINT = slang -q -Wextra -Wno-useless-cast -Werror --error-limit 0

lint_files = -f $(COMMON_F) -f $(RAM_MODEL_F) -f $(call top_f,$(1)) -f $(CHK_F) -f $(patsubst %.f,%_chk.f,$(call top_f,$(1)))

# The macro tiling is linted once per RAM size the design instantiates.
RAM_ASAP7_SIZES := 1rw:512:256 1rw:1024:256 1r1w:512:128 1r1w:640:128 1r1w:80:1024 1r1w:512:512 \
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

lint:
	$(file >$(call ensure_dir,$(BUILD_DIR)/lint)/lint.$(RUN_ID).manifest,$(LINT_LINES))
	@$(RUN_CHECKS) $(BUILD_DIR)/lint $(BUILD_DIR)/lint/lint.$(RUN_ID).manifest

# ELABORATION
elab_cmd = mkdir -p $(BUILD_DIR)/elab/$(1) && ELAB_TOP=$(1) ELAB_REPORTS=$(BUILD_DIR)/elab/$(1) \
	ELAB_LISTS="$(COMMON_F) $(RAM_MODEL_F) $(call top_f,$(1))" \
	yosys -q -l $(BUILD_DIR)/elab/$(1)/yosys.log -c syn/elab.tcl

ELAB_LINES = $(foreach t,$(TOPS),$(call manifest_line,elab-$(t),ELAB PASSED,,$(call elab_cmd,$(t))))

elab:
	$(file >$(call ensure_dir,$(BUILD_DIR)/elab)/elab.$(RUN_ID).manifest,$(ELAB_LINES))
	@TEST_TIMEOUT=$(ELAB_TIMEOUT) TEST_JOBS=$(TEST_JOBS) bash dv/scripts/run_tests.sh $(BUILD_DIR)/elab $(BUILD_DIR)/elab/elab.$(RUN_ID).manifest

# PROTOCOL MODELS
model:
	$(MAKE) -C dv/protocol

clean:
	rm -rf $(BUILD_DIR)
