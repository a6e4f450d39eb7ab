# COVERAGE
# Every testbench is built once with line and user coverage, and make test and make coverage
# share those builds. Each run of a test binary writes its own data file, and make coverage
# merges the files of the tests that passed and reports them.
COVERAGE ?= 1
COVERAGE_DIR = $(BUILD_DIR)/coverage
COVERAGE_DATA = $(COVERAGE_DIR)/data
COVERAGE_FLAGS = $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user dv/coverage/coverage.vlt)
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.tsv
COVERAGE_KNOWN := dv/coverage/cover_known.tsv
COVERAGE_SOURCES := rtl/rank/chk/cnmp_rank_cover.sv rtl/host/chk/cnmp_host_cover.sv

# A test may run its binary several times, so each run gets a fresh file name. The files of
# an earlier run of the test are removed first.
coverage_file = +verilator+coverage+file+$$(mktemp -u --suffix=.dat $(COVERAGE_DATA)/$(1).XXXXXX)
coverage_word = $(2)$(if $(and $(filter $(BUILD_DIR)/sim/%,$(2)),$(filter V%,$(notdir $(2)))), $(call coverage_file,$(1)))
coverage_cmd = rm -f $(COVERAGE_DATA)/$(1).*.dat && mkdir -p $(COVERAGE_DATA) && \
	$(foreach w,$(2),$(call coverage_word,$(1),$(w)))

# This replaces the test line of the Makefile.
test_line = $(call manifest_line,$(1),TEST PASSED,$($(1)_DEPS),$(if $(COVERAGE_FLAGS),$(call coverage_cmd,$(1),$($(1)_CMD)),$($(1)_CMD)))

# The data of tests that passed, known issues that passed included, and of the tests run by
# name only when they were run.
coverage_passed = $(foreach t,$(TESTS) $(TESTS_OUTSIDE_CI),$(if $(filter PASS KNOWN-PASS,$(file <$(BUILD_DIR)/results/$(t).status)),$(t)))

.PHONY: coverage
coverage:
	@rm -rf $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/*.status $(COVERAGE_DIR)/merged.dat \
		$(COVERAGE_DIR)/coverage.info $(COVERAGE_DIR)/summary && mkdir -p $(COVERAGE_DIR)
	@files="$(wildcard $(foreach t,$(coverage_passed),$(COVERAGE_DATA)/$(t).*.dat))"; \
	echo "coverage: merging $$(wc -w <<< "$$files") data files of $(words $(coverage_passed)) passed tests"; \
	if [[ -n $$files ]]; then \
		verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$files && \
		verilator_coverage --write-info $(COVERAGE_DIR)/coverage.info $(COVERAGE_DIR)/merged.dat && \
		verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 $(COVERAGE_DIR)/merged.dat \
			> $(COVERAGE_DIR)/annotate.log || echo "coverage: verilator_coverage failed"; \
	fi; \
	python3 dv/coverage/coverage_report.py --data $(COVERAGE_DIR)/merged.dat --out $(COVERAGE_DIR) \
		--exclusions $(COVERAGE_EXCLUSIONS) --known $(COVERAGE_KNOWN) --runs $$files -- $(COVERAGE_SOURCES) \
		| tee $(COVERAGE_DIR)/report.txt; \
	$(RUN_CHECKS) --summary $(COVERAGE_DIR) $(COVERAGE_DIR)/checks.manifest
