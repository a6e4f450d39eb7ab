MODEL_DIR := dv/model
MODEL_SRCS := rtl/common/cnmp_pkg.sv $(MODEL_DIR)/cnmp_model_pkg.sv $(MODEL_DPI)
GOLDEN_DIR := dv/tests/cases/golden

TESTS += model_golden
model_golden_DEPS := $(BUILD_DIR)/sim/tb_model_golden/Vtb_model_golden
model_golden_CMD := $(BUILD_DIR)/sim/tb_model_golden/Vtb_model_golden +golden=$(GOLDEN_DIR) +verilator+quiet

$(BUILD_DIR)/sim/tb_model_golden/Vtb_model_golden: $(MODEL_SRCS) $(MODEL_DIR)/tb_model_golden.sv
	$(call verilate,tb_model_golden,$(MODEL_SRCS) $(MODEL_DIR)/tb_model_golden.sv)

TESTS += model_rank
model_rank_DEPS := $(BUILD_DIR)/sim/tb_model_rank/Vtb_model_rank
model_rank_CMD := $(BUILD_DIR)/sim/tb_model_rank/Vtb_model_rank +verilator+quiet

$(BUILD_DIR)/sim/tb_model_rank/Vtb_model_rank: $(MODEL_SRCS) $(MODEL_DIR)/tb_model_rank.sv
	$(call verilate,tb_model_rank,$(MODEL_SRCS) $(MODEL_DIR)/tb_model_rank.sv)

# The committed cases must be exactly what the script writes.
TESTS += model_golden_fresh
model_golden_fresh_CMD := rm -rf $(BUILD_DIR)/results/golden_fresh && \
	python3 dv/scripts/gen_golden.py --out $(BUILD_DIR)/results/golden_fresh && \
	diff -r $(GOLDEN_DIR) $(BUILD_DIR)/results/golden_fresh && echo "TEST PASSED"
