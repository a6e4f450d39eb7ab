FP_RTL := rtl/common
FP_TB := dv/unit/fp

TESTS += fp_add
fp_add_SRCS := $(FP_RTL)/cnmp_fp_lzc.sv $(FP_RTL)/cnmp_fp32_add.sv \
	$(FP_TB)/tb_fp_pipe.sv $(FP_TB)/tb_fp_add.sv
fp_add_DEPS := $(BUILD_DIR)/sim/tb_fp_add/Vtb_fp_add
fp_add_CMD  := $(BUILD_DIR)/sim/tb_fp_add/Vtb_fp_add +verilator+seed+1 +verilator+rand+reset+2 +verilator+quiet
$(BUILD_DIR)/sim/tb_fp_add/Vtb_fp_add: $(fp_add_SRCS) dv/tests/cases/fp/add.hex
	$(call verilate,tb_fp_add,$(fp_add_SRCS))

TESTS += fp_mul
fp_mul_SRCS := $(FP_RTL)/cnmp_fp_lzc.sv $(FP_RTL)/cnmp_fp32_mul.sv \
	$(FP_TB)/tb_fp_pipe.sv $(FP_TB)/tb_fp_mul.sv
fp_mul_DEPS := $(BUILD_DIR)/sim/tb_fp_mul/Vtb_fp_mul
fp_mul_CMD  := $(BUILD_DIR)/sim/tb_fp_mul/Vtb_fp_mul +verilator+seed+1 +verilator+rand+reset+2 +verilator+quiet
$(BUILD_DIR)/sim/tb_fp_mul/Vtb_fp_mul: $(fp_mul_SRCS) dv/tests/cases/fp/mul.hex
	$(call verilate,tb_fp_mul,$(fp_mul_SRCS))

TESTS += fp_hsiao
fp_hsiao_SRCS := $(FP_RTL)/cnmp_hsiao_pkg.sv $(FP_RTL)/cnmp_hsiao_enc.sv \
	$(FP_RTL)/cnmp_hsiao_dec.sv $(FP_TB)/tb_hsiao.sv
fp_hsiao_DEPS := $(BUILD_DIR)/sim/tb_hsiao/Vtb_hsiao
fp_hsiao_CMD  := $(BUILD_DIR)/sim/tb_hsiao/Vtb_hsiao +verilator+seed+1 +verilator+rand+reset+2 +verilator+quiet
$(BUILD_DIR)/sim/tb_hsiao/Vtb_hsiao: $(fp_hsiao_SRCS) dv/tests/cases/fp/hsiao.hex
	$(call verilate,tb_hsiao,$(fp_hsiao_SRCS))

TESTS += fp_convert
fp_convert_SRCS := $(FP_RTL)/cnmp_fp_lzc.sv $(FP_RTL)/cnmp_fp16_to_fp32.sv \
	$(FP_RTL)/cnmp_bf16_to_fp32.sv $(FP_TB)/tb_fp_convert.sv
fp_convert_DEPS := $(BUILD_DIR)/sim/tb_fp_convert/Vtb_fp_convert
fp_convert_CMD  := $(BUILD_DIR)/sim/tb_fp_convert/Vtb_fp_convert +verilator+seed+1 +verilator+rand+reset+2 +verilator+quiet
$(BUILD_DIR)/sim/tb_fp_convert/Vtb_fp_convert: $(fp_convert_SRCS) dv/tests/cases/fp/fp16.hex dv/tests/cases/fp/bf16.hex
	$(call verilate,tb_fp_convert,$(fp_convert_SRCS))

TESTS += fp_dequant
fp_dequant_SRCS := $(FP_RTL)/cnmp_fp_lzc.sv $(FP_RTL)/cnmp_fp_dequant.sv \
	$(FP_TB)/tb_fp_pipe.sv $(FP_TB)/tb_fp_dequant.sv
fp_dequant_DEPS := $(BUILD_DIR)/sim/tb_fp_dequant/Vtb_fp_dequant
fp_dequant_CMD  := $(BUILD_DIR)/sim/tb_fp_dequant/Vtb_fp_dequant +verilator+seed+1 +verilator+rand+reset+2 +verilator+quiet
$(BUILD_DIR)/sim/tb_fp_dequant/Vtb_fp_dequant: $(fp_dequant_SRCS) dv/tests/cases/fp/dequant.hex
	$(call verilate,tb_fp_dequant,$(fp_dequant_SRCS))

TESTS += fp_div_len
fp_div_len_SRCS := $(FP_RTL)/cnmp_fp_lzc.sv $(FP_RTL)/cnmp_fp_recip_table.sv \
	$(FP_RTL)/cnmp_fp32_div_len.sv $(FP_TB)/tb_fp_pipe.sv $(FP_TB)/tb_fp_div_len.sv
fp_div_len_DEPS := $(BUILD_DIR)/sim/tb_fp_div_len/Vtb_fp_div_len
fp_div_len_CMD  := $(BUILD_DIR)/sim/tb_fp_div_len/Vtb_fp_div_len +verilator+seed+1 +verilator+rand+reset+2 +verilator+quiet
$(BUILD_DIR)/sim/tb_fp_div_len/Vtb_fp_div_len: $(fp_div_len_SRCS) dv/tests/cases/fp/div_len.hex
	$(call verilate,tb_fp_div_len,$(fp_div_len_SRCS))
